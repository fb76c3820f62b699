"""Stimulus and expected values for the sampler unit test.

Run as ``python3 dv/unit/sampler/gen.py OUTDIR``. Writes

- ``cases.txt``: one case a line, ``op ctx slot eta stream_offset stream_beats
  expect_offset backpressure abort_at reset_at cycle_limit queued_slot name``;
  backpressure 0 is none, 1 random stalls on both sides, and 2 a fixed pattern of
  write stalls counted from the command's take; a cycle limit of -1 asks for the
  cycle count of the case before, and a
  queued slot other than -1 runs the same command on the same stream again
  into that slot, offered from the cycle after the first is taken
- ``stream.hex``: the byte streams as 64-bit beats, bytes packed from bit 0
- ``expect.hex``: 256 coefficients a case in storage-address order

SampleNTT (FIPS 203, Algorithm 7) is computed here on the byte stream itself
and cross-checked with the reference model, on the same stream and, for the
seeded cases, with the model's own SHAKE128 from hashlib. SamplePolyCBD comes from the reference model.
"""

import hashlib
import json
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import mlkem, storage  # noqa: E402

Q = 3329
N = 256
RATE = 168
BEAT = 8
OP_NTT = 0
OP_CBD = 1
SEED = 20261220

# cycles allowed beyond the byte rate when nothing stalls
PIPELINE_SLACK = 12
# SampleNTT takes six bytes a cycle and always whole SHAKE128 blocks
BLOCK_TAKES = RATE // 6


def sample_ntt_stream(stream):
    """Algorithm 7 on a given byte stream; returns coefficients and bytes used."""
    coefficients = []
    position = 0
    while len(coefficients) < N:
        if position + 3 > len(stream):
            raise ValueError("stream too short")
        c0, c1, c2 = stream[position : position + 3]
        position += 3
        d1 = c0 + 256 * (c1 % 16)
        d2 = c1 // 16 + 16 * c2
        if d1 < Q:
            coefficients.append(d1)
        if d2 < Q and len(coefficients) < N:
            coefficients.append(d2)
    return coefficients, position


def to_beats(data):
    if len(data) % BEAT:
        data = data + bytes(BEAT - len(data) % BEAT)
    return [int.from_bytes(data[i : i + BEAT], "little") for i in range(0, len(data), BEAT)]


