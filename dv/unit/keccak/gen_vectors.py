#!/usr/bin/env python3
"""Write Keccak unit test operations with expected results from hashlib, hmac and cryptography."""
import argparse
import hashlib
import hmac
import os
import random
import re

from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives import hmac as crypto_hmac

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
PACKAGE = os.path.join(ROOT, "rtl", "pkg", "igp_pkg.sv")

KM_DIGEST, KM_KDF, KM_HMAC, KM_DERIVE = 0, 1, 2, 3
MODE_NAMES = {KM_DIGEST: "digest", KM_KDF: "kdf", KM_HMAC: "hmac", KM_DERIVE: "derive"}
RUN, CLEAR, RESET, END = 0, 1, 2, 0xFF
RATE_LANES = 17
BLOCK_BYTES = 136
KEY_BYTES = 32
TAG_BYTES = 28
LABEL_LANES = 4

# Response lanes of a KDF and record rows of a digest, which fill four and nine blocks
RESPONSE_LANES = 47
RECORD_ROWS = 148

# Field widths of one operation record, first field at the top
FIELDS = (("kind", 8), ("mode", 8), ("lanes", 16), ("offset", 16), ("gap", 8), ("abort_at", 16),
          ("writes", 16), ("perms", 8), ("squeezes", 8), ("reseed", 8), ("key", 256),
          ("key_reg", 256), ("message", 256), ("tag", 224))
RECORD_W = sum(width for _, width in FIELDS)


def root_label():
    """Root label bytes from the package, byte 0 in bits 7:0."""
    text = open(PACKAGE).read()
    match = re.search(r"ROOT_LABEL\s*=\s*\{([^}]*)\}", text)
    if not match:
        raise SystemExit(f"gen_vectors: no ROOT_LABEL in {PACKAGE}")
    value = 0
    width = 0
    for part in match.group(1).split(","):
        size, digits = re.fullmatch(r"\s*(\d+)'h([0-9a-fA-F_]+)\s*", part).groups()
        value = (value << int(size)) | int(digits.replace("_", ""), 16)
        width += int(size)
    if width != 8 * KEY_BYTES:
        raise SystemExit(f"gen_vectors: ROOT_LABEL holds {width} bits")
    return value.to_bytes(KEY_BYTES, "little")


def hmac_tag(key, message):
    """HMAC-SHA3-256 from the standard library and from cryptography, which must agree."""
    plain = hmac.new(key, message, hashlib.sha3_256).digest()
    mac = crypto_hmac.HMAC(key, hashes.SHA3_256())
    mac.update(message)
    other = mac.finalize()
    if plain != other:
        raise SystemExit("gen_vectors: hmac and cryptography disagree")
    return plain


class Unit:
    """Registers the unit keeps between operations."""

    def __init__(self, label):
        self.label = label
        self.zero()

    def zero(self):
        self.key = bytes(KEY_BYTES)
        self.message = bytes(KEY_BYTES)
        self.tag = bytes(TAG_BYTES)

    def run(self, mode, data):
        key_out = bytes(KEY_BYTES)
        if mode == KM_DIGEST:
            self.message = hashlib.sha3_256(data).digest()
        elif mode == KM_KDF:
            out = hashlib.shake_256(data + self.label).digest(2 * KEY_BYTES)
            key_out, self.key = out[:KEY_BYTES], out[KEY_BYTES:]
        elif mode == KM_DERIVE:
            key_out = hashlib.shake_256(data).digest(KEY_BYTES)
        else:
            self.tag = hmac_tag(self.key, self.message)[:TAG_BYTES]
            inner_key = bytes(b ^ 0x36 for b in self.key.ljust(BLOCK_BYTES, b"\0"))
            self.message = hashlib.sha3_256(inner_key + self.message).digest()
        return key_out


def cycle_parts(mode, lanes):
    """Lane writes, permutations and squeezes of one operation."""
    if mode == KM_HMAC:
        return 2 * (RATE_LANES + 4 + 1), 4, 2
    absorbed = lanes + (LABEL_LANES if mode == KM_KDF else 0)
    return absorbed + 1, absorbed // RATE_LANES + 1, 1


