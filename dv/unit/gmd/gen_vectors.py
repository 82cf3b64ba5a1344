#!/usr/bin/env python3
"""Write two-level GMD sequencer vectors with expected values from the Python model."""
import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "rsdec"))

from igp_model import bch, gc, gf, gmd, rs  # noqa: E402
from subcode import near_binary  # noqa: E402

SIZES = {
    # m, poly, n, nsym, trials, erase step, margin bits
    "full": (6, 0x43, 47, 8, 5, 2, 9),
    "small": (4, 0x13, 12, 4, 3, 2, 7),
    "four": (6, 0x43, 47, 8, 4, 2, 9),
}

# Case kinds: run, or abort a first attempt by clear or reset at one of these points
RUN, CLEAR, RESET = range(3)
POINTS = ("level-1 symbols", "level-1 trials", "between the levels", "level-2 symbols",
          "level-2 trials")


class Writer:
    """Collect cases and write them as whitespace separated hex tokens."""

    def __init__(self, args, size):
        self.m, self.poly, self.n, self.nsym, self.trials, self.step, self.margin_bits = size
        self.field = gf.GF(self.m, self.poly)
        self.rng = random.Random(args.seed)
        self.cases = []
        self.firsts = {}

    def decode(self, word, reliabilities, binary):
        return gmd.decode(word, reliabilities, self.field, self.nsym, self.trials, self.step,
                          binary=binary)

    def gaps(self):
        if self.rng.random() < 0.4:
            return [0] * self.n
        return [self.rng.choice((0, 0, 0, 1, 2, 5)) for _ in range(self.n)]

    def add(self, level1, level2, kind=RUN, point=0, abort=0, back_to_back=False):
        """Add one decode of a level-1 and a level-2 word, each a (word, reliabilities) pair."""
        first = self.decode(*level1, binary=False)
        second = self.decode(*level2, binary=True)
        depth = self.step * (self.trials - 1)
        chosen1 = first["decoded"] if first["decoded"] is not None else first["candidates"][0]
        chosen2 = second["decoded"] if second["decoded"] is not None else second["candidates"][0]
        fail = first["decoded"] is None or second["decoded"] is None
        between = 0 if back_to_back else self.rng.choice((0, 1, 3, 17, 60))
        tokens = [kind, point, abort, int(back_to_back), between]
        for word, reliabilities in (level1, level2):
            tokens += list(word) + list(reliabilities) + (
                [0] * self.n if back_to_back else self.gaps())
        tokens += [int(p) for p in first["passed"]] + [int(p) for p in second["passed"]]
        tokens += [int(fail)]
        tokens += chosen1 + [symbol & 1 for symbol in chosen2]
        tokens += first["ranking"][:depth] + second["ranking"][:depth]
        self.cases.append(tokens)
        key = (first["chosen"], second["chosen"])
        self.firsts[key] = self.firsts.get(key, 0) + 1
        return first, second

    def write(self, path):
        with open(path, "w") as handle:
            handle.write(f"{self.m:x} {self.n:x} {self.nsym:x} {self.trials:x} {self.step:x} "
                         f"{len(self.cases):x}\n")
            for tokens in self.cases:
                handle.write(" ".join(f"{t:x}" for t in tokens) + "\n")

    # Word and reliability builders

    def codeword(self):
        msg = [self.rng.randrange(1 << self.m) for _ in range(self.n - self.nsym)]
        return rs.encode(msg, self.field, self.nsym)

    def binary_codeword(self):
        parity = len(bch.generator(self.field, self.nsym)) - 1
        msg = [self.rng.randrange(2) for _ in range(self.n - parity)]
        return bch.encode(msg, self.field, self.nsym)

    def corrupt(self, word, positions):
        out = list(word)
        for p in positions:
            out[p] ^= self.rng.randrange(1, 1 << self.m)
        return out

    def flip(self, word, positions):
        out = list(word)
        for p in positions:
            out[p] ^= 1
        return out

    def reliabilities(self, low=None, top=None):
        """Random values, with the positions in low given the smallest ones in that order."""
        top = top if top is not None else (1 << self.margin_bits) - 1
        floor = (len(low) + 1) * 4 if low else 0
        out = [self.rng.randrange(floor, top + 1) for _ in range(self.n)]
        for rank, p in enumerate(low or []):
            out[p] = rank * 4 + self.rng.randrange(4)
        return out

    # Level words

    def clean1(self):
        return self.codeword(), self.reliabilities()

    def clean2(self):
        return self.binary_codeword(), self.reliabilities()

    def boundary(self, trial, level2):
        """First pass exactly at trial: its 2 trial erasures all carry errors and
        4 - trial further errors give 2 tau + delta = 2T."""
        delta = self.step * trial
        tau = (self.nsym - delta) // 2
        low = self.rng.sample(range(self.n), delta)
        rest = [p for p in range(self.n) if p not in low]
        errors = low + self.rng.sample(rest, tau)
        if level2:
            word = self.flip(self.binary_codeword(), errors)
        else:
            word = self.corrupt(self.codeword(), errors)
        pair = (word, self.reliabilities(low))
        result = self.decode(*pair, binary=level2)
        return pair, result["chosen"] == trial

    def not_binary2(self):
        """A binary word a few bits from an RS codeword that is not binary, those bits
        ranked first. Trial 0 finds no codeword, and every trial with erasures finds
        that codeword, which only the binary check refuses."""
        free = self.rng.sample(range(self.n), 5 if self.n > 20 else 3)
        code = near_binary(self.field, self.n, self.nsym, free, self.rng)
        word = [symbol if j not in free else self.rng.randrange(2) for j, symbol in enumerate(code)]
        pair = (word, self.reliabilities(free))
        result = self.decode(*pair, binary=True)
        details = result["details"]
        ok = not details[0]["codeword"]
        ok = ok and all(d["codeword"] and not d["binary"] for d in details[1:])
        ok = ok and all(c == code for c in result["candidates"][1:])
        return pair, ok

    def random1(self):
        errors = self.rng.sample(range(self.n), self.rng.randrange(self.nsym + 3))
        low = self.rng.sample(errors, min(len(errors), self.rng.randrange(self.nsym + 1)))
        return self.corrupt(self.codeword(), errors), self.reliabilities(low)

    def random2(self):
        errors = self.rng.sample(range(self.n), self.rng.randrange(self.nsym + 3))
        low = self.rng.sample(errors, min(len(errors), self.rng.randrange(self.nsym + 1)))
        return self.flip(self.binary_codeword(), errors), self.reliabilities(low)


