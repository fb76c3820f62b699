"""Stimulus and expected values for the ML-DSA sampler unit test.

Run as ``python3 dv/unit/dsa_sampler/gen.py OUTDIR``. Writes

- ``cases.txt``: one sampler command a line, ``name op pset slot source data_offset
  data_bytes xof_len expect_offset flag wr_mode abort_at reset_at chain timing``.
  Source 0 absorbs the data into the Keccak unit and squeezes ``xof_len`` bytes
  (0 squeezes until the sampler stops it); source 1 feeds the data to the sampler
  directly, one beat a cycle. Write modes: 0 always ready, 1 ready 70% of cycles,
  2 not ready every third cycle, 3 not ready for 64 cycles once 61 quads are written. Abort
  and reset count cycles from the sampler's take. Chain 1 runs the next line back
  to back with this one. Timing 1 prints the ExpandA figures, 2 requires a beat
  taken every cycle, and 10 or more names a group whose cycle counts must match.
- ``bytes.hex``: the absorbed messages and fed streams, one byte a line
- ``expect.hex``: 256 coefficients a command, in slot order

RejNTTPoly, ExpandMask and SampleInBall are written here from FIPS 204
(Algorithms 14, 18, 19, 29, 30 and 34), with SHAKE from hashlib.
"""

import hashlib
import pathlib
import random
import sys

import numpy as np

Q = 8380417
N = 256
SEED = 20261221
SHAKE128_RATE = 168
SHAKE256_RATE = 136
BALL_BYTES = 2 * SHAKE256_RATE
OP_REJ_NTT = 0
OP_MASK = 1
OP_BALL = 2
PSET_44, PSET_65, PSET_87 = 0, 1, 2
TAU = {PSET_44: 39, PSET_65: 49, PSET_87: 60}
GAMMA1 = {PSET_44: 1 << 17, PSET_65: 1 << 19, PSET_87: 1 << 19}
LAMBDA_BYTES = {PSET_44: 32, PSET_65: 48, PSET_87: 64}
SEARCH_RHOS = 3000


class Xof:
    """An incremental squeeze, from hashlib or from given bytes."""

    def __init__(self, function=None, data=b"", stream=None):
        self.function = function
        self.data = data
        self.stream = stream
        self.position = 0

    def squeeze(self, count):
        end = self.position + count
        if self.stream is not None:
            if end > len(self.stream):
                raise EOFError
            out = self.stream[self.position : end]
        else:
            out = self.function(self.data).digest(end)[self.position :]
        self.position = end
        return out


def coeff_from_three_bytes(b0, b1, b2):
    """FIPS 204, Algorithm 14."""
    if b2 > 127:
        b2 -= 128
    z = (b2 << 16) + (b1 << 8) + b0
    return z if z < Q else None


def rej_ntt_poly(xof):
    """FIPS 204, Algorithm 30, reading three bytes at a time."""
    a = []
    while len(a) < N:
        s = xof.squeeze(3)
        value = coeff_from_three_bytes(*s)
        if value is not None:
            a.append(value)
    return a


def simple_bit_unpack(v, bits):
    """FIPS 204, Algorithm 18."""
    z = int.from_bytes(v, "little")
    return [(z >> (bits * i)) & ((1 << bits) - 1) for i in range(N)]


def bit_unpack(v, a, b):
    """FIPS 204, Algorithm 19."""
    bits = (a + b).bit_length()
    return [b - value for value in simple_bit_unpack(v, bits)]


def expand_mask_poly(rho_pp, nonce, gamma1):
    """FIPS 204, Algorithm 34, one polynomial: rho'' || IntegerToBytes(kappa + r, 2)."""
    c = 1 + (gamma1 - 1).bit_length()
    v = hashlib.shake_256(rho_pp + nonce.to_bytes(2, "little")).digest(32 * c)
    return [value % Q for value in bit_unpack(v, gamma1 - 1, gamma1)]


def sample_in_ball(xof, tau):
    """FIPS 204, Algorithm 29. Returns c and whether all tau positions were placed
    before the squeeze ran out."""
    c = [0] * N
    h = int.from_bytes(xof.squeeze(8), "little")
    try:
        for i in range(N - tau, N):
            j = xof.squeeze(1)[0]
            while j > i:
                j = xof.squeeze(1)[0]
            c[i] = c[j]
            c[j] = -1 if (h >> (i + tau - N)) & 1 else 1
    except EOFError:
        return [value % Q for value in c], False
    return [value % Q for value in c], True


