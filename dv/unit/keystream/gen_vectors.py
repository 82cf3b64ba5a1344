#!/usr/bin/env python3
"""Write keystream unit test seeds and expected output words from the Trivium reference."""
import argparse
import os
import random

import trivium

INSTANCES = 8
INSTANCE_W = 3
SEED_WORDS = 6
OUT_W = 464
STEPS = 160


def key_and_base(words):
    """Generator key and IV base from the six seed words in draw order."""
    key = (words[2] & 0xFFFF) << 64 | words[1] << 32 | words[0]
    base = (words[5] & 0x1FFF) << 64 | words[4] << 32 | words[3]
    return key, base


def instance_iv(base, instance):
    return base << INSTANCE_W | instance


def expected(words, steps):
    """Post-warm-up state of every instance and the output after each step."""
    key, base = key_and_base(words)
    states = [trivium.warm_up(key, instance_iv(base, i)) for i in range(INSTANCES)]
    packed_state = sum(state << (trivium.STATE_BITS * i) for i, state in enumerate(states))
    outputs = []
    for _ in range(steps + 1):
        out = 0
        for i in range(INSTANCES):
            word, states[i] = trivium.step_word(states[i])
            out |= word << (trivium.WORD * i)
        outputs.append(out & ((1 << OUT_W) - 1))
    return packed_state, outputs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=8)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Check the two reference forms against each other first
    for _ in range(2):
        trivium.self_check(rng.getrandbits(trivium.KEY_BITS), rng.getrandbits(trivium.IV_BITS))
    print("gen_vectors: serial and 64-step Trivium agree")

    # Seed 0 is all zero words, seed 1 all ones, the rest random
    seeds = [[0] * SEED_WORDS, [0xFFFFFFFF] * SEED_WORDS]
    seeds += [[rng.getrandbits(32) for _ in range(SEED_WORDS)] for _ in range(args.seeds - 2)]
    words_out = []
    states_out = []
    outputs_out = []
    for index, words in enumerate(seeds):
        state, outputs = expected(words, STEPS)
        words_out += words
        states_out.append(state)
        outputs_out += outputs
        print(f"gen_vectors: seed {index}: words {' '.join(f'{w:08x}' for w in words)}, {STEPS} steps")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "params.hex"), "w") as handle:
        handle.write(f"{len(seeds):08x}\n{STEPS:08x}\n")
    with open(os.path.join(args.out, "seed_words.hex"), "w") as handle:
        handle.write("".join(f"{w:08x}\n" for w in words_out))
    with open(os.path.join(args.out, "states.hex"), "w") as handle:
        handle.write("".join(f"{s:0{INSTANCES * trivium.STATE_BITS // 4}x}\n" for s in states_out))
    with open(os.path.join(args.out, "outputs.hex"), "w") as handle:
        handle.write("".join(f"{o:0{OUT_W // 4}x}\n" for o in outputs_out))
    print(f"gen_vectors: wrote {len(seeds)} seeds and {len(outputs_out)} output words to {args.out}")


if __name__ == "__main__":
    main()
