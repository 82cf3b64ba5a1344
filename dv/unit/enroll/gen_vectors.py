#!/usr/bin/env python3
"""Write enroll-path unit test inputs and expected values from the Python model."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from igp_model import block, record, rm, ro, sram  # noqa: E402
from igp_model.health import HW_MAX, HW_MIN, STUCK_MAX, health  # noqa: E402

READOUTS = 16
WORDS = block.PUF_WORDS
BLOCKS = block.N
RECORD_FIRST_ROW = record.BLOCK_ROW0
RECORD_ROWS = record.ROWS
MSG_WORDS = block.MSG_WORDS
SEED_WORDS = block.SEED_WORDS
KS_SEED_WORDS = block.KS_SEED_WORDS
RAM_ROWS = 256
LANE_BITS = 64
RO_GATE = 10
RO_DEAD_GROUP = 57
RO_DEAD_PAIR = 13

# Unit status codes of the PUF sequencer
UNIT_OK = 0b0101
UNIT_HEALTH = 0b0110


def bits_to_int(bits):
    return sum(bit << k for k, bit in enumerate(bits))


def write_hex(path, values, digits):
    with open(path, "w") as out:
        for value in values:
            out.write(f"{value:0{digits}x}\n")


def sram_vectors(args):
    rng = random.Random(args.seed)

    # Device and its sixteen readouts
    print(f"gen: device seed {args.seed}, {READOUTS} readouts")
    device = sram.make_device(args.seed)
    readouts = sram.readouts(device, READOUTS + 1, args.seed)
    entropy = [rng.getrandbits(32) for _ in range(MSG_WORDS + SEED_WORDS + WORDS)]

    # Enroll in the model. The keystream generator draws its seed between the mask
    # seed and the tie words, so the engine never sees it and its values change nothing
    drawn = MSG_WORDS + SEED_WORDS
    result = block.enroll(readouts[:READOUTS],
                          entropy[:drawn] + [0] * KS_SEED_WORDS + entropy[drawn:])
    if result["status"] != "OK":
        sys.exit(f"gen: model enroll failed with {result['status']}")
    ties = sum(1 for n in result["counts"] if n == 8)
    print(f"gen: model enroll OK, {ties} tied bits, {result['entropy_used']} entropy words")

    # Record rows of the blocks and the pad rows
    rows = record.words_to_rows(result["record"])

    # Response lanes and the RM(1,6) word of every block
    response = int.from_bytes(result["response"], "little")
    lanes = [(response >> (LANE_BITS * i)) & ((1 << LANE_BITS) - 1) for i in range(BLOCKS)]
    cw_rows = [bits_to_int(rm.encode(s)) for s in result["codeword"]]

    # Store-mode readout and the health cases, with the model's verdict
    store = readouts[READOUTS]
    constant = [0x5A5AA5A5] * WORDS
    sparse = [1 << (w % 32) for w in range(WORDS)]
    cases = [("store", store), ("constant", constant), ("sparse", sparse)]
    verdicts = []
    for name, readout in cases:
        passed, ones, stuck = health(readout)
        print(f"gen: {name} readout: ones {ones}, stuck {stuck}, passed {passed}")
        verdicts.append(UNIT_OK if passed else UNIT_HEALTH)

    write_hex(os.path.join(args.out, "readouts.hex"),
              [w for r in readouts[:READOUTS] for w in r] + [w for _, r in cases for w in r], 8)
    write_hex(os.path.join(args.out, "entropy.hex"), entropy[MSG_WORDS:], 8)
    write_hex(os.path.join(args.out, "cw.hex"), cw_rows, 16)
    write_hex(os.path.join(args.out, "record.hex"), rows[RECORD_FIRST_ROW:], 16)
    write_hex(os.path.join(args.out, "lanes.hex"), lanes, 16)
    write_hex(os.path.join(args.out, "status.hex"), verdicts, 2)
    write_hex(os.path.join(args.out, "limits.hex"), [HW_MIN, HW_MAX, STUCK_MAX], 4)
    seq_ro_vectors(args)
    print(f"gen: wrote vectors to {args.out}")


def seq_ro_vectors(args):
    """RO reconstruct readouts through the sequencer: a sound array and one dead oscillator."""
    device = ro.make_device(args.seed)
    dead = ro.with_dead(device, [ro.oscillator(RO_DEAD_GROUP, RO_DEAD_PAIR, 0)])
    config = dict(ro.DEFAULTS, gate=RO_GATE)
    state = (args.seed << 32) | 0x5EED
    counts, words, verdicts = [], [], []
    for name, array in (("sound", device), ("dead", dead)):
        readout, state = ro.reconstruct_counts(array, ro.sigma_fixed(), state, gate=RO_GATE)
        outcome = ro.reconstruct_front_end(readout, config)
        print(f"gen: RO {name} readout: window {outcome['window']}, ones {outcome['ones']}, "
              f"stuck {outcome['stuck']}, passed {outcome['passed']}")
        a, b = ro.pairs(readout)
        counts.extend(int(b[g][p]) << 16 | int(a[g][p])
                      for g in range(ro.GROUPS) for p in range(ro.PAIRS))
        words.extend(outcome["words"])
        verdicts.append(UNIT_OK if outcome["passed"] else UNIT_HEALTH)
    if verdicts != [UNIT_OK, UNIT_HEALTH]:
        sys.exit(f"gen: RO readout verdicts {verdicts}, expected one pass and one fail")

    write_hex(os.path.join(args.out, "seq_ro_counts.hex"), counts, 8)
    write_hex(os.path.join(args.out, "seq_ro_words.hex"), words, 8)
    write_hex(os.path.join(args.out, "seq_ro_status.hex"), verdicts, 2)


def block_rows(words):
    """Rows 4 to 147 of a record: the rows of every block and the pad rows."""
    return record.words_to_rows(words)[RECORD_FIRST_ROW:]


def ro_vectors(args):
    rng = random.Random(args.seed)

    # Majority words and classes as the RO front end hands them on, and the shares
    # the common part splits them into
    print(f"gen: RO enroll, seed {args.seed}, {WORDS} words")
    words = [rng.getrandbits(32) for _ in range(WORDS)]
    shares = [rng.getrandbits(32) for _ in range(WORDS)]
    classes = [rng.randrange(4) for _ in range(32 * WORDS)]
    class_words = [sum(classes[32 * w + i] << (2 * i) for i in range(32)) for w in range(WORDS)]
    response = block.words_to_bits(words)
    print(f"gen: {sum(response)} ones, {classes.count(0)} class-0 bits")

    # Random codeword from a message of nine entropy words
    message = [rng.getrandbits(32) for _ in range(MSG_WORDS)]
    codeword = block.encode(message)
    cw_bits = block.rm_bits(codeword)
    cw_rows = [bits_to_int(rm.encode(s)) for s in codeword]

    # Work RAM contents before the enroll, to show which rows it writes
    fill = [rng.getrandbits(64) for _ in range(RAM_ROWS)]

    # Record rows after the accumulate pass (r in the offset rows, the pad rows not yet
    # written) and after the majority pass (r XOR RM(c), the pad rows zero)
    accum_rows = block_rows(record.build(response, classes))
    for row in record.PAD_ROWS:
        accum_rows[row - RECORD_FIRST_ROW] = fill[row]
    offsets = [r ^ c for r, c in zip(response, cw_bits)]
    record_rows = block_rows(record.build(offsets, classes))

    # Response lanes in bit order
    response_int = bits_to_int(response)
    lanes = [(response_int >> (LANE_BITS * i)) & ((1 << LANE_BITS) - 1) for i in range(BLOCKS)]

    write_hex(os.path.join(args.out, "ro_words.hex"), words, 8)
    write_hex(os.path.join(args.out, "ro_shares.hex"), shares, 8)
    write_hex(os.path.join(args.out, "ro_classes.hex"), class_words, 16)
    write_hex(os.path.join(args.out, "cw.hex"), cw_rows, 16)
    write_hex(os.path.join(args.out, "ro_accum.hex"), accum_rows, 16)
    write_hex(os.path.join(args.out, "record.hex"), record_rows, 16)
    write_hex(os.path.join(args.out, "lanes.hex"), lanes, 16)
    write_hex(os.path.join(args.out, "fill.hex"), fill, 16)
    print(f"gen: wrote RO vectors to {args.out}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ro", action="store_true", help="vectors of the RO mode test")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.ro:
        ro_vectors(args)
    else:
        sram_vectors(args)


if __name__ == "__main__":
    main()