def shake128_xof(seed):
    return Xof(hashlib.shake_128, seed)


def candidates_used(rho):
    """Candidates every ExpandA entry of ML-DSA-87 reads, entry (i, j) at 7 * i + j."""
    data = b"".join(hashlib.shake_128(rho + bytes([j, i])).digest(5 * SHAKE128_RATE)
                    for i in range(8) for j in range(7))
    raw = np.frombuffer(data, dtype=np.uint8).reshape(56, -1, 3).astype(np.int32)
    values = raw[..., 0] | (raw[..., 1] << 8) | ((raw[..., 2] & 127) << 16)
    accepted = np.cumsum(values < Q, axis=1)
    assert (accepted[:, -1] >= N).all()
    return np.argmax(accepted >= N, axis=1) + 1


class Builder:
    def __init__(self):
        self.lines = []
        self.data = bytearray()
        self.expect = []

    def add(self, name, op, pset, slot, source, data, xof_len, coefficients, flag=1, wr_mode=1,
            abort_at=0, reset_at=0, chain=0, timing=0):
        assert len(coefficients) == N and all(0 <= x < Q for x in coefficients)
        self.lines.append((name, op, pset, slot, source, len(self.data), len(data), xof_len,
                           len(self.expect), flag, wr_mode, abort_at, reset_at, chain, timing))
        self.data += data
        self.expect += coefficients

    def expand_a(self, name, rho, j, i, slot, **options):
        seed = rho + bytes([j, i])
        self.add(name, OP_REJ_NTT, PSET_87, slot, 0, seed, 0, rej_ntt_poly(shake128_xof(seed)),
                 flag=0, **options)

    def expand_mask(self, name, pset, rho_pp, nonce, slot, **options):
        gamma1 = GAMMA1[pset]
        message = rho_pp + nonce.to_bytes(2, "little")
        length = 32 * (1 + (gamma1 - 1).bit_length())
        self.add(name, OP_MASK, pset, slot, 0, message, length,
                 expand_mask_poly(rho_pp, nonce, gamma1), flag=0, **options)

    def ball(self, name, pset, ctilde, slot, **options):
        tau = TAU[pset]
        unbounded = Xof(hashlib.shake_256, ctilde)
        c, placed = sample_in_ball(unbounded, tau)
        assert placed and unbounded.position <= BALL_BYTES
        stream = hashlib.shake_256(ctilde).digest(BALL_BYTES)
        assert sample_in_ball(Xof(stream=stream), tau) == (c, True)
        self.add(name, OP_BALL, pset, slot, 0, ctilde, BALL_BYTES, c, flag=0, **options)

    def ball_stream(self, name, pset, stream, slot, **options):
        assert len(stream) == BALL_BYTES
        c, placed = sample_in_ball(Xof(stream=stream), TAU[pset])
        self.add(name, OP_BALL, pset, slot, 1, stream, BALL_BYTES, c, flag=int(not placed),
                 **options)
        return placed

    def rej_stream(self, name, stream, slot, **options):
        c = rej_ntt_poly(Xof(stream=stream))
        self.add(name, OP_REJ_NTT, PSET_87, slot, 1, stream, 0, c, flag=0, **options)

    def write(self, outdir):
        outdir.mkdir(parents=True, exist_ok=True)
        with open(outdir / "cases.txt", "w") as handle:
            for line in self.lines:
                handle.write(" ".join(str(field) for field in line) + "\n")
        with open(outdir / "bytes.hex", "w") as handle:
            handle.write("".join(f"{value:02x}\n" for value in self.data))
        with open(outdir / "expect.hex", "w") as handle:
            handle.write("".join(f"{value:06x}\n" for value in self.expect))


