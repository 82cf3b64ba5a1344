#!/usr/bin/env python3
"""RM soft decoder vectors for both levels from the Python model."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from igp_model import rm  # noqa: E402

EVENT_NONE = 0
EVENT_CLEAR = 1
EVENT_RESET = 2

# Blocks of a whole decode, as the feed sends them at each level
BLOCKS = 47


def pack_y(bits):
    return sum(bit << k for k, bit in enumerate(bits))


def pack_classes(classes):
    return sum(cls << (2 * k) for k, cls in enumerate(classes))


def block(rng, m, symbol, bit):
    return rm.encode((symbol << 1) | bit, m)


# Level-1 cases: y bits and classes

def random_case(rng, m):
    n = 1 << m
    return [rng.randrange(2) for _ in range(n)], [rng.randrange(4) for _ in range(n)]


def noisy_block(rng, m):
    n = 1 << m
    bits = block(rng, m, rng.randrange(n), rng.randrange(2))
    classes = [rng.choice((2, 3, 3, 3)) for _ in range(n)]
    for k in rng.sample(range(n), rng.randrange(n // 8 + 1)):
        bits[k] ^= 1
        classes[k] = rng.choice((0, 1, 1, 2))
    return bits, classes


def zero_weights(rng, m):
    n = 1 << m
    return [rng.randrange(2) for _ in range(n)], [0] * n


def full_weights(rng, m):
    n = 1 << m
    if rng.randrange(2):
        bits = block(rng, m, rng.randrange(n), rng.randrange(2))
    else:
        bits = [rng.randrange(2) for _ in range(n)]
    return bits, [3] * n


def two_peak_tie(rng, m):
    """Half the sum of two signed codewords: F(a) and F(b) have equal magnitude."""
    n = 1 << m
    first, second = rng.sample(range(n), 2)
    sign_a = rng.choice((1, -1))
    sign_b = rng.choice((1, -1))
    weight_class = rng.choice((1, 2, 3))
    bits, classes = [], []
    for k in range(n):
        value = sign_a * (1 - 2 * rm.parity(first & k)) + sign_b * (1 - 2 * rm.parity(second & k))
        if value == 0:
            bits.append(rng.randrange(2))
            classes.append(0)
        else:
            bits.append(0 if value > 0 else 1)
            classes.append(weight_class)
    return bits, classes


def sparse_tie(rng, m):
    """A few light bits, so many spectrum values share the top magnitude."""
    n = 1 << m
    bits = [rng.randrange(2) for _ in range(n)]
    classes = [0] * n
    for k in rng.sample(range(n), rng.randrange(1, 5)):
        classes[k] = rng.choice((1, 1, 2, 3))
    return bits, classes


LEVEL1 = {
    "random": random_case,
    "block": noisy_block,
    "zero": zero_weights,
    "full": full_weights,
    "tie": two_peak_tie,
    "sparse": sparse_tie,
}


# Level-2 cases: y bits, classes and the level-1 symbol

def corr_random(rng, m):
    bits, classes = random_case(rng, m)
    return bits, classes, rng.randrange(1 << m)


def corr_block(rng, m):
    """A noisy block correlated with its own symbol, or now and then with another one."""
    n = 1 << m
    symbol = rng.randrange(n)
    bits, classes = noisy_block_of(rng, m, symbol, rng.randrange(2))
    return bits, classes, symbol if rng.random() < 0.8 else rng.randrange(n)


def noisy_block_of(rng, m, symbol, bit):
    n = 1 << m
    bits = block(rng, m, symbol, bit)
    classes = [rng.choice((1, 2, 3, 3)) for _ in range(n)]
    for k in rng.sample(range(n), rng.randrange(n // 3)):
        bits[k] ^= 1
        classes[k] = rng.choice((0, 1, 2, 3))
    return bits, classes


def corr_full(rng, m):
    """Every bit at the top weight and on the word: the correlation is +-7 x 2^m."""
    n = 1 << m
    symbol = rng.randrange(n)
    return block(rng, m, symbol, rng.randrange(2)), [3] * n, symbol


def corr_zero_weight(rng, m):
    n = 1 << m
    return [rng.randrange(2) for _ in range(n)], [0] * n, rng.randrange(n)


def corr_balanced(rng, m):
    """A word of another symbol with equal weights: the correlation is exactly zero."""
    n = 1 << m
    symbol, other = rng.sample(range(n), 2)
    weight_class = rng.choice((1, 2, 3))
    return block(rng, m, other, rng.randrange(2)), [weight_class] * n, symbol


def corr_near_zero(rng, m):
    """A balanced word with one bit moved, so the correlation is a small value of either sign."""
    bits, classes, symbol = corr_balanced(rng, m)
    k = rng.randrange(len(bits))
    bits[k] ^= 1
    classes[k] = rng.choice((1, 2, 3))
    return bits, classes, symbol


LEVEL2 = {
    "corr_random": corr_random,
    "corr_block": corr_block,
    "corr_full": corr_full,
    "corr_zero": corr_zero_weight,
    "corr_balanced": corr_balanced,
    "corr_near_zero": corr_near_zero,
}


def level1_plan(rng, count):
    pool = ["random"] * 3 + ["block"] * 3 + ["tie"] * 2 + ["sparse"] * 2 + ["zero", "full"]
    return [pool[rng.randrange(len(pool))] for _ in range(count)]


def level2_plan(rng, count):
    pool = ["corr_random"] * 3 + ["corr_block"] * 4 + ["corr_balanced", "corr_near_zero",
                                                       "corr_full", "corr_zero"]
    return [pool[rng.randrange(len(pool))] for _ in range(count)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--m", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--passes", type=int, default=20)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    m = args.m
    n = 1 << m
    symbol_cycles = m * n // 16

    # Two whole decodes back to back first, then passes of random length with gaps,
    # clears and resets
    passes = []
    for _ in range(2):
        passes.append((0, ["zero", "full", "tie", "tie", "sparse"] + level1_plan(rng, BLOCKS - 5), True))
        passes.append((1, ["corr_zero", "corr_full", "corr_balanced"] + level2_plan(rng, BLOCKS - 3), True))
    for index in range(args.passes):
        level = rng.randrange(2)
        count = rng.randrange(1, BLOCKS + 1)
        plan = level1_plan(rng, count) if level == 0 else level2_plan(rng, count)
        passes.append((level, plan, False))

    lines = []
    counts = {}
    ties = 0
    zeros = 0
    extremes = 0
    for pass_index, (level, plan, steady) in enumerate(passes):
        events_allowed = pass_index >= 4
        for name in plan:
            if level == 0:
                bits, classes = LEVEL1[name](rng, m)
                symbol_in = rng.randrange(n)
                index, margin, _ = rm.decode(bits, classes, m)
                if name == "tie":
                    assert margin == 0, "constructed tie has a margin"
                if name == "zero":
                    assert index == 0 and margin == 0
                expected_sym, expected_margin = index, margin
                ties += margin == 0
            else:
                bits, classes, symbol_in = LEVEL2[name](rng, m)
                correlation = rm.correlate(bits, classes, symbol_in, m)
                if name == "corr_full":
                    assert abs(correlation) == 7 * n
                if name in ("corr_balanced", "corr_zero"):
                    assert correlation == 0
                expected_sym, expected_margin = rm.sign_bit(correlation), abs(correlation)
                zeros += correlation == 0
                extremes += abs(correlation) == 7 * n
            counts[name] = counts.get(name, 0) + 1

            gap = 0
            event = EVENT_NONE
            delay = 0
            if not steady:
                gap = rng.choice((0, 0, 1, 2, rng.randrange(symbol_cycles), rng.randrange(3 * symbol_cycles)))
                draw = rng.random()
                if events_allowed and draw < 0.06:
                    event = EVENT_CLEAR
                    delay = rng.randrange(3 * symbol_cycles)
                elif events_allowed and draw < 0.09:
                    event = EVENT_RESET
                    delay = rng.randrange(3 * symbol_cycles)
            # Idle cycles, event, event delay, level, y, classes, symbol in, symbol out, margin
            lines.append("%x %x %x %x %x %x %x %x %x" % (
                gap, event, delay, level, pack_y(bits), pack_classes(classes), symbol_in,
                expected_sym, expected_margin))

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen_vectors: M=%d, %d blocks in %d passes, %d level-1 ties, %d zero and %d extreme "
          "correlations" % (m, len(lines), len(passes), ties, zeros, extremes))
    print("gen_vectors: cases %s" % counts)
    print("gen_vectors: wrote %s" % path)


if __name__ == "__main__":
    main()
