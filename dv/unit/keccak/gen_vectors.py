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

KM_DIGEST, KM_KDF, KM_HMAC, KM_DERIVE, KM_HASH, KM_XOF = 0, 1, 2, 3, 4, 5
MODE_NAMES = {KM_DIGEST: "digest", KM_KDF: "kdf", KM_HMAC: "hmac", KM_DERIVE: "derive",
              KM_HASH: "hash", KM_XOF: "xof"}
RUN, CLEAR, RESET, END = 0, 1, 2, 0xFF
RATE_LANES = 17
KEY_LANES = 4
BLOCK_BYTES = 136
KEY_BYTES = 32
TAG_BYTES = 28
LABEL_LANES = 4

# Output lanes of the hash and XOF modes, and the largest output in bytes
OUT_LANES = {KM_HASH: 4, KM_XOF: 6}
OUT_BYTES = 48

# Response lanes of a KDF and record rows of a digest, which fill four and nine blocks
RESPONSE_LANES = 47
RECORD_ROWS = 148

# Field widths of one operation record, first field at the top
FIELDS = (("kind", 8), ("mode", 8), ("lanes", 16), ("offset", 16), ("gap", 8), ("abort_at", 16),
          ("writes", 16), ("perms", 8), ("squeezes", 8), ("reseed", 8), ("key", 256),
          ("key_reg", 256), ("message", 256), ("tag", 224), ("split", 8), ("split_gap", 8),
          ("root", 8), ("clear_after", 8), ("out", 8 * OUT_BYTES))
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
        """Key bus and output port of one operation. The output modes change no register."""
        key_out = bytes(KEY_BYTES)
        out = bytes(OUT_BYTES)
        if mode == KM_HASH:
            out = hashlib.sha3_256(data).digest().ljust(OUT_BYTES, b"\0")
        elif mode == KM_XOF:
            out = hashlib.shake_256(data).digest(OUT_BYTES)
        elif mode == KM_DIGEST:
            self.message = hashlib.sha3_256(data).digest()
        elif mode == KM_KDF:
            both = hashlib.shake_256(data + self.label).digest(2 * KEY_BYTES)
            key_out, self.key = both[:KEY_BYTES], both[KEY_BYTES:]
        elif mode == KM_DERIVE:
            key_out = hashlib.shake_256(data).digest(KEY_BYTES)
        else:
            self.tag = hmac_tag(self.key, self.message)[:TAG_BYTES]
            inner_key = bytes(b ^ 0x36 for b in self.key.ljust(BLOCK_BYTES, b"\0"))
            self.message = hashlib.sha3_256(inner_key + self.message).digest()
        return key_out, out


