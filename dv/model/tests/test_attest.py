# Attestation commands against hashlib and cryptography

import hashlib
import random

import pytest
from cryptography.hazmat.primitives import hashes, serialization
from cryptography.hazmat.primitives.asymmetric import ec, utils

from igp_model import attest, p256
from igp_model.p256 import N, P

SIGN_WORDS = attest.entropy_count("ATTEST_SIGN")
KEY_WORDS = attest.entropy_count("ATTEST_KEY")


def random_bytes(rng, count=32):
    return bytes(rng.randrange(256) for _ in range(count))


def random_words(rng, count):
    return [rng.getrandbits(32) for _ in range(count)]


def crypto_shake(msg, count):
    h = hashes.Hash(hashes.SHAKE256(count))
    h.update(msg)
    return h.finalize()


def crypto_sha3(msg):
    h = hashes.Hash(hashes.SHA3_256())
    h.update(msg)
    return h.finalize()


def independent_d(root):
    c_d = int.from_bytes(crypto_shake(root + b"Igil-PUF attest key" + bytes(13), 48), "big")
    return c_d % (N - 1) + 1


def public_key(out_words):
    raw = attest.out_bytes(out_words)
    return ec.EllipticCurvePublicKey.from_encoded_point(ec.SECP256R1(), b"\x04" + raw)


def verify(out_words, q_words, message):
    raw = attest.out_bytes(out_words)
    signature = utils.encode_dss_signature(int.from_bytes(raw[:32], "big"),
                                           int.from_bytes(raw[32:], "big"))
    public_key(q_words).verify(signature, message, ec.ECDSA(hashes.SHA3_256()))


def verify_prehashed(q_point, r, s, e_bytes):
    key = ec.EllipticCurvePublicNumbers(q_point[0], q_point[1], ec.SECP256R1()).public_key()
    key.verify(utils.encode_dss_signature(r, s), e_bytes, ec.ECDSA(utils.Prehashed(hashes.SHA3_256())))


def test_labels_and_conversions():
    assert attest.KEY_LABEL == b"Igil-PUF attest key" + bytes(13)
    assert attest.NONCE_LABEL == b"Igil-PUF attest nonce" + bytes(11)
    rng = random.Random(21)
    data = random_bytes(rng)
    words = attest.to_words(data)
    assert attest.as_bytes(words) == data
    assert attest.as_bytes(int.from_bytes(data, "little")) == data
    assert words[0] & 0xFF == data[0] and words[7] >> 24 == data[31]
    assert attest.words_value([1, 2]) == (2 << 32) | 1
    assert attest.words_bytes([0x04030201]) == bytes([1, 2, 3, 4])
    assert attest.lanes(bytes(range(16))) == [0x0706050403020100, 0x0F0E0D0C0B0A0908]

    first, second = rng.getrandbits(256), rng.getrandbits(256)
    out = attest.out_words(first, second)
    assert out[0] == first >> 224 and out[7] == first & 0xFFFFFFFF
    assert out[8] == second >> 224 and out[15] == second & 0xFFFFFFFF
    assert attest.out_bytes(out) == first.to_bytes(32, "big") + second.to_bytes(32, "big")
    assert attest.out_value(first, second) >> 256 == first


def test_measure_extends():
    rng = random.Random(22)
    m = bytes(32)
    print("extending M five times")
    for _ in range(5):
        label = random_words(rng, 8)
        label_bytes = b"".join(w.to_bytes(4, "little") for w in label)
        result = attest.measure(None, m, label, random_words(rng, 6))
        expected = hashlib.sha3_256(m + label_bytes).digest()
        assert expected == crypto_sha3(m + label_bytes)
        assert result["status"] == "OK" and result["code"] == 0
        assert result["measure"] == expected
        assert result["measure_words"] == [int.from_bytes(expected[4 * i:4 * i + 4], "little")
                                           for i in range(8)]
        assert result["out_words"] is None
        assert result["entropy_used"] == 6
        m = result["measure"]


def test_measure_after_lock():
    m = bytes(range(32))
    result = attest.measure(None, m, bytes(32), [], locked=True)
    assert result["status"] == "ERR_LOCKED" and result["code"] == 0x0A
    assert result["measure"] == m and result["entropy_used"] == 0
    assert attest.run("ATTEST_SIGN", None, m, bytes(32), [], locked=True)["status"] == "ERR_NO_ROOT"


def test_no_root_draws_nothing():
    for command in ["ATTEST_KEY", "ATTEST_SIGN"]:
        result = attest.run(command, None, bytes(32), bytes(32), [])
        assert result["status"] == "ERR_NO_ROOT" and result["code"] == 0x07
        assert result["entropy_used"] == 0
        assert result["out_words"] == [0] * 16


