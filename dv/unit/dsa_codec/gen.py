"""Stimulus and expected values for the ML-DSA codec unit test.

Run as ``python3 dv/unit/dsa_codec/gen.py OUTDIR``. Writes

- ``cases.txt``: one case a line, ``op pset slot_a slot_b slot_c row first last
  in_offset in_beats preload_a preload_b preload_c expect out_offset out_beats
  flag stall abort_at reset_at group name``. Offsets of -1 mean none, a flag of
  -1 is not checked, stall 0 is none, 1 random stalls on every port and 2 a
  sink that stalls most cycles. Cases of one nonzero group must take the same
  number of cycles.
- ``in.hex``: sk beats, 64 bits, bytes packed from bit 0
- ``poly.hex``: 256 coefficients a polynomial, stored values in [0, q)
- ``out.hex``: expected output beats as last, nbytes and data (bits 68, 67:64
  and 63:0)

The expected values come from the functions below, written from FIPS 204
(Algorithms 16 to 20 for the packing, 36 to 39 for Decompose, HighBits,
LowBits and MakeHint, and the norm checks of Algorithm 7).
"""

import pathlib
import random
import sys

Q = 8380417
N = 256
D = 13
BEAT = 8
SLOTS = 48
SEED = 20261222

OP_UNPACK_ETA = 0
OP_UNPACK_T0 = 1
OP_W1_ENCODE = 2
OP_CHECK_Z = 3
OP_HINT = 4
OP_PACK_Z = 5
OP_PACK_HINT = 6

