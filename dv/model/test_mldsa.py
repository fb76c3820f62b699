import hashlib
import random

import numpy as np
import pytest

from . import mldsa

Q = mldsa.Q
N = mldsa.N
SIZES = sorted(mldsa.PARAMETER_SETS)


def schoolbook(a, b):
    """Negacyclic product in Z_q[X]/(X^256 + 1) by NumPy convolution."""
    full = np.convolve(np.asarray(a, dtype=np.int64), np.asarray(b, dtype=np.int64))
    low = full[:N].copy()
    low[: N - 1] -= full[N:]
    return np.mod(low, Q)


def ntt_product(a, b):
    return mldsa.ntt_inverse(mldsa.multiply_ntt(mldsa.ntt(a), mldsa.ntt(b)))


def random_poly(rng):
    return np.array([rng.randrange(Q) for _ in range(N)], dtype=np.int64)


def edge_operands():
    zero = np.zeros(N, dtype=np.int64)
    top = np.full(N, Q - 1, dtype=np.int64)
    alternating = np.array([Q - 1 if i % 2 else 0 for i in range(N)], dtype=np.int64)
    top_monomial = zero.copy()
    top_monomial[N - 1] = Q - 1
    one = zero.copy()
    one[0] = 1
    return [zero, top, alternating, top_monomial, one]


@pytest.fixture(scope="module", params=SIZES)
def keypair(request):
    params = mldsa.PARAMETER_SETS[request.param]
    xi = hashlib.sha256(f"test key {request.param}".encode()).digest()
    return params, mldsa.keygen_internal(params, xi)


# hashing


@pytest.mark.parametrize("length", [0, 1, 32, 64, 135, 136, 137, 272, 1000])
def test_shake_wrappers_match_hashlib(length):
    data = bytes(range(length % 251)) * 3
    assert mldsa.shake256(data, length) == hashlib.shake_256(data).digest(length)
    assert mldsa.shake128(data, length) == hashlib.shake_128(data).digest(length)


def scalar_rej_ntt_poly(seed):
    """Algorithm 30 three bytes at a time from an incremental squeeze."""
    stream = hashlib.shake_128(seed).digest(3 * 2000)
    out = []
    position = 0
    while len(out) < N:
        b0, b1, b2 = stream[position : position + 3]
        position += 3
        value = ((b2 & 0x7F) << 16) | (b1 << 8) | b0
        if value < Q:
            out.append(value)
    return out


def scalar_rej_bounded_poly(eta, seed):
    stream = hashlib.shake_256(seed).digest(4000)
    out = []
    for byte in stream:
        for half in (byte & 15, byte >> 4):
            if len(out) == N:
                break
            if eta == 2 and half < 15:
                out.append((2 - half % 5) % Q)
            elif eta == 4 and half < 9:
                out.append((4 - half) % Q)
        if len(out) == N:
            return out
    raise AssertionError("stream too short")


@pytest.mark.parametrize("entry", range(6))
def test_rej_ntt_poly_matches_scalar_reading(entry):
    seed = bytes(range(32)) + bytes([entry, 5 - entry])
    assert list(mldsa.rej_ntt_poly(seed)) == scalar_rej_ntt_poly(seed)


@pytest.mark.parametrize("size", SIZES)
def test_rej_bounded_poly_matches_scalar_reading(size):
    params = mldsa.PARAMETER_SETS[size]
    for r in range(3):
        seed = bytes(range(64)) + r.to_bytes(2, "little")
        assert list(mldsa.rej_bounded_poly(params, seed)) == scalar_rej_bounded_poly(params.eta, seed)


@pytest.mark.parametrize("size", SIZES)
def test_sample_in_ball_has_tau_signs(size):
    params = mldsa.PARAMETER_SETS[size]
    for seed in range(20):
        c, short = mldsa.sample_in_ball(params, bytes([seed]) * params.ctilde_bytes)
        assert not short
        assert np.count_nonzero(c) == params.tau
        assert set(np.unique(c)) <= {0, 1, Q - 1}


def test_sample_in_ball_reports_short_stream():
    params = mldsa.ML_DSA_87
    ctilde = bytes(params.ctilde_bytes)
    full, short = mldsa.sample_in_ball(params, ctilde, max_bytes=272)
    assert not short
    assert np.array_equal(full, mldsa.sample_in_ball(params, ctilde)[0])
    _, short = mldsa.sample_in_ball(params, ctilde, max_bytes=8 + params.tau - 1)
    assert short


