import hashlib
import json
import pathlib
import random
import re

import numpy as np
import pytest

from . import dsa_engine, dsa_search, mldsa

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


# engine model

Cfg = dsa_engine.Cfg
Mode = dsa_engine.Mode
Status = dsa_engine.Status
TOP = 1 << 40
PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "dpq_dsa_pkg.sv"


def package_enum(text, type_name):
    body = re.search(r"typedef enum logic \[\d+:0\] \{([^}]*)\}\s*" + type_name + ";", text).group(1)
    return {name: int(value) for name, value in re.findall(r"(\w+)\s*=\s*\d+'[dh](\w+)", body)}


def package_constant(text, name):
    match = re.search(r"localparam\s+[^;=]*\b" + name + r"\s*=\s*(?:\d+'h)?([0-9A-Fa-f_]+);", text)
    assert match, name
    return int(match.group(1).replace("_", ""), 16 if "'h" in match.group(0) else 10)


def test_engine_encodings_match_package():
    text = PACKAGE.read_text()
    assert package_enum(text, "dsa_status_e") == {f"DSA_ST_{s.name}": s.value for s in Status}
    assert package_enum(text, "dsa_cfg_e") == {f"DSA_CFG_{c.name}": c.value for c in Cfg}
    assert package_enum(text, "dsa_bus_e") == {f"DSA_BUS_{b.name}": b.value for b in dsa_engine.Bus}
    pset = package_enum(text, "dsa_pset_e")
    assert {k: v for k, v in pset.items() if k != "DSA_PSET_BAD"} == {
        f"DSA_PSET_{p.name[-2:]}": p.value for p in dsa_engine.Pset
    }
    mode = package_enum(text, "dsa_mode_e")
    assert {k: v for k, v in mode.items() if k != "DSA_MODE_BAD"} == {f"DSA_MODE_{m.name}": m.value for m in Mode}
    for reg in dsa_engine.Reg:
        assert package_constant(text, f"DSA_REG_{reg.name}") == reg.value
    assert package_constant(text, "DSA_ID_VALUE") == dsa_engine.ID_VALUE
    assert package_constant(text, "DSA_LOOP_LIMIT_FLOOR") == dsa_engine.LOOP_LIMIT_FLOOR
    assert package_constant(text, "DSA_LOOP_LIMIT_CAP") == dsa_engine.LOOP_LIMIT_CAP
    assert package_constant(text, "DSA_BALL_BLOCKS") * mldsa.SHAKE256_RATE == dsa_engine.BALL_BYTES
    assert package_constant(text, "DSA_STATUS_CODE_LSB") == dsa_engine.STATUS_CODE_SHIFT
    assert package_constant(text, "DSA_STATUS_DETAIL_LSB") == dsa_engine.STATUS_DETAIL_SHIFT
    assert package_constant(text, "DSA_JOB_MODE_LSB") == dsa_engine.JOB_MODE_SHIFT
    assert package_constant(text, "DSA_JOB_HEDGED_BIT") == dsa_engine.JOB_HEDGED_BIT


def test_loop_limit_cap_keeps_the_nonce_in_two_bytes():
    cap = dsa_engine.LOOP_LIMIT_CAP
    assert (cap - 1) * 7 + 6 < 1 << 16 <= cap * 7 + 6
    assert not dsa_engine.loop_limit_accepted(813) and dsa_engine.loop_limit_accepted(814)
    assert dsa_engine.loop_limit_accepted(cap) and not dsa_engine.loop_limit_accepted(cap + 1)
    assert dsa_engine.loop_limit_accepted(2, min_loop_limit=2)
    assert not dsa_engine.loop_limit_accepted(1, min_loop_limit=2)


def valid_job(**changes):
    fields = dict(pset=1, mode=Mode.PURE, sk_addr=0x1000, msg_addr=0x3001, msg_len=10, ctx_addr=0x4003,
                  ctx_len=3, sig_addr=0x6000)
    fields.update(changes)
    return dsa_engine.Job(**fields)


