"""ML-DSA as specified in FIPS 204, written from the standard's algorithms.

Polynomials are NumPy int64 arrays of 256 coefficients in 0..q-1, and a
vector of polynomials is an array of shape (rows, 256). Byte strings are
bytes. Sign_internal keeps a trace of every iteration of its rejection loop
with the outcome of each of the four checks.
"""

import functools
import hashlib
from dataclasses import dataclass, field

import numpy as np

Q = 8380417
N = 256
D = 13
ZETA = 1753
N_INVERSE = 8347681
SHAKE128_RATE = 168
SHAKE256_RATE = 136
MU_BYTES = 64
TR_BYTES = 64
SEED_BYTES = 32
RND_BYTES = 32
MAX_CTX_BYTES = 255


@dataclass(frozen=True)
class ParameterSet:
    """FIPS 204, Table 1."""

    name: str
    k: int
    l: int
    eta: int
    tau: int
    lam: int
    gamma1: int
    gamma2: int
    omega: int

    @property
    def beta(self):
        return self.tau * self.eta

    @property
    def ctilde_bytes(self):
        return self.lam // 4

    @property
    def eta_bits(self):
        return (2 * self.eta).bit_length()

    @property
    def z_bits(self):
        return (self.gamma1 - 1).bit_length() + 1

    @property
    def w1_bits(self):
        return ((Q - 1) // (2 * self.gamma2) - 1).bit_length()

    @property
    def pk_bytes(self):
        return 32 + 320 * self.k

    @property
    def sk_bytes(self):
        return 128 + 32 * self.eta_bits * (self.k + self.l) + 32 * D * self.k

    @property
    def sig_bytes(self):
        return self.ctilde_bytes + 32 * self.z_bits * self.l + self.omega + self.k

    @property
    def eta_poly_bytes(self):
        return 32 * self.eta_bits

    @property
    def z_poly_bytes(self):
        return 32 * self.z_bits

    @property
    def w1_poly_bytes(self):
        return 32 * self.w1_bits


ML_DSA_44 = ParameterSet("ML-DSA-44", 4, 4, 2, 39, 128, 1 << 17, (Q - 1) // 88, 80)
ML_DSA_65 = ParameterSet("ML-DSA-65", 6, 5, 4, 49, 192, 1 << 19, (Q - 1) // 32, 55)
ML_DSA_87 = ParameterSet("ML-DSA-87", 8, 7, 2, 60, 256, 1 << 19, (Q - 1) // 32, 75)
PARAMETER_SETS = {44: ML_DSA_44, 65: ML_DSA_65, 87: ML_DSA_87}


def bitrev8(value):
    return int(f"{value:08b}"[::-1], 2)


ZETAS = np.array([pow(ZETA, bitrev8(i), Q) for i in range(N)], dtype=np.int64)


# hash functions, FIPS 204 section 3.7


def shake256(data, length):
    """H of FIPS 204: SHAKE256 of data, length output bytes."""
    return hashlib.shake_256(bytes(data)).digest(length)


def shake128(data, length):
    """G of FIPS 204: SHAKE128 of data, length output bytes."""
    return hashlib.shake_128(bytes(data)).digest(length)


def integer_to_bytes(value, length):
    """Algorithm 11."""
    return value.to_bytes(length, "little")


# bit packing, FIPS 204 section 7.1


def simple_bit_pack(values, bits):
    """Pack each value in `bits` bits, least significant bit first (Algorithms 16 and 17)."""
    values = np.asarray(values, dtype=np.int64).reshape(-1)
    if values.min(initial=0) < 0 or values.max(initial=0) >> bits:
        raise ValueError(f"value outside {bits} bits")
    shifts = np.arange(bits, dtype=np.int64)
    bit_array = ((values[:, None] >> shifts) & 1).astype(np.uint8).reshape(-1)
    return np.packbits(bit_array, bitorder="little").tobytes()


def simple_bit_unpack(data, bits, count=N):
    """Values of `bits` bits each from data, least significant bit first (Algorithms 18 and 19)."""
    if len(data) * 8 != bits * count:
        raise ValueError(f"{count} values of {bits} bits need {bits * count // 8} bytes, got {len(data)}")
    bit_array = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    weights = np.int64(1) << np.arange(bits, dtype=np.int64)
    return (bit_array.reshape(count, bits).astype(np.int64) * weights).sum(axis=1)


def bit_pack(poly, a, b):
    """Algorithm 17: coefficients in [-a, b] (given mod q) as b - w in bitlen(a + b) bits."""
    signed = centered(poly)
    if signed.min() < -a or signed.max() > b:
        raise ValueError(f"coefficient outside [-{a}, {b}]")
    return simple_bit_pack(b - signed, (a + b).bit_length())


def bit_unpack(data, a, b):
    """Algorithm 19, returned mod q. A value above a + b decodes to b - value, outside [-a, b]."""
    return np.mod(b - simple_bit_unpack(data, (a + b).bit_length()), Q)


def hint_bit_pack(params, hints):
    """Algorithm 20."""
    y = bytearray(params.omega + params.k)
    index = 0
    for i in range(params.k):
        for j in np.flatnonzero(hints[i]):
            y[index] = int(j)
            index += 1
        y[params.omega + i] = index
    return bytes(y)


def hint_bit_unpack(params, y):
    """Algorithm 21. Returns None for a malformed hint."""
    hints = np.zeros((params.k, N), dtype=np.int64)
    index = 0
    for i in range(params.k):
        end = y[params.omega + i]
        if end < index or end > params.omega:
            return None
        first = index
        while index < end:
            if index > first and y[index - 1] >= y[index]:
                return None
            hints[i, y[index]] = 1
            index += 1
    if any(y[index : params.omega]):
        return None
    return hints


# key and signature encodings, FIPS 204 section 7.2


def pk_encode(params, rho, t1):
    """Algorithm 22."""
    return bytes(rho) + b"".join(simple_bit_pack(p, 23 - D) for p in t1)


def pk_decode(params, pk):
    """Algorithm 23. Returns (rho, t1)."""
    if len(pk) != params.pk_bytes:
        raise ValueError(f"{params.name} pk is {params.pk_bytes} bytes")
    t1 = np.array([simple_bit_unpack(pk[32 + 320 * i : 32 + 320 * (i + 1)], 23 - D) for i in range(params.k)])
    return bytes(pk[:32]), t1


def sk_encode(params, rho, key, tr, s1, s2, t0):
    """Algorithm 24."""
    eta = params.eta
    out = bytes(rho) + bytes(key) + bytes(tr)
    out += b"".join(bit_pack(p, eta, eta) for p in s1)
    out += b"".join(bit_pack(p, eta, eta) for p in s2)
    out += b"".join(bit_pack(p, (1 << (D - 1)) - 1, 1 << (D - 1)) for p in t0)
    return out


@dataclass
class SecretKey:
    rho: bytes
    key: bytes
    tr: bytes
    s1: np.ndarray
    s2: np.ndarray
    t0: np.ndarray
    s1_bad: list
    s2_bad: list

    @property
    def in_range(self):
        """Every s1 and s2 coefficient in [-eta, eta]."""
        return not self.s1_bad and not self.s2_bad


def sk_decode(params, sk):
    """Algorithm 25. Also lists the s1 and s2 polynomials holding a packed
    value above 2 eta, whose coefficient falls outside [-eta, eta]; the
    standard leaves that case to the caller."""
    if len(sk) != params.sk_bytes:
        raise ValueError(f"{params.name} sk is {params.sk_bytes} bytes")
    eta, size = params.eta, params.eta_poly_bytes
    offset = 128
    packed = []
    for _ in range(params.l + params.k):
        packed.append(simple_bit_unpack(sk[offset : offset + size], params.eta_bits))
        offset += size
    t0 = []
    for _ in range(params.k):
        t0.append(bit_unpack(sk[offset : offset + 32 * D], (1 << (D - 1)) - 1, 1 << (D - 1)))
        offset += 32 * D
    bad = [i for i, values in enumerate(packed) if values.max() > 2 * eta]
    polys = np.array([np.mod(eta - values, Q) for values in packed])
    return SecretKey(
        rho=bytes(sk[:32]),
        key=bytes(sk[32:64]),
        tr=bytes(sk[64:128]),
        s1=polys[: params.l],
        s2=polys[params.l :],
        t0=np.array(t0),
        s1_bad=[i for i in bad if i < params.l],
        s2_bad=[i - params.l for i in bad if i >= params.l],
    )


def sig_encode(params, ctilde, z, hints):
    """Algorithm 26."""
    body = b"".join(bit_pack(p, params.gamma1 - 1, params.gamma1) for p in z)
    return bytes(ctilde) + body + hint_bit_pack(params, hints)


def sig_decode(params, sigma):
    """Algorithm 27. Returns (ctilde, z, hints); hints is None when malformed."""
    if len(sigma) != params.sig_bytes:
        raise ValueError(f"{params.name} signature is {params.sig_bytes} bytes")
    size = params.z_poly_bytes
    offset = params.ctilde_bytes
    z = []
    for _ in range(params.l):
        z.append(bit_unpack(sigma[offset : offset + size], params.gamma1 - 1, params.gamma1))
        offset += size
    return bytes(sigma[: params.ctilde_bytes]), np.array(z), hint_bit_unpack(params, sigma[offset:])


def w1_encode(params, w1):
    """Algorithm 28."""
    return b"".join(simple_bit_pack(p, params.w1_bits) for p in w1)


# sampling, FIPS 204 section 7.3


def sample_in_ball(params, rho, max_bytes=None):
    """Algorithm 29 over all of rho (c-tilde). Returns (c, short). With
    max_bytes the squeeze stops after that many bytes, as in a bounded
    implementation, and short is True when it ran out before tau positions."""
    length = max_bytes if max_bytes is not None else 2 * SHAKE256_RATE
    stream = shake256(rho, length)
    signs = int.from_bytes(stream[:8], "little")
    c = np.zeros(N, dtype=np.int64)
    position = 8
    for i in range(N - params.tau, N):
        while True:
            if position == len(stream):
                if max_bytes is not None:
                    return c, True
                length *= 2
                stream = shake256(rho, length)
            j = stream[position]
            position += 1
            if j <= i:
                break
        c[i] = c[j]
        c[j] = Q - 1 if (signs >> (i + params.tau - N)) & 1 else 1
    return c, False


def rej_ntt_poly(seed):
    """Algorithm 30 with CoeffFromThreeBytes (Algorithm 14), SHAKE128 of the 34-byte seed."""
    blocks = 5
    while True:
        stream = np.frombuffer(shake128(seed, SHAKE128_RATE * blocks), dtype=np.uint8).astype(np.int64)
        triples = stream[: len(stream) // 3 * 3].reshape(-1, 3)
        candidates = triples[:, 0] | (triples[:, 1] << 8) | ((triples[:, 2] & 0x7F) << 16)
        accepted = candidates[candidates < Q]
        if len(accepted) >= N:
            return accepted[:N].copy()
        blocks *= 2


def rej_bounded_poly(params, seed):
    """Algorithm 31 with CoeffFromHalfByte (Algorithm 15), SHAKE256 of the 66-byte seed."""
    length = 3 * SHAKE256_RATE
    while True:
        stream = np.frombuffer(shake256(seed, length), dtype=np.uint8).astype(np.int64)
        halves = np.stack((stream & 15, stream >> 4), axis=1).reshape(-1)
        if params.eta == 2:
            halves = halves[halves < 15]
            values = 2 - halves % 5
        else:
            halves = halves[halves < 9]
            values = 4 - halves
        if len(values) >= N:
            return np.mod(values[:N], Q)
        length *= 2


def matrix_seed(rho, i, j):
    """Input of RejNTTPoly for entry A-hat[i][j] (rho || j || i)."""
    return bytes(rho) + bytes([j, i])


@functools.lru_cache(maxsize=16)
def _expand_a(rho, k, l):
    matrix = np.array([[rej_ntt_poly(matrix_seed(rho, i, j)) for j in range(l)] for i in range(k)])
    matrix.setflags(write=False)
    return matrix


def expand_a(params, rho):
    """Algorithm 32. Returns A-hat of shape (k, l, 256), NTT domain (read only)."""
    return _expand_a(bytes(rho), params.k, params.l)


def expand_s(params, rho_prime):
    """Algorithm 33. Returns (s1, s2)."""
    s1 = [rej_bounded_poly(params, rho_prime + integer_to_bytes(r, 2)) for r in range(params.l)]
    s2 = [rej_bounded_poly(params, rho_prime + integer_to_bytes(r + params.l, 2)) for r in range(params.k)]
    return np.array(s1), np.array(s2)


def mask_seed(rho_pp, counter):
    """Input of the SHAKE256 that gives y_r (rho'' || IntegerToBytes(kappa + r, 2))."""
    return bytes(rho_pp) + integer_to_bytes(counter, 2)


def expand_mask(params, rho_pp, kappa):
    """Algorithm 34."""
    size = params.z_poly_bytes
    return np.array(
        [
            bit_unpack(shake256(mask_seed(rho_pp, kappa + r), size), params.gamma1 - 1, params.gamma1)
            for r in range(params.l)
        ]
    )


# rounding, FIPS 204 section 7.4


def centered(values, modulus=Q):
    """Representative of values mod `modulus` in (-modulus/2, modulus/2] (mod +- of FIPS 204)."""
    residue = np.mod(np.asarray(values, dtype=np.int64), modulus)
    return np.where(residue > modulus // 2, residue - modulus, residue)


def inf_norm(values):
    """Infinity norm of coefficients given mod q."""
    return int(np.abs(centered(values)).max())


def power2round(values):
    """Algorithm 35. Returns (r1, r0) with r0 given mod q."""
    plus = np.mod(values, Q)
    r0 = centered(plus, 1 << D)
    return (plus - r0) >> D, np.mod(r0, Q)


def decompose(params, values):
    """Algorithm 36. Returns (r1, r0) with r0 as a signed integer."""
    alpha = 2 * params.gamma2
    plus = np.mod(values, Q)
    r0 = centered(plus, alpha)
    wrap = plus - r0 == Q - 1
    r1 = np.where(wrap, 0, (plus - r0) // alpha)
    r0 = np.where(wrap, r0 - 1, r0)
    return r1, r0


def high_bits(params, values):
    """Algorithm 37."""
    return decompose(params, values)[0]


def low_bits(params, values):
    """Algorithm 38, signed."""
    return decompose(params, values)[1]


def make_hint(params, z, r):
    """Algorithm 39, 1 where adding z to r changes its high bits."""
    return (high_bits(params, r) != high_bits(params, np.mod(r + z, Q))).astype(np.int64)


def use_hint(params, hints, r):
    """Algorithm 40."""
    m = (Q - 1) // (2 * params.gamma2)
    r1, r0 = decompose(params, r)
    up = np.mod(r1 + 1, m)
    down = np.mod(r1 - 1, m)
    return np.where(hints == 1, np.where(r0 > 0, up, down), r1)


# NTT, FIPS 204 section 7.5


def ntt(poly):
    """Algorithm 41 on the last axis, layer by layer."""
    w = np.array(poly, dtype=np.int64) % Q
    shape = w.shape
    m = 0
    length = 128
    while length >= 1:
        blocks = N // (2 * length)
        zetas = ZETAS[m + 1 : m + 1 + blocks]
        m += blocks
        view = w.reshape(shape[:-1] + (blocks, 2, length))
        t = zetas[:, None] * view[..., 1, :] % Q
        low = view[..., 0, :]
        view[..., 1, :] = (low - t) % Q
        view[..., 0, :] = (low + t) % Q
        length //= 2
    return w


def ntt_inverse(poly):
    """Algorithm 42 on the last axis, with the final scale by 256^-1."""
    w = np.array(poly, dtype=np.int64) % Q
    shape = w.shape
    m = N
    length = 1
    while length < N:
        blocks = N // (2 * length)
        zetas = (Q - ZETAS[m - blocks : m][::-1]) % Q
        m -= blocks
        view = w.reshape(shape[:-1] + (blocks, 2, length))
        low = view[..., 0, :].copy()
        high = view[..., 1, :]
        view[..., 0, :] = (low + high) % Q
        view[..., 1, :] = zetas[:, None] * ((low - high) % Q) % Q
        length *= 2
    return w * N_INVERSE % Q


def multiply_ntt(a, b):
    """Algorithm 45, broadcast over leading axes."""
    return np.asarray(a, dtype=np.int64) * np.asarray(b, dtype=np.int64) % Q


def matrix_vector_ntt(matrix, vector):
    """Algorithm 48: A-hat times a vector of l NTT-domain polynomials."""
    return (np.asarray(matrix) * np.asarray(vector)[None, :, :] % Q).sum(axis=1) % Q


# ML-DSA internal algorithms, FIPS 204 section 6


@dataclass
class KeyPair:
    pk: bytes
    sk: bytes
    rho: bytes
    rho_prime: bytes
    key: bytes
    tr: bytes
    s1: np.ndarray
    s2: np.ndarray
    t0: np.ndarray
    t1: np.ndarray


def keygen_internal(params, xi):
    """Algorithm 6 from the 32-byte seed xi."""
    if len(xi) != SEED_BYTES:
        raise ValueError("xi is 32 bytes")
    expanded = shake256(bytes(xi) + bytes([params.k, params.l]), 128)
    rho, rho_prime, key = expanded[:32], expanded[32:96], expanded[96:]
    a_hat = expand_a(params, rho)
    s1, s2 = expand_s(params, rho_prime)
    t = (ntt_inverse(matrix_vector_ntt(a_hat, ntt(s1))) + s2) % Q
    t1, t0 = power2round(t)
    pk = pk_encode(params, rho, t1)
    tr = shake256(pk, TR_BYTES)
    sk = sk_encode(params, rho, key, tr, s1, s2, t0)
    return KeyPair(pk, sk, rho, rho_prime, key, tr, s1, s2, t0, t1)


@dataclass
class Iteration:
    """One pass of the rejection loop of Algorithm 7, every check evaluated."""

    kappa: int
    ctilde: bytes
    z_norm: int
    r0_norm: int
    ct0_norm: int
    hint_count: int
    z_reject: bool
    r0_reject: bool
    ct0_reject: bool
    hint_reject: bool
    ball_short: bool = False

    @property
    def rejected(self):
        return self.z_reject or self.r0_reject or self.ct0_reject or self.hint_reject or self.ball_short

    @property
    def reasons(self):
        """Names of the checks that rejected this iteration."""
        names = ("z", "r0", "ct0", "hint", "ball_short")
        flags = (self.z_reject, self.r0_reject, self.ct0_reject, self.hint_reject, self.ball_short)
        return [name for name, flag in zip(names, flags) if flag]


@dataclass
class SignResult:
    sigma: bytes
    mu: bytes
    rho_pp: bytes
    iterations: int
    trace: list = field(default_factory=list)

    @property
    def accepted(self):
        return self.sigma is not None


def message_representative(tr, m_prime):
    """mu = H(tr || M', 64), step 6 of Algorithm 7."""
    return shake256(bytes(tr) + bytes(m_prime), MU_BYTES)


def private_seed(key, rnd, mu):
    """rho'' = H(K || rnd || mu, 64), step 7 of Algorithm 7."""
    return shake256(bytes(key) + bytes(rnd) + bytes(mu), 64)


def sign_from_mu(params, sk, mu, rnd, max_iterations=None, ball_bytes=None):
    """Algorithm 7 from step 7, with mu given.

    Every iteration evaluates all four checks (z, r0, ct0, hint count above
    omega) and records them, whichever rejects first. max_iterations stops
    the loop as a loop limit does: sigma is then None. ball_bytes bounds
    SampleInBall's squeeze; an iteration that runs short is rejected.
    """
    if len(rnd) != RND_BYTES:
        raise ValueError("rnd is 32 bytes")
    key = sk_decode(params, sk)
    s1_hat, s2_hat, t0_hat = ntt(key.s1), ntt(key.s2), ntt(key.t0)
    a_hat = expand_a(params, key.rho)
    rho_pp = private_seed(key.key, rnd, mu)
    trace = []
    kappa = 0
    while max_iterations is None or len(trace) < max_iterations:
        y = expand_mask(params, rho_pp, kappa)
        w = ntt_inverse(matrix_vector_ntt(a_hat, ntt(y)))
        w1 = high_bits(params, w)
        ctilde = shake256(bytes(mu) + w1_encode(params, w1), params.ctilde_bytes)
        c, short = sample_in_ball(params, ctilde, ball_bytes)
        c_hat = ntt(c)
        cs1 = ntt_inverse(multiply_ntt(c_hat, s1_hat))
        cs2 = ntt_inverse(multiply_ntt(c_hat, s2_hat))
        z = (y + cs1) % Q
        r = (w - cs2) % Q
        r0 = low_bits(params, r)
        ct0 = ntt_inverse(multiply_ntt(c_hat, t0_hat))
        hints = make_hint(params, (Q - ct0) % Q, (r + ct0) % Q)
        step = Iteration(
            kappa=kappa,
            ctilde=ctilde,
            z_norm=inf_norm(z),
            r0_norm=int(np.abs(r0).max()),
            ct0_norm=inf_norm(ct0),
            hint_count=int(hints.sum()),
            z_reject=False,
            r0_reject=False,
            ct0_reject=False,
            hint_reject=False,
            ball_short=short,
        )
        step.z_reject = step.z_norm >= params.gamma1 - params.beta
        step.r0_reject = step.r0_norm >= params.gamma2 - params.beta
        step.ct0_reject = step.ct0_norm >= params.gamma2
        step.hint_reject = step.hint_count > params.omega
        trace.append(step)
        if not step.rejected:
            sigma = sig_encode(params, ctilde, z, hints)
            return SignResult(sigma, bytes(mu), rho_pp, len(trace), trace)
        kappa += params.l
    return SignResult(None, bytes(mu), rho_pp, len(trace), trace)


def sign_internal(params, sk, m_prime, rnd, max_iterations=None, ball_bytes=None):
    """Algorithm 7. rnd is 32 zero bytes for the deterministic variant."""
    tr = sk[64:128]
    mu = message_representative(tr, m_prime)
    return sign_from_mu(params, sk, mu, rnd, max_iterations, ball_bytes)


def verify_internal(params, pk, m_prime, sigma):
    """Algorithm 8."""
    if len(pk) != params.pk_bytes or len(sigma) != params.sig_bytes:
        return False
    rho, t1 = pk_decode(params, pk)
    ctilde, z, hints = sig_decode(params, sigma)
    if hints is None:
        return False
    a_hat = expand_a(params, rho)
    tr = shake256(pk, TR_BYTES)
    mu = message_representative(tr, m_prime)
    c, _ = sample_in_ball(params, ctilde)
    c_hat = ntt(c)
    t1_hat = ntt(t1 * (1 << D) % Q)
    w_approx = ntt_inverse((matrix_vector_ntt(a_hat, ntt(z)) - multiply_ntt(c_hat, t1_hat)) % Q)
    w1 = use_hint(params, hints, w_approx)
    expected = shake256(mu + w1_encode(params, w1), params.ctilde_bytes)
    return inf_norm(z) < params.gamma1 - params.beta and ctilde == expected


# external interface, FIPS 204 section 5

HASH_OIDS = {
    "SHA-256": (bytes.fromhex("0609608648016503040201"), lambda m: hashlib.sha256(m).digest()),
    "SHA-384": (bytes.fromhex("0609608648016503040202"), lambda m: hashlib.sha384(m).digest()),
    "SHA-512": (bytes.fromhex("0609608648016503040203"), lambda m: hashlib.sha512(m).digest()),
    "SHA3-256": (bytes.fromhex("0609608648016503040208"), lambda m: hashlib.sha3_256(m).digest()),
    "SHA3-384": (bytes.fromhex("0609608648016503040209"), lambda m: hashlib.sha3_384(m).digest()),
    "SHA3-512": (bytes.fromhex("060960864801650304020A"), lambda m: hashlib.sha3_512(m).digest()),
    "SHAKE128": (bytes.fromhex("060960864801650304020B"), lambda m: hashlib.shake_128(m).digest(32)),
    "SHAKE256": (bytes.fromhex("060960864801650304020C"), lambda m: hashlib.shake_256(m).digest(64)),
}


def pure_message(message, ctx=b""):
    """M' = 0 || len(ctx) || ctx || M, Algorithms 2 and 3."""
    if len(ctx) > MAX_CTX_BYTES:
        raise ValueError("ctx is at most 255 bytes")
    return bytes([0, len(ctx)]) + bytes(ctx) + bytes(message)


def prehash_message(message, ctx=b"", hash_name="SHA-512"):
    """M' = 1 || len(ctx) || ctx || OID || PH(M), Algorithms 4 and 5."""
    if len(ctx) > MAX_CTX_BYTES:
        raise ValueError("ctx is at most 255 bytes")
    oid, digest = HASH_OIDS[hash_name]
    return bytes([1, len(ctx)]) + bytes(ctx) + oid + digest(bytes(message))


def keygen(params, xi):
    """Algorithm 1 with the seed given. Returns (pk, sk)."""
    pair = keygen_internal(params, xi)
    return pair.pk, pair.sk


def sign(params, sk, message, ctx=b"", rnd=bytes(RND_BYTES)):
    """Algorithm 2 with rnd given. Returns sigma."""
    return sign_internal(params, sk, pure_message(message, ctx), rnd).sigma


def verify(params, pk, message, sigma, ctx=b""):
    """Algorithm 3."""
    if len(ctx) > MAX_CTX_BYTES:
        return False
    return verify_internal(params, pk, pure_message(message, ctx), sigma)


def hash_sign(params, sk, message, ctx=b"", hash_name="SHA-512", rnd=bytes(RND_BYTES)):
    """Algorithm 4 with rnd given. Returns sigma."""
    return sign_internal(params, sk, prehash_message(message, ctx, hash_name), rnd).sigma


def hash_verify(params, pk, message, sigma, ctx=b"", hash_name="SHA-512"):
    """Algorithm 5."""
    if len(ctx) > MAX_CTX_BYTES:
        return False
    return verify_internal(params, pk, prehash_message(message, ctx, hash_name), sigma)
