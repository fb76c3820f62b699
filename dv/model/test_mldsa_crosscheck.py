"""The ML-DSA model against OpenSSL's ML-DSA, an independent implementation
run through its command line."""

import hashlib
import shutil
import subprocess

import pytest

from . import mldsa

SIZES = sorted(mldsa.PARAMETER_SETS)

# private keys in DER hold the seed and the expanded key, public keys the key last
SEEDS = [bytes(32), bytes(range(32)), hashlib.sha256(b"cross-check seed").digest()]
MESSAGES = [b"", b"m", bytes(range(256)) * 3]
CONTEXTS = [b"", b"\x00", b"context string", bytes(range(255))]


def openssl(*arguments):
    return subprocess.run(["openssl", *arguments], capture_output=True, check=False, timeout=60)


def run(*arguments):
    result = openssl(*arguments)
    assert result.returncode == 0, result.stderr.decode(errors="replace")
    return result


def make_key(params, xi, folder):
    private_key = folder / f"{params.name}-{xi.hex()[:8]}.der"
    public_key = folder / f"{params.name}-{xi.hex()[:8]}.pub.der"
    run("genpkey", "-algorithm", params.name, "-pkeyopt", f"hexseed:{xi.hex()}", "-outform", "DER",
        "-out", str(private_key))
    run("pkey", "-inform", "DER", "-in", str(private_key), "-pubout", "-outform", "DER", "-out", str(public_key))
    return private_key, public_key


def empty_message_options(message, ctx, options):
    """pkeyutl refuses an empty input file, so an empty message is given as
    its formatted M' with OpenSSL's own formatting turned off."""
    if message:
        return message, list(options)
    kept = [option for option in options if not option.startswith("hexcontext-string:")]
    return mldsa.pure_message(message, ctx), kept + ["message-encoding:0"]


def openssl_sign(private_key, data, folder, *options):
    message = folder / "message.bin"
    signature = folder / "signature.bin"
    message.write_bytes(data)
    if signature.exists():
        signature.unlink()
    arguments = ["pkeyutl", "-sign", "-keyform", "DER", "-inkey", str(private_key), "-in", str(message),
                 "-out", str(signature)]
    for option in options:
        arguments += ["-pkeyopt", option]
    run(*arguments)
    return signature.read_bytes()


def openssl_verify(public_key, data, sigma, folder, *options):
    """True when OpenSSL verifies, False when it refuses; anything else fails the test."""
    message = folder / "message.bin"
    signature = folder / "signature.bin"
    message.write_bytes(data)
    signature.write_bytes(sigma)
    arguments = ["pkeyutl", "-verify", "-pubin", "-keyform", "DER", "-inkey", str(public_key), "-in",
                 str(message), "-sigfile", str(signature)]
    for option in options:
        arguments += ["-pkeyopt", option]
    result = openssl(*arguments)
    text = (result.stdout + result.stderr).decode(errors="replace")
    if result.returncode == 0:
        assert "Signature Verified Successfully" in text, text
        return True
    assert "Signature Verification Failure" in text, text
    return False


def context_option(ctx):
    return f"hexcontext-string:{ctx.hex()}"


def test_openssl_has_ml_dsa():
    assert shutil.which("openssl"), "openssl command not found"
    listed = run("list", "-signature-algorithms").stdout.decode()
    for params in mldsa.PARAMETER_SETS.values():
        assert params.name in listed


@pytest.mark.parametrize("size", SIZES)
def test_keygen_matches_openssl(size, tmp_path):
    params = mldsa.PARAMETER_SETS[size]
    for xi in SEEDS:
        private_key, public_key = make_key(params, xi, tmp_path)
        pair = mldsa.keygen_internal(params, xi)
        private_der, public_der = private_key.read_bytes(), public_key.read_bytes()
        assert private_der.endswith(pair.sk) and xi in private_der[: -len(pair.sk)]
        assert public_der.endswith(pair.pk) and len(public_der) == len(pair.pk) + 22


@pytest.mark.parametrize("size", SIZES)
def test_deterministic_signatures_match_openssl(size, tmp_path):
    params = mldsa.PARAMETER_SETS[size]
    xi = SEEDS[1]
    private_key, public_key = make_key(params, xi, tmp_path)
    pair = mldsa.keygen_internal(params, xi)
    for message in MESSAGES:
        for ctx in CONTEXTS:
            expected = mldsa.sign(params, pair.sk, message, ctx)
            options = ["deterministic:1"] + ([context_option(ctx)] if ctx else [])
            data, options = empty_message_options(message, ctx, options)
            assert openssl_sign(private_key, data, tmp_path, *options) == expected, (message[:8], ctx[:8])
    assert openssl_verify(public_key, message, expected, tmp_path, context_option(ctx))


@pytest.mark.parametrize("size", SIZES)
def test_raw_and_mu_inputs_match_openssl(size, tmp_path):
    """M' given whole (the engine's RAW mode) and mu given (MU mode)."""
    params = mldsa.PARAMETER_SETS[size]
    xi = SEEDS[2]
    private_key, _ = make_key(params, xi, tmp_path)
    pair = mldsa.keygen_internal(params, xi)
    m_prime = mldsa.prehash_message(b"prehashed", b"c", "SHA-512")
    expected = mldsa.sign_internal(params, pair.sk, m_prime, bytes(32)).sigma
    assert openssl_sign(private_key, m_prime, tmp_path, "deterministic:1", "message-encoding:0") == expected
    mu = mldsa.message_representative(pair.tr, mldsa.pure_message(b"via mu"))
    expected = mldsa.sign_from_mu(params, pair.sk, mu, bytes(32)).sigma
    assert openssl_sign(private_key, mu, tmp_path, "deterministic:1", "mu:1") == expected


@pytest.mark.parametrize("size", SIZES)
def test_hedged_signatures_match_and_verify_in_openssl(size, tmp_path):
    params = mldsa.PARAMETER_SETS[size]
    xi = SEEDS[0]
    private_key, public_key = make_key(params, xi, tmp_path)
    pair = mldsa.keygen_internal(params, xi)
    for number, (message, ctx) in enumerate(zip(MESSAGES, CONTEXTS)):
        rnd = hashlib.sha256(b"rnd" + bytes([number])).digest()
        sigma = mldsa.sign(params, pair.sk, message, ctx, rnd)
        data, options = empty_message_options(message, ctx, [context_option(ctx)] if ctx else [])
        assert openssl_verify(public_key, data, sigma, tmp_path, *options)
        assert openssl_sign(private_key, data, tmp_path, f"hextest-entropy:{rnd.hex()}", *options) == sigma
        altered = bytearray(sigma)
        altered[number * 7] ^= 0x10
        assert not openssl_verify(public_key, data, bytes(altered), tmp_path, *options)
        assert not openssl_verify(public_key, data + b"x", sigma, tmp_path, *options)


@pytest.mark.parametrize("size", SIZES)
def test_model_verifies_openssl_hedged_signatures(size, tmp_path):
    params = mldsa.PARAMETER_SETS[size]
    xi = SEEDS[2]
    private_key, _ = make_key(params, xi, tmp_path)
    pair = mldsa.keygen_internal(params, xi)
    sigma = openssl_sign(private_key, b"random rnd", tmp_path, context_option(b"abc"))
    assert mldsa.verify(params, pair.pk, b"random rnd", sigma, b"abc")
    assert not mldsa.verify(params, pair.pk, b"random rnd", sigma, b"abd")