def test_config_rules_alone():
    assert dsa_engine.config_error(valid_job()) == Cfg.OK
    cases = [
        (dict(pset=3), Cfg.PSET),
        (dict(mode=3), Cfg.MODE),
        (dict(ctx_len=256), Cfg.CTX_LEN),
        (dict(ctx_len=0xFFFFFFFF), Cfg.CTX_LEN),
        (dict(mode=Mode.MU, msg_addr=0x3008), Cfg.MU_ALIGN),
        (dict(sig_addr=0x6001), Cfg.SIG_ALIGN),
        (dict(sig_addr=0x600F), Cfg.SIG_ALIGN),
    ]
    cases += [(dict(sk_addr=0x1000 + low), Cfg.SK_ALIGN) for low in (1, 2, 4, 8, 15)]
    for changes, rule in cases:
        assert dsa_engine.config_error(valid_job(**changes)) == rule, changes


def test_config_rule_order():
    assert dsa_engine.config_error(valid_job(pset=3, mode=3, sk_addr=1)) == Cfg.PSET
    assert dsa_engine.config_error(valid_job(mode=3, sk_addr=1, sig_addr=1)) == Cfg.MODE
    assert dsa_engine.config_error(valid_job(ctx_len=256, sk_addr=1)) == Cfg.CTX_LEN
    assert dsa_engine.config_error(valid_job(mode=Mode.MU, sk_addr=1, msg_addr=1)) == Cfg.SK_ALIGN
    assert dsa_engine.config_error(valid_job(mode=Mode.MU, msg_addr=1, sig_addr=1)) == Cfg.MU_ALIGN
    assert dsa_engine.config_error(valid_job(sig_addr=1, sk_addr=TOP - 16)) == Cfg.SIG_ALIGN
    assert dsa_engine.config_error(valid_job(ctx_len=256, sig_addr=TOP - 16)) == Cfg.CTX_LEN


def test_config_rules_that_depend_on_mode():
    # ctx length and ctx range are PURE rules, mu alignment a MU rule
    for mode in (Mode.RAW, Mode.MU):
        assert dsa_engine.config_error(valid_job(mode=mode, msg_addr=0x3000, ctx_len=256)) == Cfg.OK
        assert dsa_engine.config_error(valid_job(mode=mode, msg_addr=0x3000, ctx_addr=TOP - 1, ctx_len=255)) == Cfg.OK
    for mode in (Mode.PURE, Mode.RAW):
        assert dsa_engine.config_error(valid_job(mode=mode, msg_addr=0x3001)) == Cfg.OK
    assert dsa_engine.config_error(valid_job(mode=Mode.MU, msg_addr=0x3000, msg_len=0xFFFFFFFF)) == Cfg.OK


@pytest.mark.parametrize("pset", [0, 1, 2])
def test_config_range_boundaries(pset):
    params = dsa_engine.PSET_PARAMS[dsa_engine.Pset(pset)]

    def rule(**changes):
        return dsa_engine.config_error(valid_job(pset=pset, **changes))

    sk_top = TOP - params.sk_bytes
    sig_top = TOP - params.sig_bytes
    assert sk_top % 16 == 0
    assert rule(sk_addr=sk_top) == Cfg.OK and rule(sk_addr=sk_top + 16) == Cfg.RANGE
    # sigma sizes are not multiples of 16, so the last aligned address before the end is used
    aligned = sig_top - sig_top % 16
    assert rule(sig_addr=aligned) == Cfg.OK and rule(sig_addr=aligned + 16) == Cfg.RANGE
    for mode in (Mode.PURE, Mode.RAW):
        assert rule(mode=mode, msg_addr=TOP - 10, msg_len=10) == Cfg.OK
        assert rule(mode=mode, msg_addr=TOP - 10, msg_len=11) == Cfg.RANGE
        assert rule(mode=mode, msg_addr=TOP - 1, msg_len=0) == Cfg.OK
        assert rule(mode=mode, msg_addr=0, msg_len=0xFFFFFFFF) == Cfg.OK
        assert rule(mode=mode, msg_addr=TOP - 0xFFFFFFFF, msg_len=0xFFFFFFFF) == Cfg.OK
        assert rule(mode=mode, msg_addr=TOP - 0xFFFFFFFF + 1, msg_len=0xFFFFFFFF) == Cfg.RANGE
    assert rule(ctx_addr=TOP - 255, ctx_len=255) == Cfg.OK
    assert rule(ctx_addr=TOP - 254, ctx_len=255) == Cfg.RANGE
    assert rule(ctx_addr=TOP - 1, ctx_len=0) == Cfg.OK
    assert rule(mode=Mode.MU, msg_addr=TOP - 64) == Cfg.OK
    assert rule(mode=Mode.MU, msg_addr=TOP - 48) == Cfg.RANGE


