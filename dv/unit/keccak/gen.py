#!/usr/bin/env python3
"""Write the Keccak unit test cases and their hashlib results into OUTDIR."""

import hashlib
import os
import random
import sys

SHA3_256, SHA3_512, SHAKE128, SHAKE256 = 0, 1, 2, 3
RATE = {SHA3_256: 136, SHA3_512: 72, SHAKE128: 168, SHAKE256: 136}
DIGEST = {SHA3_256: 32, SHA3_512: 64}

NORMAL, STOP, ABORT_ABSORB, ABORT_SQUEEZE, PERF, OTHER_ABORT, RESET, RESET_SQUEEZE = range(8)
END = 15

# case line, least significant field first: (name, width)
FIELDS = [
    ("op", 4),
    ("kind", 4),
    ("ctx", 8),
    ("out_len", 16),
    ("msg_len", 32),
    ("msg_word", 32),
    ("exp_word", 32),
    ("absorb_gap", 8),
    ("ready_gap", 8),
    ("seed", 32),
    ("event_at", 16),
    ("event_delay", 16),
]
CASE_BITS = 256


def digest(op, message, length):
    if op == SHA3_256:
        return hashlib.sha3_256(message).digest()[:length]
    if op == SHA3_512:
        return hashlib.sha3_512(message).digest()[:length]
    if op == SHAKE128:
        return hashlib.shake_128(message).digest(length)
    return hashlib.shake_256(message).digest(length)


def words(data):
    data = data + bytes(-len(data) % 8)
    return [int.from_bytes(data[i:i + 8], "little") for i in range(0, len(data), 8)]


class Cases:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.msg = []
        self.exp = []

    def add(self, op, length, out_len, kind=NORMAL, absorb_gap=0, ready_gap=0,
            ctx=None, event_at=0, event_delay=0, exp_len=None):
        message = bytes(self.rng.getrandbits(8) for _ in range(length))
        if exp_len is None:
            exp_len = out_len
        expected = digest(op, message, exp_len)
        fields = {
            "op": op,
            "kind": kind,
            "ctx": self.rng.getrandbits(1) if ctx is None else ctx,
            "out_len": out_len,
            "msg_len": length,
            "msg_word": len(self.msg),
            "exp_word": len(self.exp),
            "absorb_gap": absorb_gap,
            "ready_gap": ready_gap,
            "seed": self.rng.getrandbits(32) | 1,
            "event_at": event_at,
            "event_delay": event_delay,
        }
        self.msg += words(message)
        self.exp += words(expected)
        self.lines.append(self.pack(fields))

    def pressure(self):
        choice = self.rng.randrange(3)
        if choice == 0:
            return 0, 0
        if choice == 1:
            return 64, 64
        return 160, 160

    @staticmethod
    def pack(fields):
        value, shift = 0, 0
        for name, width in FIELDS:
            assert fields[name] < (1 << width), name
            value |= fields[name] << shift
            shift += width
        assert shift <= CASE_BITS
        return value

    def write(self, outdir):
        end = {name: 0 for name, _ in FIELDS}
        end["kind"] = END
        lines = self.lines + [self.pack(end)]
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "cases.hex"), "w") as file:
            file.writelines(f"{line:064x}\n" for line in lines)
        with open(os.path.join(outdir, "msg.hex"), "w") as file:
            file.writelines(f"{word:016x}\n" for word in self.msg or [0])
        with open(os.path.join(outdir, "exp.hex"), "w") as file:
            file.writelines(f"{word:016x}\n" for word in self.exp or [0])


def out_length(cases, op):
    if op in DIGEST:
        return DIGEST[op]
    return cases.rng.choice([1, 7, 8, 9, 16, 32, 64, RATE[op] - 1, RATE[op], RATE[op] + 1, 3 * RATE[op]])