@pytest.mark.parametrize("size", SIZES)
def test_expand_mask_range_and_nonce(size):
    params = mldsa.PARAMETER_SETS[size]
    rho_pp = bytes(range(64))
    y = mldsa.expand_mask(params, rho_pp, 3 * params.l)
    assert y.shape == (params.l, N)
    signed = mldsa.centered(y)
    assert signed.max() <= params.gamma1 and signed.min() > -params.gamma1
    stream = hashlib.shake_256(rho_pp + (3 * params.l + 1).to_bytes(2, "little")).digest(params.z_poly_bytes)
    assert mldsa.bit_pack(y[1], params.gamma1 - 1, params.gamma1) == stream


# ring arithmetic


def test_schoolbook_reference_wraps_negacyclic():
    x = np.zeros(N, dtype=np.int64)
    x[1] = 1
    x_to_255 = np.zeros(N, dtype=np.int64)
    x_to_255[255] = 1
    expected = np.zeros(N, dtype=np.int64)
    expected[0] = Q - 1
    assert np.array_equal(schoolbook(x, x_to_255), expected)


@pytest.mark.parametrize("seed", range(8))
def test_ntt_product_matches_schoolbook_random(seed):
    rng = random.Random(seed)
    a, b = random_poly(rng), random_poly(rng)
    assert np.array_equal(ntt_product(a, b), schoolbook(a, b))


def test_ntt_product_matches_schoolbook_edges():
    rng = random.Random(100)
    operands = edge_operands() + [random_poly(rng)]
    for a in operands:
        for b in operands:
            assert np.array_equal(ntt_product(a, b), schoolbook(a, b))


def test_ntt_product_of_short_operands_matches_schoolbook():
    rng = random.Random(7)
    a = np.array([rng.randrange(-4, 5) % Q for _ in range(N)], dtype=np.int64)
    c, _ = mldsa.sample_in_ball(mldsa.ML_DSA_65, bytes(48))
    assert np.array_equal(ntt_product(c, a), schoolbook(c, a))


def test_ntt_order_is_evaluation_at_the_roots():
    """Position i of NTT(f) is f at zeta^(2 brv8(i) + 1)."""
    rng = random.Random(3)
    f = random_poly(rng)
    f_hat = mldsa.ntt(f)
    for i in (0, 1, 2, 127, 128, 200, 255):
        root = pow(mldsa.ZETA, 2 * mldsa.bitrev8(i) + 1, Q)
        value = sum(int(f[j]) * pow(root, j, Q) for j in range(N)) % Q
        assert f_hat[i] == value


def test_ntt_inverse_round_trip_and_batching():
    rng = random.Random(4)
    vector = np.array([random_poly(rng) for _ in range(5)])
    transformed = mldsa.ntt(vector)
    assert np.array_equal(mldsa.ntt_inverse(transformed), vector)
    assert np.array_equal(transformed[3], mldsa.ntt(vector[3]))
    assert np.array_equal(mldsa.ntt(mldsa.ntt_inverse(vector)), vector)


def test_matrix_vector_product_matches_schoolbook_sums():
    rng = random.Random(5)
    matrix = [[random_poly(rng) for _ in range(3)] for _ in range(2)]
    vector = [random_poly(rng) for _ in range(3)]
    product = mldsa.ntt_inverse(mldsa.matrix_vector_ntt(mldsa.ntt(np.array(matrix)), mldsa.ntt(np.array(vector))))
    for i in range(2):
        expected = sum(schoolbook(matrix[i][j], vector[j]) for j in range(3)) % Q
        assert np.array_equal(product[i], expected)


# rounding