def test_job_registers_round_trip():
    job = valid_job(pset=2, mode=Mode.RAW, hedged=True, sk_addr=0xAB_1234_5670, msg_addr=TOP - 1,
                    ctx_len=0xFFFFFFFF, sig_addr=0x12_0000_0010, stream_id=0xA5, loop_limit=9000)
    writes = dict(job.register_writes())
    assert writes[dsa_engine.Reg.JOB] == 0x112
    assert writes[dsa_engine.Reg.SK_ADDR_HI] == 0xAB and writes[dsa_engine.Reg.SK_ADDR_LO] == 0x1234_5670
    assert dsa_engine.Job.from_registers(writes) == job
    with pytest.raises(ValueError):
        valid_job(sk_addr=TOP)
    assert dsa_engine.status_word(Status.BUS_ERROR, dsa_engine.Bus.WRITE_DECERR) == 0x4040A


def bus_words(buffer, data_width):
    span = dsa_engine.read_span(buffer, data_width)
    return span.bus_start, span.bus_end


def test_read_spans_follow_the_bus_width():
    buffer = dsa_engine.Buffer("message", 0x1003, 0x1D)
    assert bus_words(buffer, 128) == (0x1000, 0x1020)
    assert bus_words(buffer, 64) == (0x1000, 0x1020)
    buffer = dsa_engine.Buffer("message", 0x1009, 0x8)
    assert bus_words(buffer, 128) == (0x1000, 0x1020)
    assert bus_words(buffer, 64) == (0x1008, 0x1018)
    span = dsa_engine.read_span(dsa_engine.Buffer("ctx", 0x1000, 0), 128)
    assert not span.covers(0x1000)


@pytest.fixture(scope="module")
def engine_setup():
    params = mldsa.ML_DSA_44
    pair = mldsa.keygen_internal(params, bytes(range(1, 33)))
    memory = dsa_engine.Memory()
    memory.write(0x1000, pair.sk)
    memory.write(0x3001, b"engine message")
    memory.write(0x4003, b"abc")
    return params, pair, memory


def engine_job(**changes):
    fields = dict(pset=0, msg_len=len(b"engine message"))
    fields.update(changes)
    return valid_job(**fields)


def test_engine_pure_raw_and_mu_modes(engine_setup):
    params, pair, memory = engine_setup
    expected = mldsa.sign(params, pair.sk, b"engine message", b"abc")
    outcome = dsa_engine.run_job(engine_job(), memory)
    assert (outcome.status, outcome.detail) == (Status.OK, 0)
    assert outcome.sigma == expected and outcome.sig_addr == 0x6000
    assert outcome.iterations == mldsa.sign_internal(params, pair.sk, mldsa.pure_message(b"engine message", b"abc"),
                                                     bytes(32)).iterations
    assert [s.name for s in outcome.reads] == ["sk", "ctx", "message"]
    assert mldsa.verify(params, pair.pk, b"engine message", outcome.sigma, b"abc")

    raw = dsa_engine.Memory()
    raw.bytes = dict(memory.bytes)
    formatted = mldsa.pure_message(b"engine message", b"abc")
    raw.write(0x8000, formatted)
    outcome = dsa_engine.run_job(engine_job(mode=Mode.RAW, msg_addr=0x8000, msg_len=len(formatted)), raw)
    assert outcome.sigma == expected
    raw.write(0x9000, outcome.mu)
    outcome = dsa_engine.run_job(engine_job(mode=Mode.MU, msg_addr=0x9000, msg_len=0), raw)
    assert outcome.sigma == expected
    assert [(s.name, s.size) for s in outcome.reads] == [("sk", params.sk_bytes), ("mu", 64)]


