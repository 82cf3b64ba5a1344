"""Cases of the decoder pair, window check and unit status flip tests."""

from igp_model import vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE

# Registers of the pair that the testbench flips, numbered as in igp_pair_test.svh
TARGET_CHOSEN_A = 1
TARGET_CHOSEN_B = 2
TARGET_PASS_B = 3
TARGET_FAIL_B = 4
TARGET_RX_B = 5
TARGET_COUNT_A = 6
TARGET_COUNT_B = 7
TARGET_GMD_OUT_FIRST = 8
TARGET_GMD_OUT_LAST = 9
TARGET_RM_OUT_FIRST = 10
TARGET_RM_OUT_LAST = 11
TARGET_FLAG = 12
TARGET_SYMBOL = 13

# When the flip lands
TRIGGER_NOW = 0
TRIGGER_FEED = 1
TRIGGER_READ = 2

# Flips inside a reconstruct window: target, trigger, transfer or read count, mask.
# A feed index fault gives the block offered after transfer n the index n - 1 + mask,
# so mask 0 repeats the index before it and 2 skips one. Transfers 46 and 47 are the
# last level-1 block and the first level-2 block.
WINDOW_FLIPS = (
    ("chosen_a", TARGET_CHOSEN_A, TRIGGER_READ, 10, 0x10),
    ("chosen_b", TARGET_CHOSEN_B, TRIGGER_READ, 30, 0x01),
    ("pass_b", TARGET_PASS_B, TRIGGER_FEED, 40, 0x1),
    ("repeat", TARGET_SYMBOL, TRIGGER_FEED, 12, 0),
    ("skip", TARGET_SYMBOL, TRIGGER_FEED, 25, 2),
    ("repeat_boundary", TARGET_SYMBOL, TRIGGER_FEED, 47, 0),
    ("skip_boundary", TARGET_SYMBOL, TRIGGER_FEED, 47, 2),
    ("skip_level1_end", TARGET_SYMBOL, TRIGGER_FEED, 46, 2),
    ("repeat_level2", TARGET_SYMBOL, TRIGGER_FEED, 70, 0),
)

# Mask that flips the highest bit of a compare stage, whatever its width
TOP_BIT = 0xFFFFFFFF

# Flips of a frozen pair on its compared side, each fatal at once: copy B's
# outputs, the lowest and highest bits of the last stage of each comparator delay
# register and the flag
IDLE_FATAL_FLIPS = (
    ("fail_b", TARGET_FAIL_B, 0x1),
    ("pass_b", TARGET_PASS_B, 0x4),
    ("gmd_last_low", TARGET_GMD_OUT_LAST, 0x1),
    ("gmd_last_high", TARGET_GMD_OUT_LAST, TOP_BIT),
    ("rm_last_low", TARGET_RM_OUT_LAST, 0x1),
    ("rm_last_high", TARGET_RM_OUT_LAST, TOP_BIT),
    ("flag_low", TARGET_FLAG, 0x1),
    ("flag_high", TARGET_FLAG, 0x2),
)

# Flips of a frozen pair that the next decode uses, each posting ERR_FAULT with the
# lockstep cause: the feed transfer counts and the first comparator stage
NEXT_DECODE_FLIPS = (
    ("count_a", TARGET_COUNT_A, 0x1),
    ("count_b", TARGET_COUNT_B, 0x1),
    ("gmd_first", TARGET_GMD_OUT_FIRST, 0x1),
    ("rm_first", TARGET_RM_OUT_FIRST, 0x1),
)

# Window stages and their done pulses: net and its pulse number after the GMD start.
# A stage with several dones ends on the last of them.
DONE_ENC = 1
DONE_GMD = 2
DONE_HLP = 3
DONE_KC = 4
DONE_PASS = 5
DONE_LEVEL = 6
WINDOW_DONES = (
    ("s1_pass", 1, DONE_PASS, 1),
    ("s2_level", 2, DONE_LEVEL, 1),
    ("s2_hlp", 2, DONE_HLP, 1),
    ("s2_kc", 2, DONE_KC, 1),
    ("s3_enc", 3, DONE_ENC, 1),
    ("s4_gmd", 4, DONE_GMD, 1),
    ("s5_enc", 5, DONE_ENC, 2),
    ("s5_kc", 5, DONE_KC, 2),
    ("s6_kc", 6, DONE_KC, 3),
    ("s7_hlp", 7, DONE_HLP, 2),
)

# A delayed done comes one or five cycles after the last done of its stage in the
# reference run, so the stage always ends late. Zero stops the done.
DONE_LATE = (0, 1, 5)

