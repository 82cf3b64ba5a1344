#!/usr/bin/env python3
"""Noisy received words for the decoder pair, with the model's two-level decode of each."""
import argparse
import os
import random
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from igp_model import block, gc, rm, sram  # noqa: E402

CODE = gc.CODE
N = CODE.n
TRIALS = CODE.trials
BLOCK_BITS = CODE.block_bits
READOUTS = block.READOUTS
ERROR_RATES = (0.15, 0.22)

# Encoder pacing: blocks are read from the work RAM between feed offers, and the
# rebuild takes one decoded block per lane with a pause per Keccak block
FEED_GAPS = (0, 0, 1, 2, 3, 5, 12)
READ_SPACING = 2
BLOCK_LANES = 17
PERMUTATION_CYCLES = 24

# Bits moved per pulled block, of the 32 in which its linear word differs from another
INDEX_PULL = 18

# Class of every bit of a weakly flipped block, which gives its sign a low reliability
WEAK_CLASS = 1

# Stressed blocks per wanted kind: index pulls, weak sign flips, strong sign flips
STRESS = {
    "level 1 trial 1": (6, 0, 0),
    "level 1 trial 2": (7, 0, 0),
    "level 1 trial 3": (8, 0, 0),
    "level 1 trial 4": (8, 0, 0),
    "level 2 trial 1": (0, 5, 0),
    "level 2 trial 2": (0, 6, 0),
    "level 2 trial 3": (0, 7, 0),
    "level 2 trial 4": (0, 8, 0),
    "fail": (0, 0, 6),
    "wrong": (8, 0, 0),
}


class Device:
    """One enrolled SRAM: its majority response and reliability classes."""

    def __init__(self, seed, error):
        self.p = sram.make_device(seed, error=error)
        self.seed = seed
        self.error = error
        readouts = sram.sample_bits(self.p, READOUTS, seed)
        counts = readouts.sum(axis=0)
        rng = np.random.default_rng([0x71E5, seed])
        ties = rng.integers(0, 2, len(counts))
        self.response = np.where(counts > 8, 1, np.where(counts < 8, 0, ties)).astype(np.uint8)
        self.classes = [block.reliability_class(int(n)) for n in counts]
        self.readout_index = 0

    def errors(self):
        """Error pattern of a fresh power-up against the enrolled response."""
        self.readout_index += 1
        bits = sram.sample_bits(self.p, 1, (self.seed << 16) + self.readout_index)[0]
        return bits ^ self.response


def pack(bits, width=1):
    value = 0
    for k, bit in enumerate(bits):
        value |= int(bit) << (width * k)
    return value


def make_word(device, rng, stress=(0, 0, 0)):
    """Received word y = RM(c) ^ e for a random codeword c, with the expected decode.

    Pulled blocks move part of the way toward another level-1 index. Flipped blocks
    carry the other sign in full, a weak one with every bit in a low class.
    """
    words = [rng.getrandbits(32) for _ in range(CODE.message_words)]
    a, s = CODE.encode_levels(*CODE.split_message(words))
    symbols = gc.pack(a, s)
    sent = CODE.to_bits(symbols)
    classes = list(device.classes)

    pulled, weak, strong = stress
    positions = rng.sample(range(N), pulled + weak + strong)
    for count, j in enumerate(positions):
        part = range(BLOCK_BITS * j, BLOCK_BITS * (j + 1))
        if count < pulled:
            other = rm.encode(((a[j] ^ rng.randrange(1, 1 << CODE.m)) << 1) | s[j], CODE.m)
            differ = [k for k in part if sent[k] != other[k - part.start]]
            chosen = rng.sample(differ, INDEX_PULL)
        else:
            chosen = list(part)
            if count < pulled + weak:
                for k in part:
                    classes[k] = WEAK_CLASS
        for k in chosen:
            sent[k] ^= 1

    errors = device.errors()
    received = [int(b) ^ int(e) for b, e in zip(sent, errors)]
    result = CODE.decode(received, classes)
    level1 = result["level1"]
    level2 = result["level2"]
    if level1["decoded"] is None or level2 is None:
        raise RuntimeError("the level-1 decode failed, which the code never allows")

    # A level with no passing trial keeps the candidate of trial 0, as the sequencer does
    decoded1 = level1["decoded"]
    decoded2 = level2["decoded"] if level2["decoded"] is not None else level2["candidates"][0]
    ys, class_words = [], []
    for b in range(N):
        part = slice(BLOCK_BITS * b, BLOCK_BITS * (b + 1))
        ys.append(pack(received[part]))
        class_words.append(pack(classes[part], 2))
    return {
        "ys": ys,
        "classes": class_words,
        "symbols": [index for index, _ in result["blocks"]],
        "margins": [margin for _, margin in result["blocks"]],
        "bits": result["received2"],
        "reliabilities": [abs(v) for v in result["correlations"]],
        "passed": [int(p) for p in level1["passed"] + level2["passed"]],
        "fail": int(level2["chosen"] is None),
        "decoded": list(decoded1),
        "decoded_bits": [int(x) & 1 for x in decoded2],
        "chosen": (level1["chosen"], level2["chosen"]),
        "wrong": level2["chosen"] is not None and (list(decoded1) != a or list(decoded2) != s),
        "error_rate": device.error,
        "stressed": any(stress),
    }


