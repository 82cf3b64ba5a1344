#!/usr/bin/env python3
"""Write RS decoder trial vectors with expected values from the Python model."""
import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, HERE)

from igp_model import bch, gf, rs  # noqa: E402
from subcode import near_binary  # noqa: E402

SIZES = {
    # m, poly, n, nsym, erasure step
    "full": (6, 0x43, 47, 8, 2),
    "small": (4, 0x13, 12, 4, 2),
}

RUN, CLEAR, RESET = 0, 1, 2


class Writer:
    """Collect cases and write them as whitespace separated hex tokens."""

    def __init__(self, field, n, nsym):
        self.field = field
        self.n = n
        self.nsym = nsym
        self.cases = []
        self.names = []
        self.kinds = {}

    def add(self, name, word, erasures, kind=RUN, abort=0, chain=False):
        candidate, passed, detail = rs.decode_trial(word, erasures, self.field, self.nsym)
        assert len(detail["lambda"]) == self.nsym + 1
        outcome = (passed, detail["binary"])
        self.kinds[outcome] = self.kinds.get(outcome, 0) + 1
        tokens = [kind, abort, int(chain), len(erasures)]
        tokens += list(erasures) + [0] * (self.nsym - len(erasures))
        tokens += list(word)
        tokens += detail["syndromes"]
        tokens += detail["lambda"]
        tokens += detail["omega"]
        tokens += candidate
        tokens += [int(passed), int(detail["binary"])]
        self.cases.append(tokens)
        self.names.append((name, passed))
        return passed

    def write(self, path, m):
        with open(path, "w") as handle:
            handle.write(f"{m:x} {self.n:x} {self.nsym:x} {len(self.cases):x}\n")
            for tokens in self.cases:
                handle.write(" ".join(f"{t:x}" for t in tokens) + "\n")


def random_codeword(rng, field, n, nsym):
    msg = [rng.randrange(1 << field.m) for _ in range(n - nsym)]
    return rs.encode(msg, field, nsym)


def corrupt(rng, field, word, positions):
    out = list(word)
    for p in positions:
        out[p] ^= rng.randrange(1, 1 << field.m)
    return out


def binary_codeword(rng, field, n, nsym):
    g = bch.generator(field, nsym)
    return bch.encode([rng.randrange(2) for _ in range(n - len(g) + 1)], field, nsym)