def from_response(w, code, flip_rate):
    """Both levels' inputs as the RM decoder would give them for a noisy codeword."""
    rng = w.rng
    words = [rng.randrange(1 << 32) for _ in range(code.message_words)]
    bits = code.to_bits(code.encode(words))
    classes = []
    for k in range(len(bits)):
        if rng.random() < flip_rate:
            bits[k] ^= 1
            classes.append(rng.choice((0, 1, 1, 2)))
        else:
            classes.append(rng.choice((1, 2, 3, 3, 3)))
    result = code.decode(bits, classes)
    level1 = ([u for u, _ in result["blocks"]], [margin for _, margin in result["blocks"]])
    level2 = (result["received2"], [abs(v) for v in result["correlations"]])
    return level1, level2, result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--size", choices=sorted(SIZES), default="full")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=60)
    args = parser.parse_args()

    w = Writer(args, SIZES[args.size])
    n, trials = w.n, w.trials
    rng = w.rng
    top = (1 << w.margin_bits) - 1

    # No errors at either level
    for _ in range(3):
        w.add(w.clean1(), w.clean2())

    # At each level, a first pass exactly at each trial with 2 tau + delta = 2T
    for level2 in (False, True):
        for trial in range(trials):
            while True:
                pair, ok = w.boundary(trial, level2)
                if ok:
                    break
            if level2:
                w.add(w.random1(), pair)
            else:
                w.add(pair, w.clean2() if trial % 2 else w.random2())

    # Level-2 words that fail every trial, each erasure trial on the binary check alone
    for _ in range(4):
        while True:
            pair, ok = w.not_binary2()
            if ok:
                break
        w.add(w.random1(), pair)

    # Level-2 words beyond every trial
    for _ in range(3):
        w.add(w.clean1(), ([rng.randrange(2) for _ in range(n)], w.reliabilities()))

    # Equal and zero reliabilities: the ranking falls back to positions
    for level in (0, 7, top):
        w.add(w.random1()[:1] + ([level] * n,), w.random2()[:1] + ([level] * n,))
    zero = [rng.randrange(2) for _ in range(n)]
    w.add(w.random1(), (w.flip(w.binary_codeword(), [j for j in range(n) if zero[j]][:3]),
                        [0 if zero[j] else rng.randrange(1, top + 1) for j in range(n)]))

    # Clear and reset at each point of the decode
    for point in range(len(POINTS)):
        for kind in (CLEAR, RESET):
            abort = rng.randrange(n) if point in (0, 3) else rng.randrange(1, 300 if n > 20 else 90)
            w.add(w.random1(), w.random2(), kind=kind, point=point, abort=abort)

    # Back-to-back decodes with every symbol in consecutive cycles
    for _ in range(4):
        w.add(w.random1(), w.random2(), back_to_back=True)

    # Noisy responses through the model's own two-level decoder
    code = gc.Code(w.m, w.poly, w.n, w.nsym, w.trials, w.step)
    for index in range(args.random // 3):
        level1, level2, result = from_response(w, code, rng.choice((0.05, 0.12, 0.2)))
        first, second = w.add(level1, level2, back_to_back=index % 5 == 0)
        assert first["decoded"] == result["level1"]["decoded"]
        assert second["decoded"] == result["level2"]["decoded"]

    # Random words
    for index in range(args.random):
        if index % 4 == 0:
            level1 = ([rng.randrange(1 << w.m) for _ in range(n)], w.reliabilities())
        else:
            level1 = w.random1()
        w.add(level1, w.random2(), back_to_back=index % 6 == 0)

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    w.write(path)
    print(f"gen gmd: {len(w.cases)} decodes, written to {path}")
    for (first, second), count in sorted(w.firsts.items(), key=lambda kv: (
            kv[0][0] is None, kv[0][0] or 0, kv[0][1] is None, kv[0][1] or 0)):
        name1 = "none" if first is None else f"trial {first}"
        name2 = "none" if second is None else f"trial {second}"
        print(f"gen gmd: first pass at level 1 {name1}, level 2 {name2}: {count}")


if __name__ == "__main__":
    main()