def pacing(rng):
    """Feed gaps before each offer of both passes and read spacing of the rebuild."""
    gaps = [rng.choice(FEED_GAPS) for _ in range(2 * N)]
    spacing = []
    for lane in range(N):
        wait = READ_SPACING
        if lane and lane % BLOCK_LANES == 0:
            wait += PERMUTATION_CYCLES
        spacing.append(wait)
    return gaps, spacing


def kind(word):
    first1, first2 = word["chosen"]
    if word["fail"]:
        return "fail"
    if word["wrong"]:
        return "wrong"
    if first1:
        return f"level 1 trial {first1}"
    return f"level 2 trial {first2}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=24, help="words per error rate")
    parser.add_argument("--devices", type=int, default=4, help="devices per error rate")
    parser.add_argument("--search", type=int, default=40, help="attempts per stressed kind")
    parser.add_argument("--special", type=int, default=2, help="words kept of each rare kind")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    words = []
    for rate_index, rate in enumerate(ERROR_RATES):
        devices = [Device(args.seed * 1000 + rate_index * 100 + d, rate) for d in range(args.devices)]

        # Take plain words from every device in turn
        plain = [make_word(devices[i % len(devices)], rng) for i in range(args.words)]
        print(f"gen pair: p_b {rate}: {len(plain)} words", flush=True)

        # Stress blocks for the kinds the noise alone never gives
        extra = []
        for target, stress in STRESS.items():
            kept = 0
            for attempt in range(args.search):
                w = make_word(devices[attempt % len(devices)], rng, stress)
                if kind(w) == target:
                    extra.append(w)
                    kept += 1
                    if kept == args.special:
                        break
            print(f"gen pair: p_b {rate}: {kept} words of kind {target} "
                  f"after {attempt + 1} attempts", flush=True)
            if kept == 0:
                sys.exit(f"gen pair: FAIL, no word of kind {target}")
        words.extend(plain + extra)

    for w in words:
        w["gaps"], w["spacing"] = pacing(rng)

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "words.hex")
    with open(path, "w") as handle:
        handle.write(f"{N:x} {len(words):x}\n")
        for w in words:
            tokens = [f"{y:016x}" for y in w["ys"]]
            tokens += [f"{c:032x}" for c in w["classes"]]
            tokens += [f"{s:x}" for s in w["symbols"] + w["bits"]]
            tokens += [f"{m:x}" for m in w["margins"] + w["reliabilities"]]
            tokens += [f"{p:x}" for p in w["passed"]]
            tokens += [f"{w['fail']:x}"]
            tokens += [f"{d:x}" for d in w["decoded"]]
            tokens += [f"{d:x}" for d in w["decoded_bits"]]
            tokens += [f"{g:x}" for g in w["gaps"]]
            tokens += [f"{s:x}" for s in w["spacing"]]
            tokens += [f"{int(round(w['error_rate'] * 100)):x}"]
            handle.write(" ".join(tokens) + "\n")

    histogram = {}
    for w in words:
        label = f"p_b {w['error_rate']} {'stressed ' if w['stressed'] else ''}{kind(w)}"
        histogram[label] = histogram.get(label, 0) + 1
    summary = ", ".join(f"{k}: {v}" for k, v in sorted(histogram.items()))
    print(f"gen pair: {len(words)} words ({summary}), written to {path}")


if __name__ == "__main__":
    main()