# FIPS 204, Table 1
PARAMS = {
    0: dict(name="44", k=4, l=4, eta=2, gamma1=1 << 17, gamma2=(Q - 1) // 88, beta=78, omega=80),
    1: dict(name="65", k=6, l=5, eta=4, gamma1=1 << 19, gamma2=(Q - 1) // 32, beta=196, omega=55),
    2: dict(name="87", k=8, l=7, eta=2, gamma1=1 << 19, gamma2=(Q - 1) // 32, beta=120, omega=75),
}


# conversions, Algorithms 9 to 13
def integer_to_bits(x, alpha):
    return [(x >> i) & 1 for i in range(alpha)]


def bits_to_integer(bits):
    return sum(bit << i for i, bit in enumerate(bits))


def bits_to_bytes(bits):
    out = bytearray((len(bits) + 7) // 8)
    for i, bit in enumerate(bits):
        out[i // 8] |= bit << (i % 8)
    return bytes(out)


def bytes_to_bits(data):
    return [(byte >> j) & 1 for byte in data for j in range(8)]


def bitlen(x):
    return x.bit_length()


# packing, Algorithms 16 to 19
def simple_bit_pack(w, b):
    bits = []
    for coefficient in w:
        assert 0 <= coefficient <= b
        bits += integer_to_bits(coefficient, bitlen(b))
    return bits_to_bytes(bits)


def bit_pack(w, a, b):
    bits = []
    for coefficient in w:
        assert -a <= coefficient <= b
        bits += integer_to_bits(b - coefficient, bitlen(a + b))
    return bits_to_bytes(bits)


def bit_unpack(v, a, b):
    c = bitlen(a + b)
    bits = bytes_to_bits(v)
    return [b - bits_to_integer(bits[i * c:(i + 1) * c]) for i in range(N)]


# HintBitPack, Algorithm 20
def hint_bit_pack(h, omega, k):
    y = bytearray(omega + k)
    index = 0
    for i in range(k):
        for j in range(N):
            if h[i][j]:
                y[index] = j
                index += 1
        y[omega + i] = index
    return bytes(y)


# Algorithms 36 to 39
def mod_pm(m, alpha):
    r = m % alpha
    return r - alpha if r > alpha // 2 else r


def decompose(r, gamma2):
    r_plus = r % Q
    r0 = mod_pm(r_plus, 2 * gamma2)
    if r_plus - r0 == Q - 1:
        return 0, r0 - 1
    return (r_plus - r0) // (2 * gamma2), r0


def high_bits(r, gamma2):
    return decompose(r, gamma2)[0]


def low_bits(r, gamma2):
    return decompose(r, gamma2)[1]


def make_hint(z, r, gamma2):
    return int(high_bits(r, gamma2) != high_bits(r + z, gamma2))


def norm(w):
    return max(abs(mod_pm(x % Q, Q)) for x in w)


def w1_encode_poly(w, gamma2):
    return simple_bit_pack([high_bits(x, gamma2) for x in w], (Q - 1) // (2 * gamma2) - 1)


def to_beats(data):
    assert len(data) % BEAT == 0
    return [int.from_bytes(data[i:i + BEAT], "little") for i in range(0, len(data), BEAT)]


def stream_beats(data):
    """Output beats with last and nbytes, the final one short."""
    beats = []
    for start in range(0, len(data), BEAT):
        chunk = data[start:start + BEAT]
        beats.append((start + BEAT >= len(data), len(chunk), int.from_bytes(chunk, "little")))
    return beats


class Builder:
    def __init__(self, rng):
        self.rng = rng
        self.cases = []
        self.inputs = []
        self.polys = []
        self.outputs = []

    def poly(self, values):
        assert len(values) == N
        stored = [x % Q for x in values]
        offset = len(self.polys)
        self.polys.extend(stored)
        return offset

    def slots(self, count=3):
        return self.rng.sample(range(SLOTS), count)

    def add(self, name, op, pset, *, row=0, first=0, last=0, data=None, preload=(None, None, None),
            expect=None, output=None, final_last=True, flag=0, stall=1, abort_at=0, reset_at=0,
            group=0, slots=None):
        slot_a, slot_b, slot_c = slots if slots is not None else self.slots()
        in_offset, in_beats = -1, 0
        if data is not None:
            in_offset, in_beats = len(self.inputs), len(data) // BEAT
            self.inputs.extend(to_beats(data))
        out_offset, out_beats = -1, 0
        if output is not None:
            beats = stream_beats(output)
            if not final_last:
                beats = [(0, nbytes, value) for _, nbytes, value in beats]
            out_offset, out_beats = len(self.outputs), len(beats)
            self.outputs.extend(beats)
        offsets = [-1 if p is None else self.poly(p) for p in preload]
        fields = (op, pset, slot_a, slot_b, slot_c, row, first, last, in_offset, in_beats, *offsets,
                  -1 if expect is None else self.poly(expect), out_offset, out_beats, flag, stall,
                  abort_at, reset_at, group, name)
        self.cases.append(fields)

    # sk pieces, skDecode (Algorithm 25)
    def unpack_eta(self, name, pset, values, **options):
        p = PARAMS[pset]
        eta = p["eta"]
        width = bitlen(2 * eta)
        bits = []
        for value in values:
            bits += integer_to_bits(value, width)
        data = bits_to_bytes(bits)
        coefficients = bit_unpack(data, eta, eta)
        assert coefficients == [eta - v for v in values]
        flag = int(any(not -eta <= c <= eta for c in coefficients))
        options = {"flag": flag, **options}
        self.add(name, OP_UNPACK_ETA, pset, data=data, expect=coefficients, **options)

    def unpack_t0(self, name, pset, values, **options):
        bits = []
        for value in values:
            bits += integer_to_bits(value, D)
        data = bits_to_bytes(bits)
        coefficients = bit_unpack(data, (1 << (D - 1)) - 1, 1 << (D - 1))
        self.add(name, OP_UNPACK_T0, pset, data=data, expect=coefficients, **options)

    def w1_encode(self, name, pset, w, last=1, **options):
        gamma2 = PARAMS[pset]["gamma2"]
        self.add(name, OP_W1_ENCODE, pset, last=last, preload=(w, None, None),
                 output=w1_encode_poly(w, gamma2), final_last=bool(last), **options)

    def check_z(self, name, pset, z, **options):
        p = PARAMS[pset]
        flag = int(norm(z) >= p["gamma1"] - p["beta"])
        options = {"flag": flag, **options}
        self.add(name, OP_CHECK_Z, pset, preload=(z, None, None), **options)

    def pack_z(self, name, pset, z, **options):
        gamma1 = PARAMS[pset]["gamma1"]
        centered = [mod_pm(x % Q, Q) for x in z]
        self.add(name, OP_PACK_Z, pset, preload=(z, None, None),
                 output=bit_pack(centered, gamma1 - 1, gamma1), final_last=False, **options)

    def hint_rows(self, name, pset, rows, pack=True, **options):
        """HINT for each row (w, cs2, ct0), then PACK_HINT when the count allows."""
        p = PARAMS[pset]
        gamma2, beta, omega, k = p["gamma2"], p["beta"], p["omega"], p["k"]
        assert len(rows) == k
        hints = []
        for i, (w, cs2, ct0) in enumerate(rows):
            r = [(a - b) % Q for a, b in zip(w, cs2)]
            h = [make_hint(-c, (a - b + c) % Q, gamma2) for a, b, c in zip(w, cs2, ct0)]
            hints.append(h)
            flag = int(max(abs(low_bits(x, gamma2)) for x in r) >= gamma2 - beta
                       or norm(ct0) >= gamma2)
            total = sum(map(sum, hints))
            if i == k - 1:
                flag |= int(total > omega)
            self.add(f"{name}_row{i}", OP_HINT, pset, row=i, first=int(i == 0),
                     last=int(i == k - 1), preload=(w, cs2, ct0), flag=flag, **options)
        total = sum(map(sum, hints))
        if pack and total <= omega:
            if options.get("group"):
                options = {**options, "group": options["group"] + 50}
            self.add(f"{name}_pack", OP_PACK_HINT, pset, output=hint_bit_pack(hints, omega, k),
                     **options)
        return total


def hint_row(rng, pset, positions, r0_override=None, ct0_override=None, corner=()):
    """w, cs2 and ct0 with hints exactly at positions when no override applies."""
    p = PARAMS[pset]
    gamma2, beta = p["gamma2"], p["beta"]
    top = (Q - 1) // (2 * gamma2)
    w, cs2, ct0 = [], [], []
    for j in range(N):
        r1 = rng.randrange(top)
        if j in positions:
            margin = rng.randrange(60)
            push = beta + 1 + margin + rng.randrange(gamma2 // 2)
            push = min(push, gamma2 - 1)
            if rng.randrange(2):
                r0, c = gamma2 - beta - 1 - margin, push
            else:
                r0, c = -(gamma2 - beta - 1 - margin), -push
        else:
            r0 = rng.randrange(-(gamma2 // 2), gamma2 // 2)
            c = rng.randrange(-(gamma2 // 4), gamma2 // 4)
        if r0_override and j in r0_override:
            r0, c = r0_override[j], 0
        if ct0_override and j in ct0_override:
            r0, c = 0, ct0_override[j]
        r = (r1 * 2 * gamma2 + r0) % Q
        if j in corner:
            r, c = Q - 1, 0
        s = rng.choice([rng.randrange(-beta, beta + 1), rng.randrange(Q)])
        w.append((r + s) % Q)
        cs2.append(s % Q)
        ct0.append(c % Q)
    return w, cs2, ct0


def spread(rng, total, k):
    """Hint positions per row adding up to total, some rows empty."""
    counts = [0] * k
    for _ in range(total):
        counts[rng.randrange(k)] += 1
    if k > 2 and total > 0:
        counts[-2] += counts[1]
        counts[1] = 0
    return [sorted(rng.sample(range(N), c)) for c in counts]


def build(rng):
    b = Builder(rng)

    for pset, p in PARAMS.items():
        tag = p["name"]
        eta, gamma1, gamma2, beta, omega, k = (p["eta"], p["gamma1"], p["gamma2"], p["beta"],
                                               p["omega"], p["k"])
        width = bitlen(2 * eta)

        # s1, s2 and t0
        for index in range(2):
            b.unpack_eta(f"eta_{tag}_random{index}", pset,
                         [rng.randrange(2 * eta + 1) for _ in range(N)])
            b.unpack_t0(f"t0_{tag}_random{index}", pset, [rng.randrange(1 << D) for _ in range(N)])
        b.unpack_eta(f"eta_{tag}_ends", pset, [0, 2 * eta] * (N // 2), stall=2)
        b.unpack_t0(f"t0_{tag}_ends", pset, [0, (1 << D) - 1, 1 << (D - 1), 1] * (N // 4),
                    stall=2)

        # the other ops without stalls, twice each on different data
        for index in range(2):
            b.unpack_t0(f"t0_{tag}_timed{index}", pset, [rng.randrange(1 << D) for _ in range(N)],
                        stall=0, group=130 + pset)
            b.w1_encode(f"w1_{tag}_timed{index}", pset, [rng.randrange(Q) for _ in range(N)],
                        last=index, stall=0, group=140 + pset)
            b.pack_z(f"packz_{tag}_timed{index}", pset,
                     [rng.randrange(-gamma1 + 1, gamma1 + 1) % Q for _ in range(N)], stall=0,
                     group=150 + pset)

        # one bad eta value at a time: the flag and the cycle count do not depend on where
        group = 100 + pset
        positions = [0, 255, 1, 2, 3, 4, 5, 63, 64, 127, 128, 129, 200, 254]
        if pset == 0:
            positions = list(range(N))
        b.unpack_eta(f"eta_{tag}_clean_timed", pset, [rng.randrange(2 * eta + 1) for _ in range(N)],
                     stall=0, group=group)
        for position in positions:
            values = [rng.randrange(2 * eta + 1) for _ in range(N)]
            values[position] = rng.randrange(2 * eta + 1, 1 << width)
            b.unpack_eta(f"eta_{tag}_bad{position}", pset, values, stall=0, group=group)
        for bad in range(2 * eta + 1, 1 << width):
            values = [rng.randrange(2 * eta + 1) for _ in range(N)]
            values[rng.randrange(N)] = bad
            b.unpack_eta(f"eta_{tag}_value{bad}", pset, values)

        # w1Encode, with 0, q - 1, the Decompose corner and the edges of each interval
        edges = [0, 1, Q - 1, Q - 2, Q - 1 - gamma2, Q - gamma2, Q - gamma2 + 1, gamma2, gamma2 + 1,
                 gamma2 - 1, 2 * gamma2, 2 * gamma2 - 1, 2 * gamma2 + 1, 3 * gamma2, 3 * gamma2 + 1,
                 (Q - 1) // 2, (Q + 1) // 2]
        for index in range(2):
            w = [rng.randrange(Q) for _ in range(N)]
            for j, value in enumerate(edges):
                w[rng.randrange(N)] = value
            b.w1_encode(f"w1_{tag}_random{index}", pset, w, last=index)
        top = (Q - 1) // (2 * gamma2)
        w = []
        while len(w) < N:
            m = rng.randrange(top + 1)
            w += [(m * 2 * gamma2 + delta) % Q for delta in (-gamma2 - 1, -gamma2, -gamma2 + 1,
                                                              gamma2 - 1, gamma2, gamma2 + 1, 0, -1)]
        b.w1_encode(f"w1_{tag}_edges", pset, w[:N], stall=2)

        # ||z|| against gamma1 - beta, on both signs and at several places
        bound = gamma1 - beta
        group = 110 + pset
        for position in (0, 255, 77):
            for value, sign in ((bound - 1, 1), (bound, 1), (bound - 1, -1), (bound, -1)):
                z = [rng.randrange(-bound + 1, bound) % Q for _ in range(N)]
                z[position] = (sign * value) % Q
                b.check_z(f"z_{tag}_at{position}_{'+' if sign > 0 else '-'}{value}", pset, z,
                          stall=0, group=group)
        z = [rng.choice([0, Q - 1, 1, bound - 1, Q - bound + 1]) for _ in range(N)]
        b.check_z(f"z_{tag}_small", pset, z)
        b.check_z(f"z_{tag}_large", pset, [rng.randrange(Q) for _ in range(N)])

        # BitPack of z over its whole range
        for index in range(2):
            z = [rng.randrange(-gamma1 + 1, gamma1 + 1) % Q for _ in range(N)]
            z[0], z[1], z[2], z[255] = (-gamma1 + 1) % Q, gamma1, 0, Q - 1
            b.pack_z(f"packz_{tag}_random{index}", pset, z, stall=1 + index)

        # hints: an ordinary iteration, the norm edges of r0 and ct0, counts of omega and omega + 1
        rows = [hint_row(rng, pset, set(rng.sample(range(N), rng.randrange(omega // k + 1))))
                for _ in range(k)]
        b.hint_rows(f"hint_{tag}_random", pset, rows)
        rows = [hint_row(rng, pset, set(), corner={0, 5, 255}) for _ in range(k)]
        b.hint_rows(f"hint_{tag}_corner", pset, rows)

        edge = gamma2 - beta
        for label, override in (("r0_pass", {0: edge - 1, 255: -(edge - 1)}),
                                ("r0_fail_high", {17: edge}), ("r0_fail_low", {255: -edge})):
            rows = [hint_row(rng, pset, set(), r0_override=override if i == 1 else None)
                    for i in range(k)]
            b.hint_rows(f"hint_{tag}_{label}", pset, rows, stall=0, group=120 + pset)
        for label, override in (("ct0_pass", {3: gamma2 - 1, 250: -(gamma2 - 1)}),
                                ("ct0_fail_high", {0: gamma2}), ("ct0_fail_low", {128: -gamma2})):
            rows = [hint_row(rng, pset, set(), ct0_override=override if i == k - 1 else None)
                    for i in range(k)]
            b.hint_rows(f"hint_{tag}_{label}", pset, rows, stall=0, group=120 + pset)

        for extra in (0, 1):
            for trial in range(2):
                placed = spread(rng, omega + extra, k)
                rows = [hint_row(rng, pset, set(positions)) for positions in placed]
                total = b.hint_rows(f"hint_{tag}_count{omega + extra}_{trial}", pset, rows,
                                    stall=2 if trial else 1)
                assert total == omega + extra, (tag, total)

        # every hint in one row, with the omega-th at position 255
        positions = list(range(N - omega, N))
        rows = [hint_row(rng, pset, set(positions) if i == k - 1 else set()) for i in range(k)]
        assert b.hint_rows(f"hint_{tag}_tail", pset, rows) == omega

    # abort in mid-command, then a command that must run normally
    for op_index, (op_name, maker) in enumerate((
            ("eta", lambda n, **o: b.unpack_eta(n, 0, [1] * N, **o)),
            ("t0", lambda n, **o: b.unpack_t0(n, 1, [rng.randrange(1 << D) for _ in range(N)], **o)),
            ("w1", lambda n, **o: b.w1_encode(n, 2, [rng.randrange(Q) for _ in range(N)], **o)),
            ("packz", lambda n, **o: b.pack_z(n, 0, [rng.randrange(1 << 17) for _ in range(N)], **o)),
            ("z", lambda n, **o: b.check_z(n, 1, [rng.randrange(Q) for _ in range(N)], **o)))):
        for at in (3, 20 + 7 * op_index):
            maker(f"abort_{op_name}_at{at}", abort_at=at, flag=-1)
            maker(f"after_abort_{op_name}_at{at}")

    # abort in a HINT row and in PACK_HINT, which keeps the hint state for a second pack
    p = PARAMS[1]
    rows = [hint_row(rng, 1, set(rng.sample(range(N), 7))) for _ in range(p["k"])]
    for at in (3, 30):
        w, cs2, ct0 = rows[0]
        b.add(f"abort_hint_at{at}", OP_HINT, 1, first=1, preload=(w, cs2, ct0), flag=-1,
              abort_at=at)
    b.hint_rows("after_abort_hint", 1, rows, pack=False)
    hints = [[make_hint(-c, (a - s + c) % Q, p["gamma2"]) for a, s, c in zip(*row)] for row in rows]
    packed = hint_bit_pack(hints, p["omega"], p["k"])
    b.add("abort_pack_hint_at4", OP_PACK_HINT, 1, output=packed, flag=-1, abort_at=4)
    b.add("after_abort_pack_hint", OP_PACK_HINT, 1, output=packed)

    # reset in mid-command, then a command in the first cycle after reset
    for at in (1, 9, 40):
        b.unpack_t0(f"reset_t0_at{at}", 2, [rng.randrange(1 << D) for _ in range(N)], reset_at=at,
                    flag=-1)
        b.w1_encode(f"after_reset_w1_at{at}", 0, [rng.randrange(Q) for _ in range(N)])
    b.w1_encode("reset_w1", 1, [rng.randrange(Q) for _ in range(N)], reset_at=30, flag=-1)
    rows = [hint_row(rng, 2, set(rng.sample(range(N), 5))) for _ in range(PARAMS[2]["k"])]
    b.hint_rows("after_reset_hint", 2, rows)
    return b


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    b = build(random.Random(SEED))
    with (outdir / "cases.txt").open("w") as f:
        for case in b.cases:
            f.write(" ".join(str(x) for x in case) + "\n")
    (outdir / "in.hex").write_text("".join(f"{x:016x}\n" for x in b.inputs) or "0\n")
    (outdir / "poly.hex").write_text("".join(f"{x:06x}\n" for x in b.polys))
    (outdir / "out.hex").write_text("".join(f"{(last << 68) | (nbytes << 64) | data:018x}\n"
                                            for last, nbytes, data in b.outputs))
    print(f"{len(b.cases)} cases, {len(b.inputs)} input beats, {len(b.polys) // N} polynomials, "
          f"{len(b.outputs)} output beats")


if __name__ == "__main__":
    main()