def encode_candidates(values):
    out = bytearray()
    for value in values:
        out += value.to_bytes(3, "little")
    return bytes(out)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py OUTDIR")
    outdir = pathlib.Path(sys.argv[1])
    rng = random.Random(SEED)
    builder = Builder()

    # known answer for the reference code itself: CoeffFromThreeBytes masks bit 23
    assert coeff_from_three_bytes(0x00, 0xE0, 0xFF) == 0x7FE000
    assert coeff_from_three_bytes(0x01, 0xE0, 0x7F) is None
    assert bit_unpack(bytes([0xFF] * 9), (1 << 17) - 1, 1 << 17)[:4] == [1 - (1 << 17)] * 4

    # ExpandA entries at several (rho, j, i), with the full-rate figures measured on the first
    rho = rng.randbytes(32)
    builder.expand_a("expand_a_measure", rho, 0, 0, 3, wr_mode=0, timing=1)
    for number, (j, i) in enumerate(((1, 0), (6, 7), (3, 5), (0, 4))):
        builder.expand_a(f"expand_a_{j}_{i}", rng.randbytes(32), j, i, 8 + number)
    builder.expand_a("expand_a_two_in_three", rho, 2, 1, 17, wr_mode=2)

    # the entries that read the most candidates among SEARCH_RHOS random rho; every entry of
    # the search needs five SHAKE128 blocks, since four give only 224 candidates and a fifth
    # block would need 25 rejections among 280
    search = random.Random(SEED + 1)
    found = []
    for _ in range(SEARCH_RHOS):
        candidate = search.randbytes(32)
        used = candidates_used(candidate)
        index = int(np.argmax(used))
        found.append((int(used[index]), candidate, index % 7, index // 7))
    found.sort(key=lambda entry: -entry[0])
    for rank, (used, candidate, j, i) in enumerate(found[:3]):
        blocks = -(-3 * used // SHAKE128_RATE)
        print(f"searched entry {rank}: {used} candidates, {blocks} blocks, j {j} i {i}")
        builder.expand_a(f"expand_a_most_candidates_{rank}", candidate, j, i, 20 + rank,
                         wr_mode=rank % 3)

    # back to back: the next entry's squeeze starts while the sampler still drains the last one
    chain_rho = rng.randbytes(32)
    entries = [(j, i) for i in range(2) for j in range(4)]
    for number, (j, i) in enumerate(entries):
        builder.expand_a(f"chain_late_drain_{number}", chain_rho, j, i, 30 + number % 2,
                         wr_mode=3, chain=int(number + 1 < len(entries)))
    for number, (j, i) in enumerate(entries):
        builder.expand_a(f"chain_full_rate_{number}", chain_rho, j, i, 32 + number % 2,
                         wr_mode=0, chain=int(number + 1 < len(entries)), timing=1)
    for number, (j, i) in enumerate(entries[:4]):
        builder.expand_a(f"chain_random_{number}", chain_rho, j, i, 34 + number % 2,
                         wr_mode=1, chain=1)
    # the keccak switches from SHAKE128 to SHAKE256 and back
    builder.expand_mask("chain_mask", PSET_65, rng.randbytes(64), 7, 36, wr_mode=1, chain=1)
    builder.ball("chain_ball", PSET_87, rng.randbytes(64), 37, wr_mode=1, chain=1)
    builder.expand_a("chain_after_ball", chain_rho, 6, 7, 38, wr_mode=1)

    # ExpandMask at both gamma1, nonces kappa + r at both ends; the same cycles for any data
    for pset in (PSET_44, PSET_65, PSET_87):
        for nonce in (0, 1, 65535, rng.randrange(65536)):
            builder.expand_mask(f"mask_{pset}_{nonce}", pset, rng.randbytes(64), nonce,
                                rng.randrange(48), wr_mode=1)
        for number in range(3):
            builder.expand_mask(f"mask_{pset}_time_{number}", pset, rng.randbytes(64),
                                rng.randrange(65536), 40 + number, wr_mode=0, timing=10 + pset)
    builder.expand_mask("mask_ones", PSET_44, bytes([0xFF] * 64), 65535, 47, wr_mode=2)

    # SampleInBall at tau 39, 49 and 60; the same cycles for any c-tilde of one parameter set
    for pset in (PSET_44, PSET_65, PSET_87):
        for number in range(3):
            builder.ball(f"ball_{TAU[pset]}_{number}", pset, rng.randbytes(LAMBDA_BYTES[pset]),
                         rng.randrange(48), wr_mode=number % 3)
        for number in range(3):
            builder.ball(f"ball_{TAU[pset]}_time_{number}", pset,
                         rng.randbytes(LAMBDA_BYTES[pset]), 44 + number, wr_mode=0,
                         timing=20 + pset)

    # SampleInBall fed directly: position bytes mostly rejected, so the squeeze runs short
    signs = rng.randbytes(8)
    for pset in (PSET_44, PSET_87):
        tau = TAU[pset]
        first = N - tau
        early = bytes(rng.randrange(first + 1) for _ in range(10))
        short = signs + early + bytes([0xFF] * (BALL_BYTES - 18))
        assert not builder.ball_stream(f"ball_short_{tau}", pset, short, 11, wr_mode=0,
                                       timing=30 + pset)
        # one short: tau - 1 placed at the very end
        stuck = bytes([0xFF] * (BALL_BYTES - 8 - (tau - 1)))
        tail = bytes(rng.randrange(first + 1) for _ in range(tau - 1))
        assert not builder.ball_stream(f"ball_one_short_{tau}", pset, signs + stuck + tail, 12,
                                       wr_mode=0, timing=30 + pset)
        # exactly enough: the last position byte places the last coefficient
        stuck = bytes([0xFF] * (BALL_BYTES - 8 - tau))
        tail = bytes(rng.randrange(first + 1) for _ in range(tau))
        assert builder.ball_stream(f"ball_exact_{tau}", pset, signs + stuck + tail, 13,
                                   wr_mode=0, timing=30 + pset)
    # every position byte placed where it already stands: j equal to i each time
    own = bytes(range(N - TAU[PSET_65], N))
    filler = bytes(rng.randrange(256) for _ in range(BALL_BYTES - 8 - len(own)))
    assert builder.ball_stream("ball_same_place", PSET_65, signs + own + filler, 14)

    # RejNTTPoly fed directly: values at the bound and with the top bit of the third byte set
    edge = [Q - 1, Q, (1 << 23) - 1, 0, Q | (1 << 23), (Q - 1) | (1 << 23), 1 << 23]
    values = [rng.choice(edge + [rng.randrange(1 << 24)]) for _ in range(700)]
    builder.rej_stream("rej_bound_values", encode_candidates(values), 15, wr_mode=1)
    # mostly rejected candidates need many more bytes than five SHAKE128 blocks
    values = [rng.randrange(Q, 1 << 23) | (rng.randrange(2) << 23) if rng.random() < 0.8
              else rng.randrange(Q) for _ in range(1400)]
    builder.rej_stream("rej_mostly_rejected", encode_candidates(values), 16, wr_mode=1)
    # a beat every cycle with the scratchpad free two cycles in three
    stream = hashlib.shake_128(b"full rate").digest(8 * SHAKE128_RATE)
    builder.rej_stream("rej_beat_every_cycle", stream, 18, wr_mode=2, timing=2)
    builder.rej_stream("rej_beat_every_cycle_free", stream, 19, wr_mode=0, timing=2)

    # abort in mid-command, then the same command in full
    abort_rho = rng.randbytes(32)
    builder.expand_a("abort_rej", abort_rho, 1, 2, 5, abort_at=60)
    builder.expand_a("after_abort_rej", abort_rho, 1, 2, 5)
    builder.expand_a("abort_rej_absorbing", abort_rho, 2, 2, 5, abort_at=5)
    builder.expand_a("after_abort_rej_absorbing", abort_rho, 2, 2, 5, wr_mode=2)
    ctilde = rng.randbytes(48)
    builder.ball("abort_ball", PSET_65, ctilde, 6, abort_at=150)
    builder.ball("after_abort_ball", PSET_65, ctilde, 6)
    rho_pp = rng.randbytes(64)
    builder.expand_mask("abort_mask", PSET_87, rho_pp, 9, 4, abort_at=50)
    builder.expand_mask("after_abort_mask", PSET_87, rho_pp, 9, 4)
    builder.expand_a("abort_rej_draining", abort_rho, 3, 2, 5, wr_mode=3, abort_at=180)
    builder.expand_a("after_abort_rej_draining", abort_rho, 3, 2, 5)

    # reset in mid-command, then a command in the first cycle after the reset
    builder.expand_a("reset_rej", abort_rho, 4, 3, 1, reset_at=70)
    builder.expand_a("after_reset_rej", abort_rho, 4, 3, 1)
    builder.ball("reset_ball", PSET_44, ctilde[:32], 2, reset_at=120)
    builder.ball("after_reset_ball", PSET_44, ctilde[:32], 2)
    builder.expand_mask("reset_mask", PSET_44, rho_pp, 3, 0, reset_at=45)
    builder.expand_mask("after_reset_mask", PSET_44, rho_pp, 3, 0)

    builder.write(outdir)
    print(f"{len(builder.lines)} commands")


if __name__ == "__main__":
    main()
