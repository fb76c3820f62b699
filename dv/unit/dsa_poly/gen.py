#!/usr/bin/env python3
"""Stimulus and expected values for the ML-DSA polynomial unit testbench.

Run as gen.py OUTDIR. It writes:
  script.hex  test steps, four 32-bit words each (see STEP_* below)
  data.hex    coefficient blocks, 256 values each, in position order
  cases.txt   one line per case, to read next to the log

Every expected value is computed here with NumPy. The forward transform is
checked against a direct evaluation, coefficient i of NTT(a) being
a(zeta^(2 BitRev8(i) + 1)) mod q with zeta = 1753, which is the order of
FIPS 204, Algorithm 41. The inverse is checked against the interpolation
that undoes that evaluation, and ring products against a schoolbook
negacyclic convolution. The generator also checks that
rtl/dpq_dsa_poly_tables_pkg.sv is what scripts/gen_dsa_poly_tables.py writes.
"""

import importlib.util
import pathlib
import random
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]

Q = 8380417
N = 256
ZETA = 1753
SLOTS = 48
SEED = 20261221

# steps
STEP_END = 0
STEP_CASE = 1
STEP_LOAD = 2
STEP_CMD = 3
STEP_WAIT = 4
STEP_CHECK = 5
STEP_ABORT = 6
STEP_RESET = 7
STEP_IDLE = 8
STEP_STREAM = 9

# command flags
FLAG_WAIT = 1
FLAG_MEASURE = 2
FLAG_WATCH = 4
FLAG_FIRST_CYCLE = 8

# operations, as dsa_poly_op_e
NTT = 0
INTT = 1
MUL = 2
MAC = 3
ADD = 4
SUB = 5

# case kinds, named in the testbench
KIND_NTT = 0
KIND_INTT = 1
KIND_RING = 2
KIND_MUL = 3
KIND_MAC = 4
KIND_ADD = 5
KIND_SUB = 6
KIND_BACK_TO_BACK = 7
KIND_ABORT = 8
KIND_RESET = 9


def bitrev8(value):
    return int(f"{value:08b}"[::-1], 2)


def power_matrix(exponents):
    """M[i][j] = zeta^(e_i * j) mod q, built row by row with exact integers."""
    matrix = np.zeros((N, N), dtype=np.int64)
    for i, exponent in enumerate(exponents):
        root = pow(ZETA, exponent, Q)
        value = 1
        for j in range(N):
            matrix[i, j] = value
            value = value * root % Q
    return matrix


EVALUATE = power_matrix([2 * bitrev8(i) + 1 for i in range(N)])
INTERPOLATE = power_matrix([(-(2 * bitrev8(i) + 1)) % (2 * N) for i in range(N)]).T
N_INVERSE = pow(N, -1, Q)


def mat_mod(matrix, vector):
    # every product is below 2^46 and a row of 256 of them below 2^54
    return [int(x) for x in (matrix @ np.array(vector, dtype=np.int64)) % Q]


def ntt(poly):
    return mat_mod(EVALUATE, poly)


def ntt_inverse(poly_hat):
    return [x * N_INVERSE % Q for x in mat_mod(INTERPOLATE, poly_hat)]


def negacyclic(a, b):
    full = np.convolve(np.array(a, dtype=np.int64), np.array(b, dtype=np.int64))
    product = full[:N].copy()
    product[: N - 1] -= full[N:]
    return [int(x) % Q for x in product]


def pointwise(a, b):
    return [int(x) for x in (np.array(a, dtype=np.int64) * np.array(b, dtype=np.int64)) % Q]


def add(a, b):
    return [int(x) for x in (np.array(a, dtype=np.int64) + np.array(b, dtype=np.int64)) % Q]


def sub(a, b):
    return [int(x) for x in (np.array(a, dtype=np.int64) - np.array(b, dtype=np.int64)) % Q]


