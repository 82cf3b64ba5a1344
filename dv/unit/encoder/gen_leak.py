#!/usr/bin/env python3
"""Write the rebuild runs of the encoder's lane leakage test from the Python model."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from igp_model import gc, record, rm  # noqa: E402
from igp_model.stats import FAMILY_ERROR, threshold  # noqa: E402

CODE = gc.CODE
BLOCKS = CODE.n
LANES = BLOCKS
BITS = CODE.block_bits
REGISTERS = 2

GROUP_FIXED = 0
GROUP_RANDOM = 1


def bits_to_int(bits):
    return sum(bit << k for k, bit in enumerate(bits))


def write_hex(path, values, width):
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        handle.writelines(f"{value:0{digits}x}\n" for value in values)


def enrolled_device(rng):
    """Response, secret codeword and record rows of one enrolled device."""
    secret = CODE.encode([rng.getrandbits(32) for _ in range(CODE.message_words)])
    response = [rng.getrandbits(1) for _ in range(CODE.bits)]
    offsets = [r ^ c for r, c in zip(response, CODE.to_bits(secret))]
    classes = [rng.randrange(4) for _ in range(CODE.bits)]
    tag = bytes(rng.getrandbits(8) for _ in range(28))
    words = record.build(offsets, classes, tag)
    rows = [words[2 * i] | (words[2 * i + 1] << 32) for i in range(record.ROWS)]
    return {"response": response, "secret": secret, "offsets": offsets, "rows": rows}


def rebuild_run(rng, device):
    """One reconstruct's rebuild: a fresh mask codeword over the device's record."""
    entropy = [rng.getrandbits(32) for _ in range(CODE.message_words)]
    mask = CODE.encode(entropy)
    decoded = [s ^ m for s, m in zip(device["secret"], mask)]

    # Lane A = RM(d) + h, lane B = RM(c_m), so A + B is the response lane of the block
    lane_a = []
    lane_b = []
    for b in range(BLOCKS):
        part = slice(BITS * b, BITS * (b + 1))
        lane_a.append(bits_to_int([d ^ h for d, h in zip(rm.encode(decoded[b]),
                                                          device["offsets"][part])]))
        lane_b.append(bits_to_int(rm.encode(mask[b])))
        assert lane_a[b] ^ lane_b[b] == bits_to_int(device["response"][part])
    return {"ent": entropy, "dec": decoded, "rows": device["rows"], "lane_a": lane_a,
            "lane_b": lane_b}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=300, help="runs in each group")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Groups in a random order, the fixed group on one device
    groups = [GROUP_FIXED] * args.runs + [GROUP_RANDOM] * args.runs
    rng.shuffle(groups)
    fixed = enrolled_device(rng)
    runs = []
    for index, group in enumerate(groups):
        device = fixed if group == GROUP_FIXED else enrolled_device(rng)
        runs.append(rebuild_run(rng, device))
        if index % 100 == 99:
            print(f"gen: {index + 1} of {len(groups)} runs")

    write_hex(os.path.join(args.out, "leak_group.hex"), groups, 4)
    for name, width in (("ent", 32), ("dec", 8), ("rows", 64), ("lane_a", 64), ("lane_b", 64)):
        write_hex(os.path.join(args.out, f"leak_{name}.hex"),
                  [value for run in runs for value in run[name]], width)

    tests = REGISTERS * LANES
    bound = threshold(tests, args.runs - 1)
    with open(os.path.join(args.out, "leak.txt"), "w") as handle:
        handle.write(f"{len(groups)} {bound:.6f}\n")
    print(f"gen: {args.runs} runs a group, {tests} tests, |t| bound {bound:.3f} "
          f"(two-sided, family-wise {FAMILY_ERROR}, {args.runs - 1} degrees of freedom)")


if __name__ == "__main__":
    main()
