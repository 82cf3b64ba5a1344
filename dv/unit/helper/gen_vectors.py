#!/usr/bin/env python3
"""Write helper-data manager test records and expected values from the Python model."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from igp_model import hashing, record  # noqa: E402

RESPONSE_BITS = 3008
RAM_ROWS = 256
RATE_BYTES = 136

# Header words as the interface gives them, and the words of other code and length
HEADER_SRAM = 0x01280201
HEADER_RO = 0x01281201
HEADER_RELEASE_1 = 0x02180101
HEADER_OLD_CODE = 0x01280101
HEADER_OLD_LENGTH = 0x02180201


def random_record(rng):
    offsets = [rng.getrandbits(1) for _ in range(RESPONSE_BITS)]
    classes = [rng.randrange(4) for _ in range(RESPONSE_BITS)]
    tag = bytes(rng.getrandbits(8) for _ in range(record.TAG_BYTES))
    return record.build(offsets, classes, tag), tag


def digest_rows(words):
    """Rows as the Keccak unit must receive them: the record with the tag bytes zero."""
    return record.words_to_rows(record.with_tag(words, bytes(record.TAG_BYTES)))


def digest_value(words):
    return int.from_bytes(hashing.digest(record.words_to_bytes(words)), "little")


def record_fields(words):
    parsed = record.parse(words)
    return parsed["offsets"], parsed["classes"], parsed["tag"]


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

    # Check the model's record against the interface before using it
    print(f"model record: {record.WORDS} words, {record.ROWS} rows, pad rows {record.PAD_ROWS}")
    if (record.HEADER, record.HEADER_RO) != (HEADER_SRAM, HEADER_RO):
        raise SystemExit(f"model headers {record.HEADER:08x} {record.HEADER_RO:08x} differ from "
                         f"{HEADER_SRAM:08x} {HEADER_RO:08x}")
    if 4 * record.WORDS != 1184 or -(-4 * record.WORDS // RATE_BYTES) != 9:
        raise SystemExit("the record does not fill nine SHA3-256 blocks")

    # Record A is fetched, digested, checked, re-tagged and stored
    rec_a, tag_a = random_record(rng)
    rec_c, _ = random_record(rng)
    tag_new = bytes(rng.getrandbits(8) for _ in range(record.TAG_BYTES))

    # Record B differs from a good one only in the header word
    rec_b, _ = random_record(rng)
    rec_b[0] ^= 1 << rng.randrange(32)

    # Record P is record A with one word of the last pad row set
    rec_p = list(rec_a)
    pad_word = 2 * record.PAD_ROWS[-1] + 1
    rec_p[pad_word] = rng.getrandbits(32) | 1
    if digest_value(rec_p) == digest_value(rec_a):
        raise SystemExit("the pad word does not change the digest")

    # One flipped tag bit, in the last tag row so that no early exit can hide it
    bad = bytearray(tag_a)
    bad[27] ^= 0x40
    tag_bad = bytes(bad)

    # Record A as the RO array would have written it
    rec_ro = record.build(*record_fields(rec_a), source=record.SOURCE_RO)
    if rec_ro[1:] != rec_a[1:] or rec_ro[0] != HEADER_RO:
        raise SystemExit("the RO record differs from record A in more than the header")

    # Headers of another code or length, each in front of record A
    headers = [HEADER_RELEASE_1, HEADER_OLD_CODE, HEADER_OLD_LENGTH]
    for word in headers:
        if record.source_of(word) is not None:
            raise SystemExit(f"model takes header {word:08x}")

    write_hex(os.path.join(args.out, "rec_a.hex"), rec_a, 32)
    write_hex(os.path.join(args.out, "rec_b.hex"), rec_b, 32)
    write_hex(os.path.join(args.out, "rec_c.hex"), rec_c, 32)
    write_hex(os.path.join(args.out, "rec_p.hex"), rec_p, 32)
    write_hex(os.path.join(args.out, "rec_ro.hex"), rec_ro, 32)
    write_hex(os.path.join(args.out, "headers.hex"), headers, 32)
    write_hex(os.path.join(args.out, "lanes_a.hex"), digest_rows(rec_a), 64)
    write_hex(os.path.join(args.out, "lanes_c.hex"), digest_rows(rec_c), 64)
    write_hex(os.path.join(args.out, "lanes_p.hex"), digest_rows(rec_p), 64)
    write_hex(os.path.join(args.out, "lanes_ro.hex"), digest_rows(rec_ro), 64)
    write_hex(os.path.join(args.out, "digests.hex"),
              [digest_value(words) for words in (rec_a, rec_c, rec_p, rec_ro)] +
              [int.from_bytes(hashing.sha3_256(b""), "little")], 256)
    write_hex(os.path.join(args.out, "tags.hex"),
              [int.from_bytes(t, "little") for t in (tag_a, tag_bad, tag_new)], 224)
    write_hex(os.path.join(args.out, "store_a.hex"), record.with_tag(rec_a, tag_new), 32)
    write_hex(os.path.join(args.out, "ram_init.hex"),
              [rng.getrandbits(64) for _ in range(RAM_ROWS)], 64)
    print(f"record A header {rec_a[0]:08x}, record B header {rec_b[0]:08x}, "
          f"RO record header {rec_ro[0]:08x}")
    print(f"record P: word {pad_word} set to {rec_p[pad_word]:08x}")
    print("foreign headers " + " ".join(f"{word:08x}" for word in headers))
    print(f"digest A {hashing.digest(record.words_to_bytes(rec_a)).hex()}")
    print(f"digest P {hashing.digest(record.words_to_bytes(rec_p)).hex()}")
    print(f"wrote records, digest lanes, digests, tags and the expected store image to {args.out}")


if __name__ == "__main__":
    main()
