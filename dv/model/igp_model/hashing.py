# Key derivation, record digest and tag

import hashlib
import hmac

ROOT_LABEL = b"Igil-PUF root key".ljust(32, b"\x00")
TAG_BYTES = 28
TAG_FIRST = 4
TAG_END = TAG_FIRST + TAG_BYTES


def sha3_256(msg):
    return hashlib.sha3_256(bytes(msg)).digest()


def shake256(msg, n):
    return hashlib.shake_256(bytes(msg)).digest(n)


def hmac_sha3_256(key, msg):
    return hmac.new(bytes(key), bytes(msg), hashlib.sha3_256).digest()


def kdf(response_bytes):
    """Return (k_root, k_tag) from the 376 response bytes."""
    out = shake256(bytes(response_bytes) + ROOT_LABEL, 64)
    return out[:32], out[32:]


def digest(record_bytes):
    """Return SHA3-256 of the record with its tag bytes set to zero."""
    data = bytearray(record_bytes)
    data[TAG_FIRST:TAG_END] = bytes(TAG_BYTES)
    return sha3_256(data)


def tag(k_tag, record_digest):
    return hmac_sha3_256(k_tag, record_digest)[:TAG_BYTES]


def derive(parent_key, label_bytes, policy, slot):
    """Return the 32-byte slot key."""
    msg = bytes(parent_key) + bytes(label_bytes) + bytes([policy & 0xF, slot & 0x7]) + bytes(6)
    return shake256(msg, 32)