def main():
    outdir = sys.argv[1]
    cases = Cases(seed=20240817)
    ops = (SHA3_256, SHA3_512, SHAKE128, SHAKE256)

    # short messages, every final beat size
    for op in ops:
        for length in range(0, 18):
            gap, ready = cases.pressure()
            cases.add(op, length, out_length(cases, op), absorb_gap=gap, ready_gap=ready)

    # lengths around every rate boundary and its multiples
    for op in ops:
        for rate in sorted(set(RATE.values())):
            for multiple in (1, 2, 3):
                for delta in (-9, -8, -7, -1, 0, 1, 7, 8, 9):
                    gap, ready = cases.pressure()
                    cases.add(op, multiple * rate + delta, out_length(cases, op),
                              absorb_gap=gap, ready_gap=ready)

    # truncated digests and output lengths around the rate
    for length in (1, 5, 8, 17, 31):
        cases.add(SHA3_256, 40, length, ready_gap=64)
    for length in (1, 9, 63):
        cases.add(SHA3_512, 40, length, ready_gap=64)
    for op in (SHAKE128, SHAKE256):
        rate = RATE[op]
        for length in (rate - 8, rate - 1, rate, rate + 1, rate + 8, 2 * rate, 2 * rate + 3):
            gap, ready = cases.pressure()
            cases.add(op, 34, length, absorb_gap=gap, ready_gap=ready)

    # long squeezes
    cases.add(SHAKE128, 34, 5000)
    cases.add(SHAKE128, 34, 4321, ready_gap=96)
    cases.add(SHAKE256, 33, 4000)
    cases.add(SHAKE256, 64, 3001, ready_gap=160)

    # unbounded squeezes ended by the stop
    for beats, delay in ((1, 0), (4, 3), (20, 0), (21, 0), (22, 0), (42, 2), (63, 0), (100, 5), (400, 0)):
        gap, ready = cases.pressure()
        cases.add(SHAKE128, 34, 0, kind=STOP, absorb_gap=gap, ready_gap=ready,
                  event_at=beats, event_delay=delay, exp_len=8 * (beats + delay + 2))
    cases.add(SHAKE256, 33, 0, kind=STOP, ready_gap=64, event_at=50, event_delay=1,
              exp_len=8 * 53)

    # aborts, each followed by a full hash of the same mode
    for op, length, beats, gap in ((SHA3_256, 600, 5, 64), (SHA3_256, 600, 17, 64),
                                   (SHAKE128, 1000, 21, 64), (SHAKE128, 1000, 40, 64),
                                   (SHA3_512, 300, 9, 64), (SHAKE256, 40, 0, 64),
                                   (SHAKE128, 1000, 25, 0), (SHA3_256, 600, 30, 0),
                                   (SHA3_512, 300, 12, 0)):
        cases.add(op, length, out_length(cases, op), kind=ABORT_ABSORB, absorb_gap=gap,
                  event_at=beats)
        cases.add(op, length, out_length(cases, op), absorb_gap=64, ready_gap=64)
    for op, out_len, beats in ((SHAKE128, 1000, 3), (SHAKE256, 500, 17), (SHAKE128, 0, 30),
                               (SHA3_512, 64, 2), (SHAKE128, 0, 10)):
        cases.add(op, 100, out_len, kind=ABORT_SQUEEZE, ready_gap=64, event_at=beats,
                  exp_len=max(out_len, 8 * (beats + 4)))
        cases.add(op, 100, out_length(cases, op), ready_gap=64)
    for op in ops:
        cases.add(op, 500, out_length(cases, op), kind=OTHER_ABORT, absorb_gap=32, ready_gap=32,
                  event_at=10)

    # reset in mid-command, then a command in the first cycle after it
    for op, beats in ((SHAKE128, 30), (SHA3_256, 3)):
        cases.add(op, 600, out_length(cases, op), kind=RESET, absorb_gap=32, event_at=beats)
        cases.add(op, 600, out_length(cases, op), absorb_gap=32)

    # a reset of one clock edge while an output beat waits for ready
    for op, out_len, beats in ((SHAKE128, 3 * 168, 5), (SHA3_512, 64, 2)):
        cases.add(op, 200, out_len, kind=RESET_SQUEEZE, ready_gap=32, event_at=beats)
        cases.add(op, 200, out_length(cases, op))

    # throughput, back to back at full rate
    cases.add(SHAKE128, 40 * 168, 20 * 168, kind=PERF)
    cases.add(SHA3_256, 30 * 136, 32, kind=PERF)
    cases.add(SHA3_512, 30 * 72 + 5, 64, kind=PERF)
    cases.add(SHAKE256, 30 * 136 + 64, 20 * 136, kind=PERF)

    cases.write(outdir)
    print(f"{len(cases.lines)} cases, {len(cases.msg)} message words, "
          f"{len(cases.exp)} result words in {outdir}")


if __name__ == "__main__":
    main()