def test_attest_key_against_cryptography():
    rng = random.Random(23)
    print("checking Q of eight roots")
    for _ in range(8):
        root = random_bytes(rng)
        entropy = random_words(rng, KEY_WORDS)
        result = attest.attest_key(root, bytes(32), bytes(32), entropy)
        assert result["status"] == "OK" and result["entropy_used"] == KEY_WORDS
        d = independent_d(root)
        trace = result["trace"]
        assert trace["d"] == d
        numbers = ec.derive_private_key(d, ec.SECP256R1()).public_key().public_numbers()
        assert trace["q"] == (numbers.x, numbers.y)
        expected = ec.derive_private_key(d, ec.SECP256R1()).public_key().public_bytes(
            serialization.Encoding.X962, serialization.PublicFormat.UncompressedPoint)
        assert b"\x04" + result["out_bytes"] == expected
        assert trace["out"] == (numbers.x << 256) | numbers.y
        assert trace["ladder"]["executed"] == d + trace["m"] * N


def test_attest_key_entropy_changes_no_output():
    rng = random.Random(24)
    root = random_bytes(rng)
    outputs = set()
    for entropy in [[0] * KEY_WORDS, [0xFFFFFFFF] * KEY_WORDS, random_words(rng, KEY_WORDS)]:
        outputs.add(tuple(attest.attest_key(root, bytes(32), bytes(32), entropy)["out_words"]))
    assert len(outputs) == 1


def test_blinded_reduction():
    rng = random.Random(25)
    values = [0, 1, N - 2, N - 1, N, (1 << 384) - 1] + [rng.getrandbits(384) for _ in range(8)]
    for c_d in values:
        d = attest.private_key(c_d)
        assert 1 <= d <= N - 1
        for rho in [0, 1, (1 << 64) - 1, rng.getrandbits(64)]:
            assert attest.blinded_private_key(c_d, rho) == d
            assert attest.blinded_input(c_d, rho) < 1 << 448


def test_entropy_reductions():
    assert attest.projective_scale([0] * 8) == 1
    assert attest.mod_n_blind([0] * 8) == 1
    ones = (1 << 256) - 1
    assert attest.projective_scale([0xFFFFFFFF] * 8) == ones % (P - 1) + 1
    assert attest.mod_n_blind([0xFFFFFFFF] * 8) == ones % (N - 1) + 1
    words = [attest.words_value([w]) for w in range(1, 9)]
    assert attest.projective_scale(words) == attest.words_value(words) % (P - 1) + 1


def sign_case(rng, m=None, digest=None, entropy=None):
    root = random_bytes(rng)
    m = random_bytes(rng) if m is None else m
    digest = random_bytes(rng) if digest is None else digest
    entropy = random_words(rng, SIGN_WORDS) if entropy is None else entropy
    key = attest.attest_key(root, m, digest, random_words(rng, KEY_WORDS))
    result = attest.attest_sign(root, m, digest, entropy)
    return root, m, digest, key, result


def test_signatures_verify():
    rng = random.Random(26)
    digests = [bytes(32), b"\xff" * 32] + [random_bytes(rng) for _ in range(6)]
    print(f"signing {len(digests)} digests")
    for digest in digests:
        root, m, digest, key, result = sign_case(rng, digest=digest)
        assert result["status"] == "OK" and result["entropy_used"] == SIGN_WORDS
        verify(result["out_words"], key["out_words"], m + digest)
        trace = result["trace"]
        assert trace["e_bytes"] == hashlib.sha3_256(m + digest).digest()
        assert trace["s1"] == trace["s2"]
        assert 1 <= trace["r"] < N and 1 <= trace["s2"] < N
        assert trace["ladder"]["executed"] == trace["k"] + trace["m"] * N
        assert trace["d"] == independent_d(root)


def test_nonce_derivation():
    rng = random.Random(27)
    root, m, digest, _, result = sign_case(rng)
    trace = result["trace"]
    nonce_bytes = b"".join(w.to_bytes(4, "little") for w in trace["nonce_words"])
    msg = root + b"Igil-PUF attest nonce" + bytes(11) + trace["e_bytes"] + nonce_bytes
    assert len(msg) == 128
    c_k = int.from_bytes(crypto_shake(msg, 48), "big")
    assert trace["c_k"] == c_k and trace["k"] == c_k % (N - 1) + 1
    assert len(trace["nonce_lanes"]) == 12 and len(trace["hash_lanes"]) == 8
    assert trace["nonce_lanes"] == attest.lanes(msg[32:])
    assert len(trace["key_lanes"]) == 4


