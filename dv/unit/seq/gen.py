#!/usr/bin/env python3
"""Write the sequencer smoke cases and their expected memory images into OUTDIR.

Expected bytes come from the FIPS 203 reference model in dv/model.
"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", ".."))
from dv.model import mlkem  # noqa: E402

OP_KEYGEN, OP_ENCAPS, OP_DECAPS = 1, 2, 3
PSET = {512: 0, 768: 1, 1024: 2}
ST_OK, ST_SLOT_DENIED, ST_SLOT_EMPTY, ST_EK_INVALID, ST_DK_INVALID = 0, 2, 3, 4, 5
ST_BUS_ERROR, ST_ABORTED = 6, 7
FAULT_NONE, FAULT_ABORT, FAULT_READ, FAULT_WRITE, FAULT_DRBG, FAULT_RESET = range(6)
ST_RESET = 0xFF
SLOT_FULL, SLOT_NOT_OWNED, SLOT_EMPTY, SLOT_LOST = 0, 1, 2, 3

WINDOW = 0x4000
WINDOW_BASE = 0x10000
BUFFER_STRIDE = 0x1000
FILL = 0xEE
CFG_WORDS = 48
# cycles the testbench holds each sampler write in the scratchpad in the slow-drain cases
SLOW_DRAIN = 24


def words(data):
    data = bytes(data) + bytes(-len(data) % 8)
    return [int.from_bytes(data[i:i + 8], "little") for i in range(0, len(data), 8)]


class Case:
    def __init__(self, name, op, size, key_slot=False, together=False, ctx=0):
        self.name = name
        self.op = op
        self.size = size
        self.params = mlkem.PARAMETER_SETS[size]
        self.key_slot = key_slot
        self.together = together
        self.ctx = ctx
        self.slot = 5
        self.slot_state = SLOT_FULL
        self.slot_data = bytes(64)
        self.slot_after = bytes(64)
        self.status = ST_OK
        self.drbg = b""
        self.stall = 0
        self.fault = FAULT_NONE
        self.fault_at = 0
        self.pair = 0
        self.steady = False
        self.drain = 0
        self.memory = bytearray([FILL]) * WINDOW
        self.expected = None

    def base(self):
        return WINDOW_BASE + self.ctx * WINDOW

    def place(self, index, data):
        offset = index * BUFFER_STRIDE
        self.memory[offset:offset + len(data)] = data

    def expect(self, index, data):
        offset = index * BUFFER_STRIDE
        self.expected[offset:offset + len(data)] = data

    def config(self):
        cfg = [0] * CFG_WORDS
        cfg[0] = self.op
        cfg[1] = PSET[self.size]
        cfg[2] = int(self.key_slot)
        cfg[3] = self.slot
        cfg[4] = self.status
        cfg[5] = self.slot_state
        cfg[6] = len(self.drbg) // 8
        cfg[7] = self.ctx
        cfg[8] = int(self.together)
        cfg[9] = self.base()
        cfg[10] = self.stall
        cfg[11] = self.fault
        cfg[12] = self.fault_at
        cfg[13] = self.pair
        cfg[14] = int(self.steady)
        cfg[15] = self.drain
        cfg[16:24] = words(self.slot_data)
        cfg[24:32] = words(self.slot_after)
        cfg[32:32 + len(self.drbg) // 8] = words(self.drbg)
        return cfg


def keygen(rng, size, key_slot=False, slot_state=SLOT_FULL, **kw):
    case = Case(f"keygen{size}{'-slot' if key_slot else ''}", OP_KEYGEN, size, key_slot, **kw)
    d, z = rng.randbytes(32), rng.randbytes(32)
    case.drbg = d + z
    ek, dk = mlkem.keygen_internal(case.params, d, z)
    case.expected = bytearray(case.memory)
    case.expect(0, ek)
    if key_slot:
        case.slot_state = slot_state
        case.slot_after = d + z
        if slot_state == SLOT_LOST:
            case.status = ST_SLOT_DENIED
            case.slot_after = bytes(64)
    else:
        case.expect(1, dk)
    return case


def encaps(rng, size, bad_ek=False, **kw):
    case = Case(f"encaps{size}{'-bad' if bad_ek else ''}", OP_ENCAPS, size, **kw)
    ek, _ = mlkem.keygen_internal(case.params, rng.randbytes(32), rng.randbytes(32))
    if bad_ek:
        ek = bytearray(ek)
        index = rng.randrange(256 * case.params.k)
        value = 3329 + rng.randrange(4096 - 3329)
        bit = 12 * index
        number = int.from_bytes(ek[:384 * case.params.k], "little")
        number &= ~(0xFFF << bit)
        number |= value << bit
        ek[:384 * case.params.k] = number.to_bytes(384 * case.params.k, "little")
        ek = bytes(ek)
    m = rng.randbytes(32)
    case.drbg = m
    case.place(0, ek)
    case.expected = bytearray(case.memory)
    outcome = mlkem.encaps(case.params, ek, m)
    if outcome.status == mlkem.EK_INVALID:
        case.status = ST_EK_INVALID
    else:
        case.expect(1, outcome.ciphertext)
        case.expect(2, outcome.key)
    return case


def decaps(rng, size, key_slot=False, tamper=False, bad_dk=False, slot_state=SLOT_FULL,
           seeds=None, **kw):
    tag = "-slot" if key_slot else ""
    tag += "-tampered" if tamper else ""
    tag += "-baddk" if bad_dk else ""
    case = Case(f"decaps{size}{tag}", OP_DECAPS, size, key_slot, **kw)
    d, z, m = seeds if seeds else (rng.randbytes(32), rng.randbytes(32), rng.randbytes(32))
    ek, dk = mlkem.keygen_internal(case.params, d, z)
    _, c = mlkem.encaps_internal(case.params, ek, m)
    if tamper:
        c = bytearray(c)
        c[rng.randrange(len(c))] ^= 1 << rng.randrange(8)
        c = bytes(c)
    if bad_dk:
        dk = bytearray(dk)
        dk[768 * case.params.k + 32 + rng.randrange(32)] ^= 0x01
        dk = bytes(dk)
    if key_slot:
        case.slot_state = slot_state
        case.slot_data = d + z
    else:
        case.place(0, dk)
    case.place(1, c)
    case.expected = bytearray(case.memory)
    if key_slot and slot_state != SLOT_FULL:
        case.status = ST_SLOT_DENIED if slot_state == SLOT_NOT_OWNED else ST_SLOT_EMPTY
        return case
    outcome = mlkem.decaps(case.params, dk, c)
    if outcome.status == mlkem.DK_INVALID:
        case.status = ST_DK_INVALID
    else:
        case.expect(2, outcome.key)
    return case


def build():
    rng = random.Random(203)
    cases = [
        encaps(rng, 768),
        encaps(rng, 512),
        encaps(rng, 1024),
        encaps(rng, 768, ctx=0),
        encaps(rng, 1024, ctx=1, together=True),
        keygen(rng, 768),
        keygen(rng, 512, key_slot=True),
        keygen(rng, 1024),
        decaps(rng, 768),
        decaps(rng, 768, key_slot=True),
        decaps(rng, 512, tamper=True),
        decaps(rng, 1024, key_slot=True, tamper=True),
        encaps(rng, 512, bad_ek=True),
        decaps(rng, 768, bad_dk=True),
        decaps(rng, 512, key_slot=True, slot_state=SLOT_EMPTY),
        keygen(rng, 768, key_slot=True, slot_state=SLOT_LOST),
        keygen(rng, 512, ctx=0),
        decaps(rng, 1024, ctx=1, together=True),
        decaps(rng, 512, key_slot=True, ctx=0),
        encaps(rng, 768, ctx=1, together=True),
    ]
    cases[3].stall = 1
    cases[5].stall = 1
    faults = [
        (encaps(rng, 768, ctx=0), FAULT_ABORT, 2000, ST_ABORTED),
        (decaps(rng, 512, ctx=1, together=True), FAULT_NONE, 0, None),
        (keygen(rng, 768, ctx=1), FAULT_DRBG, 300, ST_ABORTED),
        (decaps(rng, 768, ctx=0), FAULT_READ, 120, ST_BUS_ERROR),
        (encaps(rng, 1024, ctx=1, together=True), FAULT_NONE, 0, None),
        (encaps(rng, 512, ctx=0), FAULT_WRITE, 0, ST_BUS_ERROR),
        (decaps(rng, 1024, key_slot=True, ctx=1), FAULT_ABORT, 5000, ST_ABORTED),
        (encaps(rng, 768, ctx=0), FAULT_NONE, 0, None),
        (keygen(rng, 1024, key_slot=True, ctx=1), FAULT_NONE, 0, None),
        (decaps(rng, 1024, key_slot=True, ctx=0), FAULT_RESET, 3000, ST_RESET),
        (encaps(rng, 768, ctx=1), FAULT_NONE, 0, None),
        (decaps(rng, 768, key_slot=True, ctx=1), FAULT_NONE, 0, None),
    ]
    for case, fault, fault_at, status in faults:
        case.fault = fault
        case.fault_at = fault_at
        if status is not None:
            case.status = status
        cases.append(case)

    # cycle counts of a valid and a tampered ciphertext under one key must match
    for pair, (size, key_slot) in enumerate(((768, False), (768, True), (1024, True)), 1):
        seeds = (rng.randbytes(32), rng.randbytes(32), rng.randbytes(32))
        for tamper in (False, True):
            case = decaps(rng, size, key_slot=key_slot, tamper=tamper, seeds=seeds)
            case.pair = pair
            case.steady = True
            cases.append(case)
    cases.append(decaps(rng, 768, key_slot=True, slot_state=SLOT_NOT_OWNED))

    # sustained encapsulation with both contexts busy
    for _ in range(2):
        cases.append(encaps(rng, 768, ctx=0))
        cases.append(encaps(rng, 768, ctx=1, together=True))

    # The sampler's writes drain slowly, so its done comes well after the keccak has ended on its
    # stop and taken the next matrix entry's command, which must squeeze in full all the same.
    for case in (keygen(rng, 768), encaps(rng, 1024), decaps(rng, 512, key_slot=True)):
        case.drain = SLOW_DRAIN
        cases.append(case)
    return cases


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    cases = build()
    with open(os.path.join(outdir, "count.hex"), "w") as handle:
        handle.write(f"{len(cases):016x}\n")
    with open(os.path.join(outdir, "names.txt"), "w") as handle:
        for case in cases:
            handle.write(case.name + "\n")
    for index, case in enumerate(cases):
        for stem, values in (("cfg", case.config()), ("mem", words(case.memory)),
                             ("exp", words(case.expected))):
            with open(os.path.join(outdir, f"{stem}_{index}.hex"), "w") as handle:
                handle.write("".join(f"{value:016x}\n" for value in values))


if __name__ == "__main__":
    main()