class Builder:
    def __init__(self):
        self.cases = []
        self.beats = []
        self.expect = []

    def add(self, name, op, ctx, slot, eta, stream, stored, backpressure=1, abort_at=0,
            reset_at=0, cycle_limit=0, queued_slot=-1):
        assert len(stored) == N and all(0 <= x < Q for x in stored)
        beats = to_beats(stream)
        self.cases.append(
            (op, ctx, slot, eta, len(self.beats), len(beats), len(self.expect), backpressure,
             abort_at, reset_at, cycle_limit, queued_slot, name)
        )
        self.beats.extend(beats)
        self.expect.extend(stored)

    def add_ntt(self, name, ctx, slot, stream, **options):
        coefficients, used = sample_ntt_stream(stream)
        assert mlkem.sample_ntt_stream(stream) == (coefficients, used)
        if options.get("backpressure", 1) == 0 and not options.get("cycle_limit"):
            options["cycle_limit"] = BLOCK_TAKES * -(-used // RATE) + PIPELINE_SLACK
        self.add(name, OP_NTT, ctx, slot, 0, stream, storage.to_storage(coefficients, True),
                 **options)
        return used

    def add_cbd(self, name, ctx, slot, eta, data, **options):
        assert len(data) == 64 * eta
        if options.get("backpressure", 1) == 0 and not options.get("cycle_limit"):
            options["cycle_limit"] = N // 4 + PIPELINE_SLACK
        self.add(name, OP_CBD, ctx, slot, eta, data, mlkem.sample_poly_cbd(eta, data), **options)

    def write(self, outdir):
        outdir.mkdir(parents=True, exist_ok=True)
        with open(outdir / "cases.txt", "w") as handle:
            for case in self.cases:
                handle.write(" ".join(str(field) for field in case) + "\n")
        with open(outdir / "stream.hex", "w") as handle:
            handle.write("".join(f"{beat:016x}\n" for beat in self.beats))
        with open(outdir / "expect.hex", "w") as handle:
            handle.write("".join(f"{value:03x}\n" for value in self.expect))


def shake_stream(seed, blocks):
    return hashlib.shake_128(seed).digest(RATE * blocks)


def seeded_ntt(builder, name, ctx, slot, seed, **options):
    result = mlkem.sample_ntt(seed)
    stream = shake_stream(seed, result.blocks + 2)
    coefficients, used = sample_ntt_stream(stream)
    assert coefficients == result.coefficients and used == 3 * result.triples
    builder.add_ntt(name, ctx, slot, stream, **options)
    return result.blocks


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py OUTDIR")
    outdir = pathlib.Path(sys.argv[1])
    rng = random.Random(SEED)
    builder = Builder()

    # SampleNTT on matrix seeds rho || j || i
    for number in range(6):
        rho = bytes(rng.randrange(256) for _ in range(32))
        seed = mlkem.matrix_seed(rho, number % 3, number // 3)
        seeded_ntt(builder, f"ntt_seed{number}", number % 2, rng.randrange(24), seed)
    seeded_ntt(builder, "ntt_seed_full_rate", 0, 5, mlkem.matrix_seed(bytes(32), 0, 0),
               backpressure=0)

    # the model's searched worst matrix seed, four blocks
    worst = json.loads((ROOT / "dv/tests/cases/sample_ntt_worst.json").read_text())
    for size, entry in sorted(worst["parameter_sets"].items()):
        seed = mlkem.matrix_seed(bytes.fromhex(entry["rho"]), entry["i"], entry["j"])
        blocks = seeded_ntt(builder, f"ntt_worst_{size}", 1, 23, seed)
        assert blocks == entry["blocks"]

    # long runs of rejected candidates need many blocks
    rejected = bytes([0xFF]) * (RATE * 20)
    tail = shake_stream(b"dorchester sampler tail", 6)
    used = builder.add_ntt("ntt_reject_20_blocks", 0, 7, rejected + tail)
    assert used > RATE * 20
    sparse = bytearray(shake_stream(b"dorchester sparse", 40))
    for position in range(len(sparse)):
        if position % 3 != 2 and rng.random() < 0.93:
            sparse[position] = 0xFF
    builder.add_ntt("ntt_sparse_accepts", 1, 16, bytes(sparse))

    # candidates at the bound: 3328 taken, 3329 and 4095 dropped
    edge = bytearray()
    for _ in range(500):
        first = rng.choice([3328, 3329, 4095, 0, rng.randrange(4096)])
        second = rng.choice([3328, 3329, 4095, 0, rng.randrange(4096)])
        edge += bytes([first & 0xFF, (first >> 8) | ((second & 0xF) << 4), second >> 4])
    builder.add_ntt("ntt_bound_values", 0, 12, bytes(edge))
    builder.add_ntt("ntt_bound_full_rate", 1, 3, bytes(edge), backpressure=0)

    # Two matrix seeds with the same block count but the 256th coefficient at different places in
    # their last block take the same cycle count, with no stalls and with a fixed stall pattern. Each
    # follows a SampleNTT, whose stop delays the source's first beat by a cycle.
    timing_seeds = {3: {}, 4: {}}
    for number in range(4096):
        seed = mlkem.matrix_seed(bytes([0x5C] * 32), number % 64, number // 64)
        result = mlkem.sample_ntt(seed)
        if result.blocks in timing_seeds:
            timing_seeds[result.blocks].setdefault(result.triples, seed)
    for blocks, by_triples in timing_seeds.items():
        early, late = min(by_triples), max(by_triples)
        assert late - early >= 4
        for backpressure in (0, 2):
            for turn, triples in enumerate((early, late)):
                seeded_ntt(builder, f"ntt_time_{blocks}_blocks_{backpressure}_{triples}", 0, 13,
                           by_triples[triples], backpressure=backpressure,
                           cycle_limit=-1 if turn else 0)

    # SamplePolyCBD for eta 2 and 3
    for eta in (2, 3):
        for number in range(3):
            data = mlkem.prf(eta, bytes(rng.randrange(256) for _ in range(32)), number)
            builder.add_cbd(f"cbd{eta}_prf{number}", number % 2, rng.randrange(24), eta, data)
        builder.add_cbd(f"cbd{eta}_full_rate", 1, 9, eta, mlkem.prf(eta, bytes(32), 7),
                        backpressure=0)
        pattern = 0xCC if eta == 2 else 0x38
        builder.add_cbd(f"cbd{eta}_negative", 0, 20, eta, bytes([pattern]) * (64 * eta))
        builder.add_cbd(f"cbd{eta}_ones", 0, 21, eta, bytes([0xFF]) * (64 * eta))

    # CBD takes the same cycle count whatever the secret bytes
    for eta in (2, 3):
        for number, fill in enumerate((0x00, 0xFF, 0x5A)):
            builder.add_cbd(f"cbd{eta}_time_{number}", 1, 14, eta, bytes([fill]) * (64 * eta),
                            backpressure=0, cycle_limit=-1 if number else 0)

    # a second command offered while the first runs
    for eta in (2, 3):
        data = mlkem.prf(eta, bytes(rng.randrange(256) for _ in range(32)), 5)
        builder.add_cbd(f"cbd{eta}_queued", eta - 2, 10, eta, data, queued_slot=11)

    # abort and reset in the middle of a command, then a normal command
    abort_seed = mlkem.matrix_seed(bytes(range(32)), 1, 2)
    seeded_ntt(builder, "ntt_abort", 1, 4, abort_seed, abort_at=30)
    seeded_ntt(builder, "ntt_after_abort", 1, 4, mlkem.matrix_seed(bytes(range(32)), 2, 1))
    builder.add_cbd("cbd3_abort", 0, 6, 3, mlkem.prf(3, bytes(32), 1), abort_at=20)
    builder.add_cbd("cbd3_after_abort", 0, 6, 3, mlkem.prf(3, bytes(32), 2))
    seeded_ntt(builder, "ntt_reset", 0, 2, mlkem.matrix_seed(bytes(32), 1, 1), reset_at=25)
    seeded_ntt(builder, "ntt_after_reset", 0, 2, mlkem.matrix_seed(bytes(32), 1, 2))

    builder.write(outdir)


if __name__ == "__main__":
    main()
