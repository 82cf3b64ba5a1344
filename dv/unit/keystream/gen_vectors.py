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
INSTANCE_BITS = INSTANCES * trivium.STATE_BITS

# Deposits of the keystream check: generator state, seeded flag, and what the check of one
# busy cycle must give
CHECK_SEEDED = 1
CHECK_FAULT = 2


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


def step_output(packed_state):
    """Used bits of one step from a packed state of all instances."""
    out = 0
    for i in range(INSTANCES):
        state = (packed_state >> (trivium.STATE_BITS * i)) & ((1 << trivium.STATE_BITS) - 1)
        word, _ = trivium.step_word(state)
        out |= word << (trivium.WORD * i)
    return out & ((1 << OUT_W) - 1)


def check_fault(packed_state, seeded):
    """The keystream check of one busy cycle: no seed, or a step whose used bits are all zero."""
    return (not seeded) or step_output(packed_state) == 0


def instance_bit(instance, k):
    """Packed state with only Trivium bit s_k of one instance set."""
    return 1 << (trivium.STATE_BITS * instance + k - 1)


def check_cases(warm):
    """Deposits for the check: (name, state, seeded). A working state comes from a seed."""
    return [
        ("zero state", 0, True),
        ("working state, seeded flag dropped", warm, False),
        ("zero state, seeded flag dropped", 0, False),
        # s_1 of instance 0 feeds no output tap in the 64 steps of a cycle
        ("only s_1 of instance 0 set", instance_bit(0, 1), True),
        # s_268 of instance 7 reaches only step 20 of that instance, output bit 468, unused
        ("only unused bits of the step set", instance_bit(7, 268), True),
        # s_288 of instance 7 gives step 0 of that instance, output bit 448, used
        ("one used bit set", instance_bit(7, 288), True),
        ("working state", warm, True),
    ]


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

    # A working generator gives no step whose used bits are all zero
    zero_steps = sum(1 for out in outputs_out if out == 0)
    if zero_steps:
        raise AssertionError(f"{zero_steps} working steps with all used bits zero")
    print(f"gen_vectors: none of the {len(outputs_out)} working steps sets the keystream check")

    # Deposits for the keystream check, with the model's output and check of one busy cycle
    cases = check_cases(states_out[2])
    check_params = []
    check_states = []
    check_outputs = []
    for name, state, seeded in cases:
        out = step_output(state)
        fault = check_fault(state, seeded)
        check_params.append((CHECK_SEEDED if seeded else 0) | (CHECK_FAULT if fault else 0))
        check_states.append(state)
        check_outputs.append(out)
        print(f"gen_vectors: check case {name}: used bits {'zero' if out == 0 else 'not zero'}, "
              f"{'seeded' if seeded else 'not seeded'}, {'fault' if fault else 'no fault'}")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "params.hex"), "w") as handle:
        handle.write(f"{len(seeds):08x}\n{STEPS:08x}\n")
    with open(os.path.join(args.out, "seed_words.hex"), "w") as handle:
        handle.write("".join(f"{w:08x}\n" for w in words_out))
    with open(os.path.join(args.out, "states.hex"), "w") as handle:
        handle.write("".join(f"{s:0{INSTANCES * trivium.STATE_BITS // 4}x}\n" for s in states_out))
    with open(os.path.join(args.out, "outputs.hex"), "w") as handle:
        handle.write("".join(f"{o:0{OUT_W // 4}x}\n" for o in outputs_out))
    with open(os.path.join(args.out, "check_params.hex"), "w") as handle:
        handle.write(f"{len(cases):08x}\n")
        handle.write("".join(f"{p:08x}\n" for p in check_params))
    with open(os.path.join(args.out, "check_states.hex"), "w") as handle:
        handle.write("".join(f"{s:0{INSTANCE_BITS // 4}x}\n" for s in check_states))
    with open(os.path.join(args.out, "check_outputs.hex"), "w") as handle:
        handle.write("".join(f"{o:0{OUT_W // 4}x}\n" for o in check_outputs))
    print(f"gen_vectors: wrote {len(seeds)} seeds and {len(outputs_out)} output words to {args.out}")


if __name__ == "__main__":
    main()