class Script:
    def __init__(self):
        self.steps = []
        self.blocks = []
        self.cases = []

    def block(self, values):
        assert len(values) == N and all(0 <= x < Q for x in values)
        self.blocks.append(list(values))
        return len(self.blocks) - 1

    def case(self, kind, text):
        number = len(self.cases)
        self.cases.append(f"case {number}: {text}")
        self.steps.append((STEP_CASE, number, kind, 0))

    def load(self, slot, values):
        self.steps.append((STEP_LOAD, slot, self.block(values), 0))

    def check(self, slot, values):
        self.steps.append((STEP_CHECK, slot, self.block(values), 0))

    def cmd(self, op, a, b=0, c=0, flags=FLAG_WAIT | FLAG_MEASURE):
        assert max(a, b, c) < SLOTS
        if op in (NTT, INTT):
            assert a != b
        elif op == MAC:
            assert len({a & 3, b & 3, c & 3}) == 3
        else:
            assert a & 3 != b & 3
        word = op | (a << 8) | (b << 16) | (c << 24)
        self.steps.append((STEP_CMD, word, flags, 0))

    def wait(self):
        self.steps.append((STEP_WAIT, 0, 0, 0))

    def stream(self, issue_cycles):
        """Starts a run of back-to-back commands whose issue takes issue_cycles in all."""
        self.steps.append((STEP_STREAM, issue_cycles, 0, 0))

    def abort(self, delay, length):
        self.steps.append((STEP_ABORT, delay, length, 0))

    def reset(self, delay, length):
        self.steps.append((STEP_RESET, delay, length, 0))

    def idle(self, cycles):
        self.steps.append((STEP_IDLE, cycles, 0, 0))

    def write(self, outdir):
        self.steps.append((STEP_END, 0, 0, 0))
        with open(outdir / "script.hex", "w") as out:
            for step in self.steps:
                for word in step:
                    out.write(f"{word:08x}\n")
        with open(outdir / "data.hex", "w") as out:
            for values in self.blocks:
                for value in values:
                    out.write(f"{value:06x}\n")
        (outdir / "cases.txt").write_text("\n".join(self.cases) + "\n")