def flip(word, positions):
    out = list(word)
    for p in positions:
        out[p] ^= 1
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--size", choices=sorted(SIZES), default="full")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=200)
    args = parser.parse_args()

    m, poly, n, nsym, step = SIZES[args.size]
    field = gf.GF(m, poly)
    rng = random.Random(args.seed)
    writer = Writer(field, n, nsym)
    deltas = list(range(0, nsym + 1, step))
    parity = list(range(n - nsym, n))

    # Random errors and erasures inside the radius, 2 tau + delta <= nsym, every delta
    for delta in range(nsym + 1):
        for _ in range(4):
            code = random_codeword(rng, field, n, nsym)
            tau = rng.randrange((nsym - delta) // 2 + 1)
            erasures = rng.sample(range(n), delta)
            errors = rng.sample(range(n), tau + rng.randrange(delta + 1))
            errors = [p for p in errors if p in erasures] + [p for p in errors if p not in erasures][:tau]
            ok = writer.add(f"inside delta {delta} tau {tau}", corrupt(rng, field, code, errors), erasures)
            assert ok, "model failed inside the radius"

    # Level-2 words: binary codewords with bit errors inside the radius give binary candidates
    for delta in deltas:
        code = binary_codeword(rng, field, n, nsym)
        tau = (nsym - delta) // 2
        erasures = rng.sample(range(n), delta)
        rest = [p for p in range(n) if p not in erasures]
        word = flip(code, rng.sample(rest, tau) + rng.sample(erasures, delta // 2))
        ok = writer.add(f"binary radius delta {delta}", word, erasures)
        candidate = rs.decode_trial(word, erasures, field, nsym)[0]
        assert ok and candidate == code, "model failed on a binary word"
    for _ in range(24):
        code = binary_codeword(rng, field, n, nsym)
        delta = rng.randrange(nsym + 1)
        tau = rng.randrange((nsym - delta) // 2 + 1)
        erasures = rng.sample(range(n), delta)
        rest = [p for p in range(n) if p not in erasures]
        word = flip(code, rng.sample(rest, tau) + rng.sample(erasures, rng.randrange(delta + 1)))
        ok = writer.add(f"binary inside delta {delta} tau {tau}", word, erasures)
        assert ok, "model failed on a binary word"

    # Codewords that are binary outside a few positions: a binary word with those
    # positions erased, or in error, decodes to a codeword that is not binary
    free_count = 5 if n > 20 else 3
    for delta in list(range(free_count, nsym + 1)) + [nsym, nsym]:
        free = rng.sample(range(n), free_count)
        code = near_binary(field, n, nsym, free, rng)
        assert code is not None, "no codeword is binary outside the chosen positions"
        word = [symbol if j not in free else rng.randrange(2) for j, symbol in enumerate(code)]
        others = [p for p in range(n) if p not in free]
        erasures = free + rng.sample(others, delta - free_count)
        rng.shuffle(erasures)
        candidate, ok, detail = rs.decode_trial(word, erasures, field, nsym)
        assert ok and candidate == code and not detail["binary"]
        writer.add(f"not binary delta {delta}", word, erasures)
    for _ in range(4):
        free = rng.sample(range(n), free_count)
        code = near_binary(field, n, nsym, free, rng)
        erasures = rng.sample(free, rng.randrange(free_count + 1))
        errors = [p for p in free if p not in erasures]
        if 2 * len(errors) + len(erasures) > nsym:
            continue
        word = [symbol if j not in free else rng.randrange(2) for j, symbol in enumerate(code)]
        writer.add("not binary with errors", word, erasures)

    # Binary words beyond the radius
    for delta in deltas:
        code = binary_codeword(rng, field, n, nsym)
        erasures = rng.sample(range(n), delta)
        rest = [p for p in range(n) if p not in erasures]
        writer.add(f"binary beyond delta {delta}", flip(code, rng.sample(rest, (nsym - delta) // 2 + 1)), erasures)
    for _ in range(6):
        word = [rng.randrange(2) for _ in range(n)]
        writer.add("random binary", word, rng.sample(range(n), rng.randrange(nsym + 1)))

    # Clean codewords, with and without erasures
    for delta in deltas:
        word = random_codeword(rng, field, n, nsym)
        writer.add(f"clean delta {delta}", word, rng.sample(range(n), delta))

    # Exactly at the radius: 2 tau + delta = nsym, errors inside and outside the erasures
    for delta in deltas:
        for inside in range(0, min(delta, 3) + 1):
            code = random_codeword(rng, field, n, nsym)
            tau = (nsym - delta) // 2
            erasures = rng.sample(range(n), delta)
            hit = rng.sample(erasures, min(inside, delta))
            rest = [p for p in range(n) if p not in erasures]
            errors = rng.sample(rest, tau)
            word = corrupt(rng, field, code, errors + hit)
            ok = writer.add(f"radius delta {delta} tau {tau} erased errors {len(hit)}", word, erasures)
            assert ok, "model failed inside the radius"

    # Every erasure carries an error
    for delta in deltas[1:]:
        code = random_codeword(rng, field, n, nsym)
        erasures = rng.sample(range(n), delta)
        word = corrupt(rng, field, code, erasures)
        writer.add(f"all erased wrong delta {delta}", word, erasures)

    # Errors in symbol 0, symbol n-1 and the parity
    for errors in ([0], [n - 1], [0, n - 1], parity[: nsym // 2], parity[-(nsym // 2):]):
        code = random_codeword(rng, field, n, nsym)
        writer.add(f"edge errors {errors}", corrupt(rng, field, code, errors), [])
    code = random_codeword(rng, field, n, nsym)
    writer.add("erased edges", corrupt(rng, field, code, [0, n - 1]), [0, n - 1])

    # Beyond the radius: one error too many
    for delta in deltas:
        for _ in range(2):
            code = random_codeword(rng, field, n, nsym)
            tau = (nsym - delta) // 2 + 1
            erasures = rng.sample(range(n), delta)
            rest = [p for p in range(n) if p not in erasures]
            word = corrupt(rng, field, code, rng.sample(rest, min(tau, len(rest))))
            writer.add(f"beyond delta {delta}", word, erasures)

    # Miscorrection: half of a minimum-weight codeword decodes to the other codeword
    generator = rs.generator(field, nsym)
    for shift in (0, n - nsym - 1, rng.randrange(n - nsym)):
        weight_word = [0] * shift + generator + [0] * (n - nsym - 1 - shift)
        support = [j for j, v in enumerate(weight_word) if v]
        code = random_codeword(rng, field, n, nsym)
        keep = rng.sample(support, nsym // 2 + 1)
        word = list(code)
        for j in keep:
            word[j] ^= weight_word[j]
        ok = writer.add(f"miscorrection shift {shift}", word, [])
        assert ok, "model did not miscorrect"

    # Back-to-back trials on one word with growing erasure sets
    code = random_codeword(rng, field, n, nsym)
    word = corrupt(rng, field, code, rng.sample(range(n), nsym // 2 + 1))
    ranking = rng.sample(range(n), nsym)
    for index, delta in enumerate(deltas):
        writer.add(f"chained delta {delta}", word, ranking[:delta], chain=index > 0)

    # Clear and reset in the middle of a trial
    code = random_codeword(rng, field, n, nsym)
    word = corrupt(rng, field, code, rng.sample(range(n), 2))
    writer.add("clear mid trial", word, rng.sample(range(n), step), kind=CLEAR, abort=17)
    writer.add("clear late", word, [], kind=CLEAR, abort=n + 20)
    writer.add("reset mid trial", word, rng.sample(range(n), step), kind=RESET, abort=40)

    # Random words and random erasure counts
    for _ in range(args.random):
        if rng.random() < 0.5:
            word = [rng.randrange(1 << m) for _ in range(n)]
        else:
            code = random_codeword(rng, field, n, nsym)
            word = corrupt(rng, field, code, rng.sample(range(n), rng.randrange(nsym + 2)))
        delta = rng.randrange(nsym + 1)
        writer.add("random", word, rng.sample(range(n), delta))

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    writer.write(path, m)
    passing = sum(1 for _, ok in writer.names if ok)
    print(f"gen rsdec: {len(writer.cases)} cases, {passing} passing, written to {path}")
    for (ok, binary), count in sorted(writer.kinds.items()):
        print(f"gen rsdec: {count} cases with recheck {'zero' if ok else 'not zero'} and "
              f"{'a binary' if binary else 'a non-binary'} candidate")


if __name__ == "__main__":
    main()