def test_entropy_order():
    rng = random.Random(28)
    root, m, digest = random_bytes(rng), random_bytes(rng), random_bytes(rng)
    base = random_words(rng, SIGN_WORDS)
    reference = attest.attest_sign(root, m, digest, base)
    for index in range(SIGN_WORDS):
        changed = list(base)
        changed[index] ^= 0x80000001
        result = attest.attest_sign(root, m, digest, changed)
        trace = result["trace"]
        nonce_word = 18 <= index < 26
        assert (result["out_words"] != reference["out_words"]) == nonce_word, index
        if 6 <= index < 8:
            assert trace["m"] != reference["trace"]["m"]
        if 8 <= index < 16:
            assert trace["lambda"] != reference["trace"]["lambda"]
        if 16 <= index < 18:
            assert trace["rho"] != reference["trace"]["rho"]
        if 26 <= index < 34:
            assert trace["beta1"] != reference["trace"]["beta1"]
        if 34 <= index < 42:
            assert trace["beta2"] != reference["trace"]["beta2"]
    with pytest.raises(ValueError):
        attest.attest_sign(root, m, digest, base[:-1])


def test_chosen_values_and_edges():
    rng = random.Random(29)
    d = rng.randrange(1, N)
    q = p256.affine_mul(d, p256.G)
    for k in [1, 2, N - 1, rng.randrange(1, N)]:
        for e in [0, 1, N - 1, N, N + 5, (1 << 256) - 1, rng.getrandbits(256)]:
            m, lam = rng.getrandbits(64), rng.randrange(1, P)
            beta1, beta2 = rng.randrange(1, N), rng.randrange(1, N)
            sig = attest.sign_values(d, k, e, m, lam, beta1, beta2)
            assert sig["point"] == p256.affine_mul(k, p256.G)
            plain = pow(k, -1, N) * (e + sig["r"] * d) % N
            assert sig["s1"] == sig["s2"] == plain
            assert sig["first"]["e_mod"] == e % N
            if not sig["retry"]:
                verify_prehashed(q, sig["r"], sig["s2"], e.to_bytes(32, "big"))


def test_s_zero_gives_retry():
    rng = random.Random(30)
    d, k = rng.randrange(1, N), rng.randrange(1, N)
    r = p256.affine_mul(k, p256.G)[0] % N
    e = -r * d % N
    sig = attest.sign_values(d, k, e, 0, 1, 1, N - 1)
    assert sig["s1"] == sig["s2"] == 0 and sig["retry"]
    assert sig["first"]["sum"] == 0


def test_r_zero_gives_retry():
    rng = random.Random(31)
    d, k = rng.randrange(1, N), rng.randrange(1, N)
    for x_r in [0, N]:
        sig = attest.signature(d, k, rng.getrandbits(256), x_r, 5, 7)
        assert sig["r"] == 0 and sig["retry"]


def test_sign_command_retry(monkeypatch):
    rng = random.Random(32)
    root, m, digest = random_bytes(rng), random_bytes(rng), random_bytes(rng)
    d = independent_d(root)
    k = attest.nonce(12345)
    r = p256.affine_mul(k, p256.G)[0] % N
    e = -r * d % N
    monkeypatch.setattr(attest, "nonce_material", lambda *args: 12345)
    monkeypatch.setattr(attest, "message_digest", lambda *args: (e.to_bytes(32, "big"), e))
    result = attest.attest_sign(root, m, digest, random_words(rng, SIGN_WORDS))
    assert result["status"] == "ERR_RETRY" and result["code"] == 0x0C
    assert result["out_words"] == [0] * 16
    assert result["entropy_used"] == SIGN_WORDS


def test_hedged_nonce():
    rng = random.Random(33)
    root, m, digest = random_bytes(rng), random_bytes(rng), random_bytes(rng)
    first = attest.attest_sign(root, m, digest, random_words(rng, SIGN_WORDS))
    second = attest.attest_sign(root, m, digest, random_words(rng, SIGN_WORDS))
    assert first["out_words"][:8] != second["out_words"][:8]
    fixed = [0] * SIGN_WORDS
    again = [attest.attest_sign(root, m, digest, fixed)["out_words"] for _ in range(2)]
    assert again[0] == again[1]
    other = attest.attest_sign(root, m, bytes(32), fixed)["out_words"]
    assert other[:8] != again[0][:8]


def test_output_lanes():
    rng = random.Random(34)
    root, m, digest = random_bytes(rng), random_bytes(rng), random_bytes(rng)
    trace = attest.attest_sign(root, m, digest, random_words(rng, SIGN_WORDS))["trace"]
    mask = (1 << 64) - 1
    for name, value, bits in [("c_d_lanes", trace["c_d"], 384), ("c_k_lanes", trace["c_k"], 384),
                              ("e_lanes", trace["e"], 256)]:
        for j, lane in enumerate(trace[name]):
            reversed_lane = int.from_bytes(lane.to_bytes(8, "little"), "big")
            assert reversed_lane == (value >> (bits - 64 - 64 * j)) & mask, name
    out = crypto_shake(root + attest.KEY_LABEL, 48)
    assert trace["c_d_lanes"] == attest.lanes(out)

    steps = attest.measure_trace(m, digest)
    assert steps["hash_lanes"] == attest.lanes(m + digest)
    assert steps["out_lanes"] == attest.lanes(hashlib.sha3_256(m + digest).digest())
