#!/usr/bin/env python3
"""Write helper-data manager test records and expected values from the Python model."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from igp_model import record  # noqa: E402

RESPONSE_BITS = 5632
RAM_ROWS = 512

# Header byte 1: bits 3:0 the code, bits 7:4 the response source
CODE_RS_RM = 1
SOURCE_SRAM = 0
SOURCE_RO = 1


def random_record(rng):
    offsets = [rng.getrandbits(1) for _ in range(RESPONSE_BITS)]
    classes = [rng.randrange(4) for _ in range(RESPONSE_BITS)]
    tag = bytes(rng.getrandbits(8) for _ in range(record.TAG_BYTES))
    return record.build(offsets, classes, tag), tag


def header_word(source):
    return (record.WORDS << 16) | (((source << 4) | CODE_RS_RM) << 8) | record.VERSION


def rows_of(words):
    return [words[2 * i] | (words[2 * i + 1] << 32) for i in range(record.ROWS)]


def write_hex(path, values, width):
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Record A is fetched, digested, checked, re-tagged and stored
    rec_a, tag_a = random_record(rng)
    rec_c, _ = random_record(rng)
    tag_new = bytes(rng.getrandbits(8) for _ in range(record.TAG_BYTES))

    # Record B differs from a good one only in the header word
    rec_b, _ = random_record(rng)
    rec_b[0] ^= 1 << rng.randrange(32)

    # One flipped tag bit, in the last tag row so that no early exit can hide it
    bad = bytearray(tag_a)
    bad[27] ^= 0x40
    tag_bad = bytes(bad)

    # Record A as the RO array would have written it
    if header_word(SOURCE_SRAM) != record.HEADER:
        raise SystemExit(f"model header {record.HEADER:08x} is not the SRAM header {header_word(SOURCE_SRAM):08x}")
    rec_ro = list(rec_a)
    rec_ro[0] = header_word(SOURCE_RO)

    zero_tag = bytes(record.TAG_BYTES)
    write_hex(os.path.join(args.out, "rec_ro.hex"), rec_ro, 32)
    write_hex(os.path.join(args.out, "digest_ro.hex"), rows_of(record.with_tag(rec_ro, zero_tag)), 64)
    write_hex(os.path.join(args.out, "rec_a.hex"), rec_a, 32)
    write_hex(os.path.join(args.out, "rec_b.hex"), rec_b, 32)
    write_hex(os.path.join(args.out, "rec_c.hex"), rec_c, 32)
    write_hex(os.path.join(args.out, "digest_a.hex"), rows_of(record.with_tag(rec_a, zero_tag)), 64)
    write_hex(os.path.join(args.out, "digest_c.hex"), rows_of(record.with_tag(rec_c, zero_tag)), 64)
    write_hex(os.path.join(args.out, "tags.hex"),
              [int.from_bytes(t, "little") for t in (tag_a, tag_bad, tag_new)], 224)
    write_hex(os.path.join(args.out, "store_a.hex"), record.with_tag(rec_a, tag_new), 32)
    write_hex(os.path.join(args.out, "ram_init.hex"),
              [rng.getrandbits(64) for _ in range(RAM_ROWS)], 64)
    print(f"record A header {rec_a[0]:08x}, record B header {rec_b[0]:08x}, RO record header {rec_ro[0]:08x}")
    print(f"wrote records, digest rows, tags and the expected store image to {args.out}")


if __name__ == "__main__":
    main()