def test_engine_hedged_takes_four_drbg_words(engine_setup):
    params, pair, memory = engine_setup
    rnd = bytes(range(100, 132))
    words = dsa_engine.drbg_words(rnd) + [0xFFFF]
    outcome = dsa_engine.run_job(engine_job(hedged=True), memory, drbg=words)
    assert outcome.drbg_words == (4, 4) and outcome.rnd == rnd
    assert outcome.sigma == mldsa.sign(params, pair.sk, b"engine message", b"abc", rnd)
    assert words[0] & 0xFF == 100
    with pytest.raises(ValueError):
        dsa_engine.run_job(engine_job(hedged=True), memory, drbg=words[:3])


def test_engine_config_error_reads_nothing(engine_setup):
    _, _, memory = engine_setup
    outcome = dsa_engine.run_job(engine_job(hedged=True, sig_addr=0x6008), memory)
    assert (outcome.status, outcome.detail, outcome.iterations) == (Status.CONFIG_ERROR, Cfg.SIG_ALIGN, 0)
    assert outcome.reads == [] and outcome.sigma is None and outcome.drbg_words == (0, 0)


def test_engine_sk_invalid(engine_setup):
    params, pair, memory = engine_setup
    bad = dsa_engine.Memory()
    bad.bytes = dict(memory.bytes)
    bad.write(0x1000, set_packed_value(params, pair.sk, params.l + params.k - 1, 255, 7))
    outcome = dsa_engine.run_job(engine_job(), bad)
    assert (outcome.status, outcome.detail, outcome.iterations) == (Status.SK_INVALID, 0, 0)
    assert outcome.sigma is None and outcome.signature is None
    assert [(s.name, s.required) for s in outcome.reads] == [("sk", True), ("ctx", False), ("message", False)]
    # the specification does not order SK_INVALID against a read error of the message
    outcome = dsa_engine.run_job(engine_job(hedged=True), bad, drbg=[1, 2, 3, 4], faults=[dsa_engine.ReadFault(0x3005)])
    assert outcome.allowed == [(Status.SK_INVALID, 0), (Status.BUS_ERROR, dsa_engine.Bus.READ_SLVERR)]
    assert outcome.permits(Status.BUS_ERROR, 1) and not outcome.permits(Status.BUS_ERROR, 2)
    assert outcome.drbg_words == (0, 4)


def test_engine_loop_limit(engine_setup):
    params, pair, memory = engine_setup
    full = dsa_engine.run_job(engine_job(), memory)
    assert full.iterations > 1, "the fixture message must need more than one iteration"
    limited = dsa_engine.run_job(engine_job(loop_limit=full.iterations - 1), memory)
    assert (limited.status, limited.iterations) == (Status.LOOP_LIMIT, full.iterations - 1)
    assert limited.sigma is None and limited.signature is None
    exact = dsa_engine.run_job(engine_job(loop_limit=full.iterations), memory)
    assert exact.status == Status.OK and exact.sigma == full.sigma


def test_engine_bus_errors(engine_setup):
    params, _, memory = engine_setup
    Fault, Bus, Resp = dsa_engine.ReadFault, dsa_engine.Bus, dsa_engine.Resp
    outcome = dsa_engine.run_job(engine_job(), memory, faults=[Fault(0x1000 + params.sk_bytes - 1, Resp.DECERR)])
    assert (outcome.status, outcome.detail, outcome.iterations) == (Status.BUS_ERROR, Bus.READ_DECERR, 0)
    assert outcome.sigma is None
    # the bus word below an unaligned message is read, the one after its end is not
    outcome = dsa_engine.run_job(engine_job(), memory, faults=[Fault(0x3000)])
    assert (outcome.status, outcome.detail) == (Status.BUS_ERROR, Bus.READ_SLVERR)
    outcome = dsa_engine.run_job(engine_job(), memory, faults=[Fault(0x3010)])
    assert outcome.status == Status.OK
    outcome = dsa_engine.run_job(engine_job(), memory, faults=[Fault(0x3018)], data_width=64)
    assert outcome.status == Status.OK
    outcome = dsa_engine.run_job(engine_job(), memory, faults=[Fault(0x3008)], data_width=64)
    assert outcome.status == Status.BUS_ERROR
    # ctx is not read in RAW mode
    outcome = dsa_engine.run_job(engine_job(mode=Mode.RAW), memory, faults=[Fault(0x4003)])
    assert outcome.status == Status.OK
    write = dsa_engine.WriteFault(0x6000 + params.sig_bytes - 1, Resp.SLVERR)
    outcome = dsa_engine.run_job(engine_job(), memory, faults=[write])
    assert (outcome.status, outcome.detail) == (Status.BUS_ERROR, Bus.WRITE_SLVERR)
    assert outcome.sigma is None and outcome.signature is not None and outcome.iterations >= 1
    outcome = dsa_engine.run_job(engine_job(), memory, faults=[dsa_engine.WriteFault(0x6000 + params.sig_bytes)])
    assert outcome.status == Status.OK