def cycle_parts(mode, lanes):
    """Lane writes, permutations and squeezes of one operation."""
    if mode == KM_HMAC:
        return 2 * (RATE_LANES + 4 + 1), 4, 2
    absorbed = lanes + (LABEL_LANES if mode == KM_KDF else 0)
    return absorbed + 1, absorbed // RATE_LANES + 1, 1 + OUT_LANES.get(mode, 0)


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

    def add(mode, count=0, gap=0, kind=RUN, abort_at=0, reseed=0, public=None, split=0,
            split_gap=0, root=None, clear_after=0):
        data = bytes(rng.getrandbits(8) for _ in range(8 * count))
        offset = len(lanes)

        # Secret clients split each lane into two random shares, public ones use share A
        if public is None:
            public = mode in (KM_DIGEST, KM_HASH) or root is not None
        shares_b = [0 if public else rng.getrandbits(64) for _ in range(count)]

        # A root key streamed by the vault takes the first four lanes, as stored shares
        if root is not None:
            root_data, root_shares = root
            data = root_data + data[len(root_data):]
            shares_b[:KEY_LANES] = root_shares
            split = KEY_LANES
        for i in range(count):
            value = int.from_bytes(data[8 * i:8 * i + 8], "little")
            lanes.append(((value ^ shares_b[i]) << 64) | shares_b[i])
        writes, perms, squeezes = cycle_parts(mode, count)
        out = bytes(OUT_BYTES)
        if kind == RUN:
            key_out, out = unit.run(mode, data)
        else:
            # Output lanes seen before the abort are those of the whole operation
            _, out = Unit(label).run(mode, data)
            unit.zero()
            key_out = bytes(KEY_BYTES)
        values = dict(kind=kind, mode=mode, lanes=count, offset=offset, gap=gap, abort_at=abort_at,
                      writes=writes, perms=perms, squeezes=squeezes, reseed=reseed,
                      key=to_int(key_out), key_reg=to_int(unit.key), message=to_int(unit.message),
                      tag=to_int(unit.tag), split=split, split_gap=split_gap,
                      root=int(root is not None), clear_after=clear_after, out=to_int(out))
        record = 0
        for name, width in FIELDS:
            if values[name] >> width:
                raise SystemExit(f"gen_vectors: {name} does not fit in {width} bits")
            record = (record << width) | values[name]
        ops.append(record)
        label_text = {RUN: "", CLEAR: " cleared", RESET: " reset"}[kind]
        shares = "" if count == 0 else " (public)" if public else " (two shares)"
        if root is not None:
            shares = " (root in two shares, the rest public)"
        source = ""
        if split:
            first = "vault root" if root is not None else "testbench"
            idle = "cycle" if split_gap == 1 else "cycles"
            source = f", {split} lanes from the {first}, then {split_gap} idle {idle}"
        print(f"op {len(ops) - 1}: {MODE_NAMES[mode]} {count} lanes{shares}{label_text}, "
              f"gap {gap}%{source}{', reseed' if reseed else ''}"
              f"{', generator cleared after' if clear_after else ''}")

    def new_root():
        """A root key and its stored share B."""
        return (bytes(rng.getrandbits(8) for _ in range(KEY_BYTES)),
                [rng.getrandbits(64) for _ in range(KEY_LANES)])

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

    # Hash and XOF modes, on both sides of block boundaries, public and in two shares
    for count in (1, 8, 16, 17, 20, 34):
        add(KM_HASH, count)
    add(KM_HASH, 8, public=False)
    for count in (1, 8, 16, 17, 40):
        add(KM_XOF, count)

    # Messages from two sources in turn, with idle cycles between them
    add(KM_HASH, 8, split=4, split_gap=3)
    add(KM_XOF, 16, split=4, split_gap=5)
    add(KM_XOF, 8, split=4, split_gap=1)
    add(KM_HASH, 20, split=17, split_gap=9)

    # One seeded session per command: the vault streams the root, then the testbench
    # the rest of the message, with no generator clear until the last operation
    root = new_root()
    add(KM_XOF, 8, root=root, split_gap=2, reseed=1)
    add(KM_XOF, 8, root=root, split_gap=4)
    add(KM_HASH, 8)
    add(KM_XOF, 16, root=root, split_gap=3)
    add(KM_XOF, 16, root=root, split_gap=7, clear_after=1)
    root = new_root()
    add(KM_XOF, 8, root=root, split_gap=1, reseed=1)
    add(KM_XOF, 8, root=root, split_gap=6, clear_after=1)

    # Earlier modes after the output modes
    add(KM_DIGEST, 18)
    add(KM_HMAC)
    add(KM_KDF, RESPONSE_LANES)
    add(KM_HMAC)
    add(KM_DERIVE, 9)

    # Irregular lane timing in the output modes
    add(KM_HASH, 20, gap=40)
    add(KM_XOF, 16, root=new_root(), split_gap=2, gap=50)

    # Clear and reset in the output lanes and in the root stream. Lanes arrive in cycles
    # 1 to 8 after the start, so the output lanes of 8 lanes start in cycle 154.
    add(KM_HASH, 8, kind=CLEAR, abort_at=156)
    add(KM_XOF, 16, root=new_root(), kind=CLEAR, abort_at=3)
    add(KM_XOF, 8, root=new_root(), split_gap=2)
    add(KM_XOF, 8, kind=RESET, abort_at=157)
    add(KM_HASH, 8)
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