def all_residues_sample():
    edges = [0, 1, 2, Q - 2, Q - 1, (Q - 1) // 2, (Q + 1) // 2]
    for gamma2 in (mldsa.ML_DSA_44.gamma2, mldsa.ML_DSA_65.gamma2):
        for m in range(0, Q, 2 * gamma2):
            edges += [m - 1, m, m + 1, m + gamma2 - 1, m + gamma2, m + gamma2 + 1]
    rng = np.random.default_rng(9)
    return np.mod(np.concatenate([np.array(edges), rng.integers(0, Q, 20000)]), Q)


def test_power2round():
    r = all_residues_sample()
    r1, r0 = mldsa.power2round(r)
    signed = mldsa.centered(r0)
    assert np.array_equal((r1 * (1 << mldsa.D) + signed) % Q, r)
    assert signed.min() > -(1 << 12) and signed.max() <= 1 << 12


@pytest.mark.parametrize("size", [44, 65])
def test_decompose(size):
    params = mldsa.PARAMETER_SETS[size]
    alpha = 2 * params.gamma2
    r = all_residues_sample()
    r1, r0 = mldsa.decompose(params, r)
    assert np.array_equal((r1 * alpha + r0) % Q, r)
    assert r1.min() >= 0 and r1.max() < (Q - 1) // alpha
    assert r0.min() >= -params.gamma2 and r0.max() <= params.gamma2
    # r0 reaches -gamma2 only at the wrap below q - 1
    wrap = r0 == -params.gamma2
    assert np.all(r[wrap] > Q - 1 - alpha)


@pytest.mark.parametrize("size", [44, 65])
def test_use_hint_recovers_high_bits(size):
    params = mldsa.PARAMETER_SETS[size]
    rng = np.random.default_rng(size)
    r = all_residues_sample()
    z = np.mod(rng.integers(-params.gamma2, params.gamma2 + 1, len(r)), Q)
    hints = mldsa.make_hint(params, z, r)
    assert np.array_equal(mldsa.use_hint(params, hints, r), mldsa.high_bits(params, (r + z) % Q))


# encodings


@pytest.mark.parametrize("bits", [3, 4, 6, 10, 13, 18, 20])
def test_simple_bit_pack_round_trip(bits):
    rng = np.random.default_rng(bits)
    values = rng.integers(0, 1 << bits, N)
    packed = mldsa.simple_bit_pack(values, bits)
    assert len(packed) == 32 * bits
    assert int.from_bytes(packed, "little") == sum(int(v) << (bits * i) for i, v in enumerate(values))
    assert np.array_equal(mldsa.simple_bit_unpack(packed, bits), values)


def test_sizes_match_fips_204():
    sizes = {size: (p.pk_bytes, p.sk_bytes, p.sig_bytes) for size, p in mldsa.PARAMETER_SETS.items()}
    assert sizes == {44: (1312, 2560, 2420), 65: (1952, 4032, 3309), 87: (2592, 4896, 4627)}


def test_keygen_shapes_and_ranges(keypair):
    params, pair = keypair
    assert len(pair.pk) == params.pk_bytes and len(pair.sk) == params.sk_bytes
    assert mldsa.inf_norm(pair.s1) <= params.eta and mldsa.inf_norm(pair.s2) <= params.eta
    assert pair.tr == hashlib.shake_256(pair.pk).digest(64)


def test_sk_round_trip(keypair):
    params, pair = keypair
    decoded = mldsa.sk_decode(params, pair.sk)
    assert decoded.in_range
    assert (decoded.rho, decoded.key, decoded.tr) == (pair.rho, pair.key, pair.tr)
    for got, want in ((decoded.s1, pair.s1), (decoded.s2, pair.s2), (decoded.t0, pair.t0)):
        assert np.array_equal(got, want)
    again = mldsa.sk_encode(params, decoded.rho, decoded.key, decoded.tr, decoded.s1, decoded.s2, decoded.t0)
    assert again == pair.sk


def test_sk_decode_extreme_coefficients(keypair):
    params, pair = keypair
    eta = params.eta
    s1 = np.full((params.l, N), eta, dtype=np.int64)
    s2 = np.full((params.k, N), Q - eta, dtype=np.int64)
    t0 = np.tile(np.array([1 << 12, Q - (1 << 12) + 1], dtype=np.int64), (params.k, N // 2))
    sk = mldsa.sk_encode(params, pair.rho, pair.key, pair.tr, s1, s2, t0)
    decoded = mldsa.sk_decode(params, sk)
    assert decoded.in_range
    assert np.array_equal(decoded.s1, s1) and np.array_equal(decoded.s2, s2) and np.array_equal(decoded.t0, t0)


def set_packed_value(params, sk, polynomial, coefficient, value):
    """sk with the packed eta value of one s1/s2 coefficient replaced."""
    bits = params.eta_bits
    start = 128 + polynomial * params.eta_poly_bytes
    block = int.from_bytes(sk[start : start + params.eta_poly_bytes], "little")
    block &= ~(((1 << bits) - 1) << (bits * coefficient))
    block |= value << (bits * coefficient)
    return sk[:start] + block.to_bytes(params.eta_poly_bytes, "little") + sk[start + params.eta_poly_bytes :]


def test_sk_decode_flags_out_of_range_coefficients(keypair):
    params, pair = keypair
    last = params.l + params.k - 1
    for polynomial, coefficient in ((0, 0), (params.l - 1, 255), (params.l, 17), (last, 255)):
        for value in range(2 * params.eta + 1, 1 << params.eta_bits):
            decoded = mldsa.sk_decode(params, set_packed_value(params, pair.sk, polynomial, coefficient, value))
            assert not decoded.in_range
            bad = decoded.s1_bad if polynomial < params.l else decoded.s2_bad
            assert bad == [polynomial if polynomial < params.l else polynomial - params.l]
        edge = set_packed_value(params, pair.sk, polynomial, coefficient, 2 * params.eta)
        assert mldsa.sk_decode(params, edge).in_range


def test_hint_bit_unpack_refuses_malformed():
    params = mldsa.ML_DSA_44
    hints = np.zeros((params.k, N), dtype=np.int64)
    hints[0, [3, 9]] = 1
    hints[2, 255] = 1
    packed = bytearray(mldsa.hint_bit_pack(params, hints))
    assert np.array_equal(mldsa.hint_bit_unpack(params, packed), hints)
    unordered = bytearray(packed)
    unordered[0], unordered[1] = unordered[1], unordered[0]
    padding = bytearray(packed)
    padding[params.omega - 1] = 1
    count_over = bytearray(packed)
    count_over[params.omega + params.k - 1] = params.omega + 1
    count_down = bytearray(packed)
    count_down[params.omega + 1] = 1
    for bad in (unordered, padding, count_over, count_down):
        assert mldsa.hint_bit_unpack(params, bad) is None


def test_pure_and_prehash_formatting():
    assert mldsa.pure_message(b"abc") == b"\x00\x00abc"
    assert mldsa.pure_message(b"abc", b"\x07" * 255) == b"\x00\xff" + b"\x07" * 255 + b"abc"
    with pytest.raises(ValueError):
        mldsa.pure_message(b"", bytes(256))
    formatted = mldsa.prehash_message(b"abc", b"x", "SHA-256")
    oid = bytes.fromhex("0609608648016503040201")
    assert formatted == b"\x01\x01x" + oid + hashlib.sha256(b"abc").digest()


# signing and verification


def test_sign_trace_and_verify(keypair):
    params, pair = keypair
    rnd = bytes(range(32))
    for message in (b"", b"a", bytes(range(200))):
        m_prime = mldsa.pure_message(message, b"ctx")
        result = mldsa.sign_internal(params, pair.sk, m_prime, rnd)
        assert result.accepted and len(result.sigma) == params.sig_bytes
        assert result.iterations == len(result.trace)
        assert result.mu == hashlib.shake_256(pair.tr + m_prime).digest(64)
        for number, step in enumerate(result.trace):
            assert step.kappa == number * params.l
            assert step.z_reject == (step.z_norm >= params.gamma1 - params.beta)
            assert step.r0_reject == (step.r0_norm >= params.gamma2 - params.beta)
            assert step.ct0_reject == (step.ct0_norm >= params.gamma2)
            assert step.hint_reject == (step.hint_count > params.omega)
            assert step.rejected == (number < len(result.trace) - 1)
        assert result.sigma[: params.ctilde_bytes] == result.trace[-1].ctilde
        assert mldsa.verify_internal(params, pair.pk, m_prime, result.sigma)
        assert mldsa.verify(params, pair.pk, message, result.sigma, b"ctx")


def test_loop_limit_stops_before_acceptance(keypair):
    params, pair = keypair
    for index in range(40):
        m_prime = mldsa.pure_message(index.to_bytes(2, "little"))
        full = mldsa.sign_internal(params, pair.sk, m_prime, bytes(32))
        if full.iterations >= 2:
            break
    else:
        pytest.fail("no message needing two iterations among 40")
    limited = mldsa.sign_internal(params, pair.sk, m_prime, bytes(32), max_iterations=full.iterations - 1)
    assert limited.sigma is None and limited.iterations == full.iterations - 1
    assert [s.ctilde for s in limited.trace] == [s.ctilde for s in full.trace[:-1]]
    exact = mldsa.sign_internal(params, pair.sk, m_prime, bytes(32), max_iterations=full.iterations)
    assert exact.sigma == full.sigma


def test_verify_rejects_altered_signatures(keypair):
    params, pair = keypair
    message = b"altered"
    sigma = mldsa.sign(params, pair.sk, message, b"", bytes(32))
    assert mldsa.verify(params, pair.pk, message, sigma)
    assert not mldsa.verify(params, pair.pk, message + b"!", sigma)
    assert not mldsa.verify(params, pair.pk, message, sigma, b"c")
    assert not mldsa.verify_internal(params, pair.pk, message, sigma)
    hint_start = params.sig_bytes - params.omega - params.k
    for position in (0, params.ctilde_bytes - 1, params.ctilde_bytes, hint_start - 1, hint_start, params.sig_bytes - 1):
        for bit in (0, 7):
            altered = bytearray(sigma)
            altered[position] ^= 1 << bit
            assert not mldsa.verify(params, pair.pk, message, bytes(altered)), (position, bit)
    assert not mldsa.verify(params, pair.pk, message, sigma[:-1])
    other = mldsa.keygen_internal(params, bytes(32))
    assert not mldsa.verify(params, other.pk, message, sigma)


def test_prehash_sign_verifies(keypair):
    params, pair = keypair
    sigma = mldsa.hash_sign(params, pair.sk, b"digest me", b"", "SHA-512", bytes(32))
    assert mldsa.hash_verify(params, pair.pk, b"digest me", sigma, b"", "SHA-512")
    assert not mldsa.hash_verify(params, pair.pk, b"digest me", sigma, b"", "SHA-256")
    assert not mldsa.verify(params, pair.pk, b"digest me", sigma)