def to_int(data):
    return int.from_bytes(data, "little")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    label = root_label()
    if label != b"Igil-PUF root key".ljust(KEY_BYTES, b"\0"):
        print(f"gen_vectors: note, the package's root label is {label!r}")
    unit = Unit(label)
    ops = []
    lanes = []

    def add(mode, count=0, gap=0, kind=RUN, abort_at=0, reseed=0, public=None):
        data = bytes(rng.getrandbits(8) for _ in range(8 * count))
        offset = len(lanes)

        # Secret clients split each lane into two random shares, public ones use share A
        if public is None:
            public = mode == KM_DIGEST
        for i in range(count):
            value = int.from_bytes(data[8 * i:8 * i + 8], "little")
            share_b = 0 if public else rng.getrandbits(64)
            lanes.append(((value ^ share_b) << 64) | share_b)
        writes, perms, squeezes = cycle_parts(mode, count)
        if kind == RUN:
            key_out = unit.run(mode, data)
        else:
            unit.zero()
            key_out = bytes(KEY_BYTES)
        values = dict(kind=kind, mode=mode, lanes=count, offset=offset, gap=gap, abort_at=abort_at,
                      writes=writes, perms=perms, squeezes=squeezes, reseed=reseed,
                      key=to_int(key_out), key_reg=to_int(unit.key), message=to_int(unit.message),
                      tag=to_int(unit.tag))
        record = 0
        for name, width in FIELDS:
            record = (record << width) | values[name]
        ops.append(record)
        label_text = {RUN: "", CLEAR: " cleared", RESET: " reset"}[kind]
        shares = "" if count == 0 else " (public)" if public else " (two shares)"
        print(f"op {len(ops) - 1}: {MODE_NAMES[mode]} {count} lanes{shares}{label_text}, "
              f"gap {gap}%{', reseed' if reseed else ''}")

    # Block boundaries of the digest, each checked through an HMAC
    for count in (1, 16, 17, 18, 33, 34, 35, RECORD_ROWS):
        add(KM_DIGEST, count)
        add(KM_HMAC)

    # Record path: KDF on the response, digest of the record, HMAC under K_tag
    add(KM_KDF, RESPONSE_LANES)
    add(KM_DIGEST, RECORD_ROWS)
    add(KM_HMAC, reseed=1)

    # Other KDF lengths around the block boundary, K_tag seen through the HMAC
    for count in (1, 4, 12, 13, 14, 30, 47):
        add(KM_KDF, count, reseed=count % 2)
        add(KM_HMAC)
    add(KM_HMAC)

    # A digest of lanes in two shares, as a secret client would send them
    add(KM_DIGEST, 20, public=False)
    add(KM_HMAC)

    # Derive messages, each followed by a clear of the generator
    for count in (9, 9, 9, 8, 16, 17):
        add(KM_DERIVE, count)

    # Irregular lane timing
    add(KM_KDF, RESPONSE_LANES, gap=40)
    add(KM_DIGEST, RECORD_ROWS, gap=30, reseed=1)
    add(KM_HMAC)
    add(KM_DERIVE, 9, gap=60)
    add(KM_DIGEST, 35, gap=50)
    add(KM_HMAC, reseed=1)

    # Clear in the middle of an operation, then run correctly
    add(KM_KDF, RESPONSE_LANES, kind=CLEAR, abort_at=40)
    add(KM_DIGEST, 18)
    add(KM_HMAC)
    add(KM_KDF, RESPONSE_LANES)
    add(KM_HMAC, kind=CLEAR, abort_at=300)
    add(KM_DIGEST, RECORD_ROWS, kind=CLEAR, abort_at=30)
    add(KM_KDF, RESPONSE_LANES)
    add(KM_DIGEST, 34)
    add(KM_HMAC)

    # Reset in the middle of an operation
    add(KM_DIGEST, RECORD_ROWS, kind=RESET, abort_at=100)
    add(KM_HMAC)
    add(KM_KDF, RESPONSE_LANES)
    add(KM_DIGEST, RECORD_ROWS)
    add(KM_HMAC, kind=RESET, abort_at=200)
    add(KM_DERIVE, 9)
    add(KM_HMAC)

    ops.append(END << (RECORD_W - 8))
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "ops.hex"), "w") as handle:
        handle.write("".join(f"{op:0{RECORD_W // 4}x}\n" for op in ops))
    with open(os.path.join(args.out, "lanes.hex"), "w") as handle:
        handle.write("".join(f"{lane:032x}\n" for lane in lanes))
    print(f"wrote {len(ops) - 1} operations and {len(lanes)} lanes to {args.out}")


if __name__ == "__main__":
    main()