# committed search cases

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "mldsa_cases.json"


def committed_cases():
    data = json.loads(CASES.read_text())
    assert data["generated_by"].startswith("dv/model/dsa_search.py")
    return data


def test_search_cases_cover_each_parameter_set():
    data = committed_cases()
    assert "65" in data["parameter_sets"]
    for size, found in data["parameter_sets"].items():
        params = mldsa.PARAMETER_SETS[int(size)]
        names = {case["name"] for case in found["cases"]}
        assert {"first_iteration_accept", "most_iterations", "z_alone", "r0_alone"} <= names, size
        for check in dsa_search.CHECKS:
            name = f"{check}_alone"
            assert (name in names) != (name in found["unreachable"]), (size, name)
        if "ct0_alone" in found["unreachable"]:
            assert params.tau * (1 << (mldsa.D - 1)) < params.gamma2
        most = next(case for case in found["cases"] if case["name"] == "most_iterations")
        assert most["iterations"] == max(case["iterations"] for case in found["cases"] if case["key"] == "keygen")
        assert most["iterations"] > max(dsa_search.LOOP_LIMIT_BUILDS)
        assert found["search"]["signatures_searched"] == found["search"]["keys"] * found["search"]["messages_per_key"]


def test_search_cases_replay_in_the_model():
    data = committed_cases()
    for size, found in data["parameter_sets"].items():
        params = mldsa.PARAMETER_SETS[int(size)]
        for case in found["cases"]:
            sk = dsa_search.case_secret_key(case)
            assert hashlib.sha256(sk).hexdigest() == case["sk_sha256"], case["name"]
            m_prime = mldsa.pure_message(bytes.fromhex(case["message"]), bytes.fromhex(case["ctx"]))
            result = mldsa.sign_internal(params, sk, m_prime, bytes.fromhex(case["rnd"]),
                                         ball_bytes=dsa_engine.BALL_BYTES)
            assert result.iterations == case["iterations"], (size, case["name"])
            assert [step.reasons for step in result.trace] == case["reasons"], (size, case["name"])
            assert result.mu.hex() == case["mu"]
            assert hashlib.sha256(result.sigma).hexdigest() == case["sigma_sha256"]
            if case["name"].endswith("_alone"):
                assert result.trace[0].reasons == [case["name"][: -len("_alone")]]
            if case["key"] == "keygen":
                pair = mldsa.keygen_internal(params, bytes.fromhex(case["xi"]))
                assert mldsa.verify_internal(params, pair.pk, m_prime, result.sigma)


def test_search_loop_limit_cases_in_the_engine_model():
    data = committed_cases()
    found = data["parameter_sets"]["65"]
    cases = {case["name"]: case for case in found["cases"]}
    assert {entry["min_loop_limit"] for entry in found["loop_limit_cases"]} == set(dsa_search.LOOP_LIMIT_BUILDS)
    for entry in found["loop_limit_cases"]:
        case = cases[entry["case"]]
        memory = dsa_engine.Memory()
        memory.write(0x10000, dsa_search.case_secret_key(case))
        memory.write(0x20000, bytes.fromhex(case["message"]))
        job = dsa_engine.Job(pset=case["pset"], mode=Mode.PURE, sk_addr=0x10000, msg_addr=0x20000,
                             msg_len=len(case["message"]) // 2, sig_addr=0x30000, loop_limit=entry["loop_limit"])
        outcome = dsa_engine.run_job(job, memory)
        assert outcome.status.name == entry["status"]
        assert outcome.iterations == entry["iterations_register"]
        assert [step.reasons for step in outcome.trace] == case["reasons"][: outcome.iterations]