# Decision codes forced from the end of the KDF to the result, each to both values
# that are neither good nor bad
CODE_MATCH = 1
CODE_FAULT = 2
CODE_SCHEDULE = 3
CODE_VALUES = (0b00, 0b11)

# Record bit flipped so that the tag fails
TAG_FLIP = (4, 9)

UNIT_PUF = 1
UNIT_HELPER = 2

# Handoffs of a reconstruct: unit and its done pulse after the push
RECONSTRUCT_HANDOFFS = (
    ("readout", UNIT_PUF, 1),
    ("fetch", UNIT_HELPER, 1),
    ("digest", UNIT_HELPER, 2),
    ("tag_check", UNIT_HELPER, 3),
)

# Handoffs of an enroll, one status bit each
ENROLL_HANDOFFS = (
    ("readout", UNIT_PUF, 7, 2),
    ("header", UNIT_HELPER, 1, 0),
    ("digest", UNIT_HELPER, 2, 1),
    ("tag_write", UNIT_HELPER, 3, 2),
    ("store", UNIT_HELPER, 4, 3),
)
STATUS_BITS = 4


def checked_root(case, name, port=1):
    """Reconstruct, fill a slot from the root and fetch it on its port."""
    case.reconstruct(name)
    case.derive(port, ROOT, EXPORTABLE | port, name=f"{name}.derive")
    case.sideload(port, port, name=f"{name}.sideload")


def fatal_run(case, name, enroll=False):
    """A command that posts ERR_FAULT, then the reset that clears the fatal state."""
    if enroll:
        record = case.record
        case.enroll(name, fault="ERR_FAULT")
        case.record = record
    else:
        case.reconstruct(name, fault="ERR_FAULT")
    case.check_vault(name)
    case.vault.reset()


def flip_fields(case, name, target, trigger=TRIGGER_NOW, at=0, mask=0):
    case.set(f"{name}.target", target)
    case.set(f"{name}.trigger", trigger)
    case.set(f"{name}.at", at)
    case.set(f"{name}.mask", mask)


