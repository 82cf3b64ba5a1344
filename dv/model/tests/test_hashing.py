# Hashing wrappers against hashlib, hmac and cryptography

import hashlib
import hmac
import random

from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives import hmac as crypto_hmac

from igp_model import hashing


def crypto_hmac_sha3(key, msg):
    h = crypto_hmac.HMAC(key, hashes.SHA3_256())
    h.update(msg)
    return h.finalize()


def crypto_shake(msg, n):
    h = hashes.Hash(hashes.SHAKE256(n))
    h.update(msg)
    return h.finalize()


def test_sha3_and_shake():
    rng = random.Random(1)
    for length in [0, 1, 135, 136, 137, 272, 408, 1184]:
        msg = bytes(rng.randrange(256) for _ in range(length))
        assert hashing.sha3_256(msg) == hashlib.sha3_256(msg).digest()
        assert hashing.sha3_256(msg) == crypto_sha3(msg)
        assert hashing.shake256(msg, 64) == crypto_shake(msg, 64)


def crypto_sha3(msg):
    h = hashes.Hash(hashes.SHA3_256())
    h.update(msg)
    return h.finalize()


def test_known_answers():
    assert hashing.sha3_256(b"").hex() == (
        "a7ffc6f8bf1ed76651c14756a061d662f580ff4de43b49fa82d80a4b80f8434a")
    assert hashing.shake256(b"", 32).hex() == (
        "46b9dd2b0ba88d13233b3feb743eeb243fcd52ea62b81b82b50c27646ed5762f")


def test_hmac_against_references():
    rng = random.Random(2)
    for key_length in [0, 32, 136, 137, 200]:
        key = bytes(rng.randrange(256) for _ in range(key_length))
        msg = bytes(rng.randrange(256) for _ in range(32))
        expected = crypto_hmac_sha3(key, msg)
        assert hashing.hmac_sha3_256(key, msg) == expected
        assert hmac.new(key, msg, "sha3_256").digest() == expected


def test_key_functions():
    rng = random.Random(3)
    response = bytes(rng.randrange(256) for _ in range(376))
    label = b"Igil-PUF root key" + bytes(15)
    assert len(label) == 32
    out = crypto_shake(response + label, 64)
    assert hashing.kdf(response) == (out[:32], out[32:])

    record = bytearray(rng.randrange(256) for _ in range(1184))
    zeroed = bytearray(record)
    zeroed[4:32] = bytes(28)
    record_digest = hashing.digest(record)
    assert record_digest == crypto_sha3(bytes(zeroed))
    assert hashing.tag(out[32:], record_digest) == crypto_hmac_sha3(out[32:], record_digest)[:28]

    parent = bytes(rng.randrange(256) for _ in range(32))
    slot_label = bytes(rng.randrange(256) for _ in range(32))
    expected = crypto_shake(parent + slot_label + bytes([0xB, 5]) + bytes(6), 32)
    assert hashing.derive(parent, slot_label, 0xB, 5) == expected
