#!/usr/bin/env python3
"""Noisy received words for the decoder pair, with the model's decode of each."""
import argparse
import os
import random
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from igp_model import block, gmd, rm, rs, sram  # noqa: E402

N = block.N
NSYM = block.NSYM
SYMBOL_BITS = block.SYMBOL_BITS
READOUTS = block.READOUTS
ERROR_RATES = (0.15, 0.22)

# Encoder pacing: words are read from the work RAM between feed offers, and the
# re-encode takes one decoded symbol per two lanes with a pause per Keccak block
FEED_GAPS = (0, 0, 1, 2, 3, 5, 12)
READ_SPACING = 2
BLOCK_LANES = 17
PERMUTATION_CYCLES = 24

# Pulled and replaced symbols per wanted kind
STRESS = {
    "trial 1": (7, 0),
    "trial 2": (9, 0),
    "trial 3": (11, 0),
    "wrong": (0, 9),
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


def make_word(device, rng, pulled=(), replaced=()):
    """Received word y = RM(w) ^ e for a random codeword w, with the expected decode.

    Symbols in pulled take 36 of the 64 bits in which RM(w_j) differs from the code
    word of another symbol, so they decode wrongly or rightly with a small margin.
    Symbols in replaced carry the other code word in full.
    """
    message = [rng.randrange(256) for _ in range(N - NSYM)]
    codeword = rs.encode(message, block.FIELD, NSYM)
    sent = block.rm_bits(codeword)
    for j in list(pulled) + list(replaced):
        other = rm.encode(codeword[j] ^ rng.randrange(2, 256))
        part = range(SYMBOL_BITS * j, SYMBOL_BITS * (j + 1))
        differ = [k for k in part if sent[k] != other[k - part.start]]
        chosen = rng.sample(differ, 36) if j in pulled else differ
        for k in chosen:
            sent[k] ^= 1
    errors = device.errors()
    received = [int(b) ^ int(e) for b, e in zip(sent, errors)]

    symbols, margins, ys, classes = [], [], [], []
    for j in range(N):
        part = slice(SYMBOL_BITS * j, SYMBOL_BITS * (j + 1))
        symbol, margin, _ = rm.decode(received[part], device.classes[part], 7, block.WEIGHTS)
        symbols.append(symbol)
        margins.append(margin)
        ys.append(pack(received[part]))
        classes.append(pack(device.classes[part], 2))

    result = gmd.decode(symbols, margins, block.FIELD, NSYM)
    decoded = result["decoded"] if result["decoded"] is not None else result["candidates"][0]
    return {
        "codeword": codeword,
        "ys": ys,
        "classes": classes,
        "symbols": symbols,
        "margins": margins,
        "passed": [int(p) for p in result["passed"]],
        "fail": int(result["chosen"] is None),
        "chosen": result["chosen"],
        "decoded": decoded,
        "wrong": result["chosen"] is not None and decoded != codeword,
        "symbol_errors": sum(s != c for s, c in zip(symbols, codeword)),
        "error_rate": device.error,
        "stressed": bool(pulled or replaced),
    }


def pacing(rng):
    """Feed gaps before each offer and read spacing of the re-encode."""
    gaps = [rng.choice(FEED_GAPS) for _ in range(N)]
    spacing = []
    lanes = 0
    for _ in range(N):
        wait = READ_SPACING
        if lanes and lanes % BLOCK_LANES in (0, 1):
            wait += PERMUTATION_CYCLES
        spacing.append(wait)
        lanes += 2
    return gaps, spacing


def kind(word):
    if word["fail"]:
        return "fail"
    if word["wrong"]:
        return "wrong"
    return f"trial {word['chosen']}"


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
        print(f"gen pair: p_b {rate}: {len(plain)} words, "
              f"symbol errors up to {max(w['symbol_errors'] for w in plain)}", flush=True)

        # Pull symbols toward other code words for the kinds the noise alone never gives
        extra = []
        for target, (pulled, replaced) in STRESS.items():
            kept = 0
            for attempt in range(args.search):
                positions = rng.sample(range(N), pulled + replaced)
                w = make_word(devices[attempt % len(devices)], rng,
                              positions[:pulled], positions[pulled:])
                if kind(w) == target:
                    extra.append(w)
                    kept += 1
                    if kept == args.special:
                        break
            print(f"gen pair: p_b {rate}: {kept} words of kind {target} "
                  f"after {attempt + 1} attempts", flush=True)
        words.extend(plain + extra)

    # Pacing of every word
    for w in words:
        w["gaps"], w["spacing"] = pacing(rng)

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "words.hex")
    with open(path, "w") as handle:
        handle.write(f"{N:x} {len(words):x}\n")
        for w in words:
            tokens = [f"{y:032x}" for y in w["ys"]]
            tokens += [f"{c:064x}" for c in w["classes"]]
            tokens += [f"{s:x}" for s in w["symbols"]]
            tokens += [f"{m:x}" for m in w["margins"]]
            tokens += [f"{p:x}" for p in w["passed"]]
            tokens += [f"{w['fail']:x}"]
            tokens += [f"{d:x}" for d in w["decoded"]]
            tokens += [f"{g:x}" for g in w["gaps"]]
            tokens += [f"{s:x}" for s in w["spacing"]]
            tokens += [f"{int(w['error_rate'] * 100):x}"]
            handle.write(" ".join(tokens) + "\n")

    histogram = {}
    for w in words:
        label = f"p_b {w['error_rate']} {'stressed ' if w['stressed'] else ''}{kind(w)}"
        histogram[label] = histogram.get(label, 0) + 1
    summary = ", ".join(f"{k}: {v}" for k, v in sorted(histogram.items()))
    print(f"gen pair: {len(words)} words ({summary}), written to {path}")


if __name__ == "__main__":
    main()