def check_tables():
    spec = importlib.util.spec_from_file_location("gen_dsa_poly_tables",
                                                  ROOT / "scripts" / "gen_dsa_poly_tables.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    committed = (ROOT / "rtl" / "dpq_dsa_poly_tables_pkg.sv").read_text()
    if committed != module.render():
        sys.exit("rtl/dpq_dsa_poly_tables_pkg.sv differs from scripts/gen_dsa_poly_tables.py output")


def self_check():
    """The reference functions agree with each other before anything is written."""
    rng = random.Random(1)
    a = [rng.randrange(Q) for _ in range(N)]
    b = [rng.randrange(Q) for _ in range(N)]
    if ntt_inverse(ntt(a)) != a:
        sys.exit("interpolation does not invert the evaluation")
    if ntt_inverse(pointwise(ntt(a), ntt(b))) != negacyclic(a, b):
        sys.exit("evaluation does not turn the negacyclic product into a pointwise one")
    x = [0] * N
    x[1] = 1
    expected = [pow(ZETA, 2 * bitrev8(i) + 1, Q) for i in range(N)]
    if ntt(x) != expected:
        sys.exit("evaluation order differs from the direct formula")


def main(outdir):
    check_tables()
    self_check()
    rng = random.Random(SEED)

    def rand_poly():
        return [rng.randrange(Q) for _ in range(N)]

    def single(index, value):
        poly = [0] * N
        poly[index] = value
        return poly

    edges = [
        ("all 0", [0] * N),
        (f"all {Q - 1}", [Q - 1] * N),
        ("single 1 at 0", single(0, 1)),
        (f"single {Q - 1} at 255", single(255, Q - 1)),
        ("single 1 at 128", single(128, 1)),
        (f"0 and {Q - 1} alternating", [(Q - 1) * (i & 1) for i in range(N)]),
    ]
    s = Script()

    # forward transform
    for src, dst, flags in [(0, 1, FLAG_WATCH), (47, 2, FLAG_WATCH), (13, 30, 0), (44, 45, 0)]:
        poly = rand_poly()
        s.case(KIND_NTT, f"ntt of random data, slot {src} with scratch {dst}")
        s.load(src, poly)
        s.cmd(NTT, src, dst, flags=FLAG_WAIT | FLAG_MEASURE | flags)
        s.check(src, ntt(poly))
    for label, poly in edges:
        s.case(KIND_NTT, f"ntt of {label}")
        s.load(5, poly)
        s.cmd(NTT, 5, 6)
        s.check(5, ntt(poly))

    # inverse transform
    for src, dst, flags in [(2, 3, FLAG_WATCH), (23, 46, FLAG_WATCH), (10, 11, 0)]:
        poly_hat = rand_poly()
        s.case(KIND_INTT, f"inverse ntt of random data, slot {src} with scratch {dst}")
        s.load(src, poly_hat)
        s.cmd(INTT, src, dst, flags=FLAG_WAIT | FLAG_MEASURE | flags)
        s.check(src, ntt_inverse(poly_hat))
    for label, poly_hat in edges:
        s.case(KIND_INTT, f"inverse ntt of {label}")
        s.load(7, poly_hat)
        s.cmd(INTT, 7, 12)
        s.check(7, ntt_inverse(poly_hat))
    poly = rand_poly()
    s.case(KIND_INTT, "inverse ntt undoes ntt")
    s.load(20, poly)
    s.cmd(NTT, 20, 21)
    s.cmd(INTT, 20, 21)
    s.check(20, poly)

    # ring products through ntt, mul and inverse ntt
    ring_operands = [
        ("random times random", rand_poly(), rand_poly()),
        ("random times random", rand_poly(), rand_poly()),
        (f"all {Q - 1} times all {Q - 1}", [Q - 1] * N, [Q - 1] * N),
        ("x^255 times x", single(255, 1), single(1, 1)),
        (f"random times single {Q - 1} at 200", rand_poly(), single(200, Q - 1)),
        ("all 0 times random", [0] * N, rand_poly()),
    ]
    for label, a, b in ring_operands:
        s.case(KIND_RING, f"ring product, {label}")
        s.load(0, a)
        s.load(5, b)
        s.cmd(NTT, 0, 8)
        s.cmd(NTT, 5, 9)
        s.check(0, ntt(a))
        s.check(5, ntt(b))
        s.cmd(MUL, 0, 5, 14)
        s.check(14, pointwise(ntt(a), ntt(b)))
        s.cmd(INTT, 14, 15)
        s.check(14, negacyclic(a, b))

    # pointwise multiply
    for a_slot, b_slot, c_slot, label in [
        (13, 18, 7, "slots 13, 18 into 7"),
        (0, 1, 2, "slots 0, 1 into 2"),
        (4, 9, 4, "slot_c equal to slot_a"),
        (6, 11, 11, "slot_c equal to slot_b"),
        (47, 46, 45, "slots 47, 46 into 45"),
    ]:
        f, g = rand_poly(), rand_poly()
        s.case(KIND_MUL, f"mul, {label}")
        s.load(a_slot, f)
        s.load(b_slot, g)
        s.cmd(MUL, a_slot, b_slot, c_slot)
        s.check(c_slot, pointwise(f, g))
    for label, f, g in [
        (f"all {Q - 1} squared", [Q - 1] * N, [Q - 1] * N),
        (f"all 0 times all {Q - 1}", [0] * N, [Q - 1] * N),
        ("all 1 times random", [1] * N, rand_poly()),
    ]:
        s.case(KIND_MUL, f"mul, {label}")
        s.load(20, f)
        s.load(21, g)
        s.cmd(MUL, 20, 21, 22)
        s.check(22, pointwise(f, g))

    # multiply-accumulate
    for a_slot, b_slot, c_slot in [(13, 18, 7), (0, 1, 2), (44, 41, 46)]:
        f, g, h = rand_poly(), rand_poly(), rand_poly()
        s.case(KIND_MAC, f"mac, slots {a_slot}, {b_slot} onto {c_slot}")
        s.load(a_slot, f)
        s.load(b_slot, g)
        s.load(c_slot, h)
        s.cmd(MAC, a_slot, b_slot, c_slot)
        s.check(c_slot, add(h, pointwise(f, g)))
    for label, f, g, h in [
        (f"all {Q - 1}", [Q - 1] * N, [Q - 1] * N, [Q - 1] * N),
        ("all 0 onto random", [0] * N, [0] * N, rand_poly()),
        (f"all {Q - 1} squared onto all 0", [Q - 1] * N, [Q - 1] * N, [0] * N),
    ]:
        s.case(KIND_MAC, f"mac, {label}")
        s.load(20, f)
        s.load(21, g)
        s.load(22, h)
        s.cmd(MAC, 20, 21, 22)
        s.check(22, add(h, pointwise(f, g)))

    # add and subtract
    for kind, op, name, function in [(KIND_ADD, ADD, "add", add), (KIND_SUB, SUB, "sub", sub)]:
        for a_slot, b_slot, c_slot, label in [
            (0, 5, 1, "slots 0, 5 into 1"),
            (15, 10, 2, "slots 15, 10 into 2"),
            (8, 21, 8, "slot_c equal to slot_a"),
            (19, 6, 6, "slot_c equal to slot_b"),
        ]:
            f, g = rand_poly(), rand_poly()
            s.case(kind, f"{name}, {label}")
            s.load(a_slot, f)
            s.load(b_slot, g)
            s.cmd(op, a_slot, b_slot, c_slot)
            s.check(c_slot, function(f, g))
        for label, f, g in [
            (f"all {Q - 1} and all {Q - 1}", [Q - 1] * N, [Q - 1] * N),
            (f"all 0 and all {Q - 1}", [0] * N, [Q - 1] * N),
            (f"all {Q - 1} and all 0", [Q - 1] * N, [0] * N),
            ("all 0 and all 0", [0] * N, [0] * N),
        ]:
            s.case(kind, f"{name}, {label}")
            s.load(30, f)
            s.load(25, g)
            s.cmd(op, 30, 25, 31)
            s.check(31, function(f, g))

    # a row of w-hat as the signing loop forms it: three products summed, then the inverse
    s.case(KIND_BACK_TO_BACK, "ntt, mul, mac and inverse ntt back to back, each on the last result")
    rows = [(rand_poly(), rand_poly()) for _ in range(3)]
    for number, (a, b) in enumerate(rows):
        s.load(4 * number, a)
        s.load(4 * number + 1, b)
    s.stream(6 * 256 + 3 * 64 + 256)
    for number in range(3):
        s.cmd(NTT, 4 * number, 40 + number, flags=FLAG_MEASURE)
        s.cmd(NTT, 4 * number + 1, 43 + number, flags=FLAG_MEASURE)
    s.cmd(MUL, 0, 1, 34, flags=FLAG_MEASURE)
    s.cmd(MAC, 4, 5, 34, flags=FLAG_MEASURE)
    s.cmd(MAC, 8, 9, 34, flags=FLAG_MEASURE)
    s.cmd(INTT, 34, 35, flags=FLAG_MEASURE)
    s.wait()
    expected = [0] * N
    for a, b in rows:
        expected = add(expected, negacyclic(a, b))
    for number, (a, b) in enumerate(rows):
        s.check(4 * number, ntt(a))
        s.check(4 * number + 1, ntt(b))
    s.check(34, expected)

    s.case(KIND_BACK_TO_BACK, "every operation back to back, most reading the one before")
    sequence = [
        (NTT, 0, 1, 0),
        (MUL, 0, 6, 7),
        (ADD, 7, 8, 9),
        (SUB, 9, 10, 9),
        (INTT, 9, 3, 0),
        (ADD, 9, 16, 18),
        (MAC, 12, 13, 14),
        (NTT, 14, 15, 0),
        (INTT, 14, 19, 0),
        (MUL, 20, 21, 20),
        (SUB, 22, 23, 24),
        (MAC, 20, 25, 26),
        (NTT, 26, 27, 0),
        (INTT, 2, 28, 0),
    ]
    memory = {}
    for slot in {x for op, a, b, c in sequence for x in ((a, b, c) if op >= MUL else (a,))}:
        memory[slot] = rand_poly()
        s.load(slot, memory[slot])
    for op, a, b, c in sequence:
        if op == NTT:
            memory[a] = ntt(memory[a])
        elif op == INTT:
            memory[a] = ntt_inverse(memory[a])
        elif op == MUL:
            memory[c] = pointwise(memory[a], memory[b])
        elif op == MAC:
            memory[c] = add(memory[c], pointwise(memory[a], memory[b]))
        elif op == ADD:
            memory[c] = add(memory[a], memory[b])
        else:
            memory[c] = sub(memory[a], memory[b])
    s.stream(sum(256 if op in (NTT, INTT) else 64 for op, _, _, _ in sequence))
    for op, a, b, c in sequence:
        s.cmd(op, a, b, c, flags=FLAG_MEASURE)
    s.wait()
    for op, a, b, c in sequence:
        slot = a if op in (NTT, INTT) else c
        s.check(slot, memory[slot])

    # abort
    poly = rand_poly()
    s.case(KIND_ABORT, "ntt aborted in its fourth layer, then a clean ntt")
    s.load(0, poly)
    s.cmd(NTT, 0, 1, flags=0)
    s.abort(110, 3)
    s.load(0, poly)
    s.cmd(NTT, 0, 1, flags=FLAG_WAIT | FLAG_MEASURE | FLAG_WATCH)
    s.check(0, ntt(poly))
    s.case(KIND_ABORT, "abort in the cycle after a mac is taken, held for twenty cycles")
    s.cmd(MAC, 0, 1, 2, flags=0)
    s.abort(0, 20)
    f, g = rand_poly(), rand_poly()
    s.case(KIND_ABORT, "mul aborted while the tail of an inverse ntt is written")
    s.load(4, f)
    s.load(9, g)
    s.cmd(INTT, 12, 13, flags=0)
    s.cmd(MUL, 4, 9, 10, flags=0)
    s.abort(4, 1)
    s.load(4, f)
    s.load(9, g)
    s.cmd(MUL, 4, 9, 10)
    s.check(10, pointwise(f, g))
    s.case(KIND_ABORT, "abort while idle, then an add in the first cycle after it")
    s.abort(3, 2)
    f, g = rand_poly(), rand_poly()
    s.load(1, f)
    s.load(2, g)
    s.cmd(ADD, 1, 2, 3, flags=FLAG_WAIT | FLAG_MEASURE | FLAG_FIRST_CYCLE)
    s.check(3, add(f, g))

    # reset in mid-operation, then a command in the first cycle after it
    poly = rand_poly()
    s.case(KIND_RESET, "reset during an ntt, then a clean ntt in the first cycle after reset")
    s.load(16, poly)
    s.cmd(NTT, 16, 17, flags=0)
    s.reset(150, 3)
    s.load(16, poly)
    s.cmd(NTT, 16, 17, flags=FLAG_WAIT | FLAG_MEASURE | FLAG_FIRST_CYCLE | FLAG_WATCH)
    s.check(16, ntt(poly))
    f, g, h = rand_poly(), rand_poly(), rand_poly()
    s.case(KIND_RESET, "one-cycle reset during a mac, then a mac in the first cycle after reset")
    s.load(0, f)
    s.load(1, g)
    s.load(2, h)
    s.cmd(MAC, 0, 1, 2, flags=0)
    s.reset(40, 1)
    s.load(2, h)
    s.cmd(MAC, 0, 1, 2, flags=FLAG_WAIT | FLAG_MEASURE | FLAG_FIRST_CYCLE)
    s.check(2, add(h, pointwise(f, g)))

    s.write(outdir)


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py OUTDIR")
    target = pathlib.Path(sys.argv[1])
    target.mkdir(parents=True, exist_ok=True)
    main(target)