def case_pair_fault(case, args):
    case.device(0, 201, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start")
    for index, (what, target, trigger, at, mask) in enumerate(WINDOW_FLIPS):
        name = f"pf{index}"
        flip_fields(case, name, target, trigger, at, mask)
        print(f"gen: {name}: {what}")

        # The slot filled before the fault must be gone after it
        case.derive(0, ROOT, EXPORTABLE, name=f"{name}.slot")
        fatal_run(case, f"{name}.run")
        checked_root(case, f"{name}.after")
    case.set("faults", len(WINDOW_FLIPS))


def case_pair_idle(case, args):
    case.device(0, 211, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start")

    # Compared side of a frozen pair: two slots and a sideload, the flip, the fatal
    # zeroize and a reset
    for index, (what, target, mask) in enumerate(IDLE_FATAL_FLIPS):
        steps = f"if{index}"
        flip_fields(case, steps, target, mask=mask)
        print(f"gen: {steps}: {what}")
        case.reconstruct(listname=steps)
        case.derive(0, ROOT, EXPORTABLE, listname=steps)
        case.derive(4, ROOT, 0, listname=steps)
        case.sideload(0, 0, listname=steps)
        case.check_vault(listname=steps)
        case.vault.zeroize()
        case.vault.reset()
    case.set("idle_fatal", len(IDLE_FATAL_FLIPS))

    # Copy B's failure flag flipped in a reconstruct's readout, before its window:
    # fatal at once, and the command ends without a result
    checked_root(case, "bf.before", port=1)
    case.reconstruct("bf.run")
    case.vault.zeroize()
    case.vault.reset()
    flip_fields(case, "bf", TARGET_FAIL_B, mask=0x1)
    checked_root(case, "bf.after", port=1)

    # A received word flipped in idle is overwritten by the next decode
    flip_fields(case, "rx", TARGET_RX_B, mask=0x1)
    checked_root(case, "rx.after", port=2)

    # Registers flipped in idle that the next decode uses
    for index, (what, target, mask) in enumerate(NEXT_DECODE_FLIPS):
        name = f"nd{index}"
        print(f"gen: {name}: {what}")
        flip_fields(case, name, target, mask=mask)
        case.derive(0, ROOT, EXPORTABLE, name=f"{name}.slot")
        fatal_run(case, f"{name}.run")
        checked_root(case, f"{name}.after", port=3)
    case.set("next_decode", len(NEXT_DECODE_FLIPS))

    # Zeroize in mid-decode and with its clear in the cycles after copy A's done
    for index in range(4):
        name = f"zc{index}"
        case.reconstruct(f"{name}.run")
        case.vault.zeroize()
        checked_root(case, f"{name}.after", port=index % vault.PORTS)
    case.set("zc.count", 4)

    # Reset in mid-decode with an access in the first cycle after it
    case.reconstruct("rs.run")
    case.vault.reset()
    checked_root(case, "rs.after", port=0)


def case_window_code(case, args):
    case.device(0, 221, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start")
    index = 0
    for failing in (True, False):
        for code in (CODE_MATCH, CODE_FAULT, CODE_SCHEDULE):
            for value in CODE_VALUES:
                name = f"wc{index}"
                case.set(f"{name}.code", code)
                case.set(f"{name}.value", value)
                case.set(f"{name}.failing", failing)
                checked_root(case, f"{name}.before", port=index % vault.PORTS)
                if failing:
                    case.flip(*TAG_FLIP, name=f"{name}.flip")
                fatal_run(case, f"{name}.run")
                if failing:
                    case.flip(*TAG_FLIP, name=f"{name}.restore")
                index += 1
    case.set("codes", index)
    checked_root(case, "end")


def case_window_done(case, args):
    case.device(0, 231, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start")
    index = 0
    for late in DONE_LATE:
        for what, stage, net, pulse in WINDOW_DONES:
            name = f"wd{index}"
            case.set(f"{name}.stage", stage)
            case.set(f"{name}.net", net)
            case.set(f"{name}.pulse", pulse)
            case.set(f"{name}.late", late)
            print(f"gen: {name}: {what} {f'late by {late}' if late else 'stopped'}")
            fatal_run(case, f"{name}.run")
            checked_root(case, f"{name}.after", port=index % vault.PORTS)
            index += 1
    case.set("dones", index)


# Window count upsets: bit, stage and cycles before the stage's last done in the
# reference run. Stage 7 ends in the cycle of the end count, so the first rows flip
# the count in the last cycles before it, and one row in that cycle. The count has
# 12 bits. Bit 11 is flipped in the level-1 pass, where the window takes its shortest
# length, in the tag check, where it takes its longest, and in the level-2 pass,
# where it moves the count past the end count. Bit 0 is flipped once more early and
# once in the cycle of the end count.
COUNT_BITS = 12
COUNT_FLIPS = (
    (0, 7, 2),
    (1, 7, 3),
    (2, 7, 5),
    (3, 6, 5),
    (4, 6, 100),
    (5, 5, 10),
    (6, 5, 150),
    (7, 6, 300),
    (8, 4, 20),
    (9, 3, 100),
    (10, 2, 300),
    (11, 1, 900),
    (11, 7, 4),
    (0, 1, 1100),
    (0, 7, 1),
    (11, 3, 200),
)


def case_window_count(case, args):
    case.device(0, 261, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start")
    for index, (bit, stage, back) in enumerate(COUNT_FLIPS):
        name = f"cf{index}"
        case.set(f"{name}.mask", 1 << bit)
        case.set(f"{name}.stage", stage)
        case.set(f"{name}.back", back)
        print(f"gen: {name}: count bit {bit}, {back} cycles before stage {stage} ends")
        fatal_run(case, f"{name}.run")
    case.set("count_flips", len(COUNT_FLIPS))
    case.set("count_bits", COUNT_BITS)
    checked_root(case, "end")


def case_status_flip(case, args):
    case.device(0, 241, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start")
    index = 0
    for what, unit, pulse in RECONSTRUCT_HANDOFFS:
        for bit in range(STATUS_BITS):
            name = f"sh{index}"
            checked_root(case, f"{name}.before", port=index % vault.PORTS)
            case.set(f"{name}.unit", unit)
            case.set(f"{name}.pulse", pulse)
            case.set(f"{name}.mask", 1 << bit)
            case.set(f"{name}.enroll", False)
            case.set(f"{name}.window", what in ("digest", "tag_check"))
            print(f"gen: {name}: reconstruct {what} bit {bit}")
            fatal_run(case, f"{name}.run")
            index += 1
    for what, unit, pulse, bit in ENROLL_HANDOFFS:
        name = f"sh{index}"
        checked_root(case, f"{name}.before", port=index % vault.PORTS)
        case.set(f"{name}.unit", unit)
        case.set(f"{name}.pulse", pulse)
        case.set(f"{name}.mask", 1 << bit)
        case.set(f"{name}.enroll", True)
        case.set(f"{name}.window", False)
        print(f"gen: {name}: enroll {what} bit {bit}")
        fatal_run(case, f"{name}.run", enroll=True)
        index += 1
    case.set("handoffs", index)
    checked_root(case, "end")


CASES = {
    "pair_fault": case_pair_fault,
    "pair_idle": case_pair_idle,
    "window_code": case_window_code,
    "window_done": case_window_done,
    "status_flip": case_status_flip,
    "window_count": case_window_count,
}
