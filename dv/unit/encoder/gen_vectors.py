#!/usr/bin/env python3
"""Write encoder unit test inputs and expected values from the Python model."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from igp_model import bch, gc, record, rm  # noqa: E402

CODE = gc.CODE
CASES = 4
BLOCKS = CODE.n
PASSES = 2
BITS = CODE.block_bits
WORDS = CODE.message_words
RAM_ROWS = 256
SHARE_A_ROW0 = 148
SHARE_B_ROW0 = 195
RESPONSE_BITS = CODE.bits
LEVEL2_GENERATOR = 0x1DB2777


def bits_to_int(bits):
    return sum(bit << k for k, bit in enumerate(bits))


def write_hex(path, values, width):
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def message_words(rng, index):
    """Random words, all zeros or all ones, the last also setting the unused bits."""
    if index == 1:
        return [0] * WORDS
    if index == 2:
        return [0xFFFFFFFF] * WORDS
    return [rng.getrandbits(32) for _ in range(WORDS)]


def make_case(rng, index):
    # Mask codeword of the nine drawn words, both levels from the model
    entropy = message_words(rng, index)
    symbols, bits = CODE.split_message(entropy)
    level1, level2 = CODE.encode_levels(symbols, bits)
    mask = gc.pack(level1, level2)
    assert mask == CODE.encode(entropy)

    # Enrolled codeword, response and record
    secret = CODE.encode([rng.getrandbits(32) for _ in range(WORDS)])
    response = [rng.getrandbits(1) for _ in range(RESPONSE_BITS)]
    offsets = [r ^ c for r, c in zip(response, CODE.to_bits(secret))]
    classes = [rng.randrange(4) for _ in range(RESPONSE_BITS)]
    tag = bytes(rng.getrandbits(8) for _ in range(28))
    words = record.build(offsets, classes, tag)

    # Noisy readout split into two shares, two PUF words per row
    noisy = [bit ^ (1 if rng.random() < 0.05 else 0) for bit in response]
    share_b = [rng.getrandbits(1) for _ in range(RESPONSE_BITS)]
    share_a = [n ^ b for n, b in zip(noisy, share_b)]

    ram = [rng.getrandbits(64) for _ in range(RAM_ROWS)]
    for row in range(record.ROWS):
        ram[row] = words[2 * row] | (words[2 * row + 1] << 32)
    for b in range(BLOCKS):
        part = slice(BITS * b, BITS * (b + 1))
        ram[SHARE_A_ROW0 + b] = bits_to_int(share_a[part])
        ram[SHARE_B_ROW0 + b] = bits_to_int(share_b[part])

    # Feed of both passes: y = r' + h + RM(c_m) and the classes of each block
    feed_y = []
    feed_cls = []
    feed_index = []
    for level in range(PASSES):
        for b in range(BLOCKS):
            part = slice(BITS * b, BITS * (b + 1))
            y = [n ^ h ^ m for n, h, m in zip(noisy[part], offsets[part], rm.encode(mask[b]))]
            feed_y.append(bits_to_int(y))
            feed_cls.append(sum(c << (2 * k) for k, c in enumerate(classes[part])))
            feed_index.append(BLOCKS * level + b)

    # Rebuild from the right decoded word or from any pair of words
    decoded = [s ^ m for s, m in zip(secret, mask)]
    if index >= 2:
        decoded = [rng.getrandbits(7) for _ in range(BLOCKS)]
    lane_a = []
    lane_b = []
    for b in range(BLOCKS):
        part = slice(BITS * b, BITS * (b + 1))
        lane_a.append(bits_to_int([d ^ h for d, h in zip(rm.encode(decoded[b]), offsets[part])]))
        lane_b.append(bits_to_int(rm.encode(mask[b])))
        if index < 2:
            assert lane_a[b] ^ lane_b[b] == bits_to_int(response[part])

    return {
        "ent": entropy, "ram": ram, "cw": mask, "cwbits": [bits_to_int(rm.encode(s)) for s in mask],
        "dec": decoded, "y": feed_y, "cls": feed_cls, "index": feed_index, "lane_a": lane_a,
        "lane_b": lane_b, "level1": level1, "level2": level2,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # The model's level-2 generator is the one the specification gives
    generator = bch.to_int(bch.generator(CODE.field, CODE.nsym))
    if generator != LEVEL2_GENERATOR:
        sys.exit(f"gen: level-2 generator {generator:#x}, expected {LEVEL2_GENERATOR:#x}")

    cases = [make_case(rng, index) for index in range(CASES)]
    widths = {"ent": 32, "ram": 64, "cw": 8, "cwbits": 64, "dec": 8, "y": 64, "cls": 128,
              "index": 8, "lane_a": 64, "lane_b": 64}
    for name, width in widths.items():
        values = [value for case in cases for value in case[name]]
        write_hex(os.path.join(args.out, f"{name}.hex"), values, width)
    for index, case in enumerate(cases):
        parity2 = "".join(str(bit) for bit in case["level2"][CODE.k2:])
        print(f"gen: case {index}: level-1 parity {case['level1'][CODE.k1:]}, "
              f"level-2 parity {parity2}")
    print(f"gen: wrote {CASES} cases to {args.out}")


if __name__ == "__main__":
    main()
