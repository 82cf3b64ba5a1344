"""Cases of the generalized concatenated code tests."""

import os

import numpy as np

import gen_pair
import gen_ro
import gen_ro_top
from igp_model import block, gc, gmd, rm, ro, rs, vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE
CODE = gc.CODE
BLOCKS = CODE.n
BLOCK_BITS = CODE.block_bits
WORDS = block.PUF_WORDS
TRIALS = CODE.trials
LIMIT = CODE.nsym

# One-counts n of a response bit of 0 and of 1 in each class
CLASS_COUNTS = {0: (7, 9), 1: (6, 10), 2: (3, 13), 3: (0, 16)}

# Blocks of the soft device that get 30 class 0 bits. Their clean margins, near 140,
# rank them below index errors of 23 flips (margins near 196) and above those of 17
SOFT_BLOCKS = {45: 30, 46: 30}

# Attempts per target before the search gives up
ATTEMPTS = 400


def bits_to_words(bits):
    return [sum(bits[32 * w + b] << b for b in range(32)) for w in range(len(bits) // 32)]


def words_to_bits(words):
    return [(w >> b) & 1 for w in words for b in range(32)]


class Device:
    """A noise-free response with chosen classes, enrolled offline."""

    def __init__(self, case, soft):
        self.case = case
        self.rng = np.random.default_rng([0x6C, int(case.seed64() & 0xFFFF)])
        self.response = [int(b) for b in self.rng.integers(0, 2, CODE.bits)]
        self.classes = [3] * CODE.bits
        if soft:
            for b, count in SOFT_BLOCKS.items():
                for k in self.rng.choice(BLOCK_BITS, count, replace=False):
                    self.classes[BLOCK_BITS * b + int(k)] = 0

    def readouts(self):
        """Sixteen readouts whose one-counts give the response and the classes."""
        counts = [CLASS_COUNTS[c][r] for r, c in zip(self.response, self.classes)]
        planes = [[0] * CODE.bits for _ in range(block.READOUTS)]
        for i, n in enumerate(counts):
            for k in self.rng.permutation(block.READOUTS)[:n]:
                planes[int(k)][i] = 1
        return [bits_to_words(plane) for plane in planes]

    def enroll(self, name):
        result = block.enroll(self.readouts(), self.case.enroll_words())
        assert result["status"] == "OK", result["status"]
        assert result["classes"] == self.classes
        self.codeword = result["codeword"]
        self.case.record = list(result["record"])
        self.case.set(f"{name}.record", self.case.write_record(self.case.record))
        print(f"gen: {name}: offline enroll of a noise-free response")
        return result


# Error patterns on one block

def support(index, sign, value):
    """Positions k of a block where RM(index, sign)[k] equals value."""
    return [k for k in range(BLOCK_BITS) if (rm.parity(index & k) ^ sign) == value]


def flip_positions(bits, b, positions):
    for k in positions:
        bits[BLOCK_BITS * b + k] ^= 1


def index_error(rng, bits, b, flips, sign=0):
    """Move block b towards another index by flipping where the two words differ."""
    d = int(rng.integers(1, BLOCK_BITS))
    where = support(d, sign, 1)
    flip_positions(bits, b, rng.choice(where, flips, replace=False))
    return d


def sign_error(rng, bits, b, kept=0):
    """Complement block b except for kept positions, which lowers its reliability."""
    keep = set(int(k) for k in rng.choice(BLOCK_BITS, kept, replace=False))
    flip_positions(bits, b, [k for k in range(BLOCK_BITS) if k not in keep])


def soften(rng, bits, b, flips):
    """Flip a few bits of block b, lowering its margin and reliability."""
    flip_positions(bits, b, rng.choice(BLOCK_BITS, flips, replace=False))


# Outcome of one decode as the tests name it

def truth(device, mask):
    return gc.unpack([c ^ m for c, m in zip(device.codeword, mask)])


def level_outcome(result, device):
    """Status, failing level and first passing trials, with 2 tau + delta of each level."""
    a_true, s_true = truth(device, result["mask"])
    level1 = result["level1"]
    level2 = result["level2"]
    wrong1 = level1["decoded"] != a_true
    if result["status"] == "OK":
        level = 0
    elif wrong1:
        level = 1
    else:
        level = 2
    limits = []
    right_erased = []
    for detail, received, right in ((level1, [u for u, _ in result["blocks"]], a_true),
                                    (level2, None if level2 is None else
                                     [1 if v < 0 else 0 for v in result["correlations"]],
                                     s_true)):
        if detail is None or detail["chosen"] is None or received is None:
            limits.append(None)
            right_erased.append(None)
            continue
        erased = detail["ranking"][:CODE.erase_step * detail["chosen"]]
        tau = sum(1 for j in range(BLOCKS) if j not in erased and received[j] != right[j])
        limits.append(2 * tau + len(erased))
        right_erased.append(sum(1 for j in erased if received[j] == right[j]))
    return {"status": result["status"], "level": level, "trial1": result.get("trial1"),
            "trial2": result.get("trial2"), "limit1": limits[0], "limit2": limits[1],
            "wrong1": wrong1, "right_erased1": right_erased[0],
            "right_erased2": right_erased[1]}


def describe(outcome):
    return (f"{outcome['status']}, level {outcome['level']}, trials {outcome['trial1']} and "
            f"{outcome['trial2']}, 2 tau + delta {outcome['limit1']} and {outcome['limit2']}")


class Search:
    """Error patterns drawn from recipes until the model gives the wanted outcome."""

    def __init__(self, case, device):
        self.case = case
        self.device = device
        self.rng = np.random.default_rng([0x6C5E, int(case.seed64() & 0xFFFF)])

    def mask_words(self):
        """Message words of the next reconstruct's mask, as the case will draw them."""
        start = self.case.pool_next
        return self.case.pool[start:start + block.MSG_WORDS]

    def decode(self, bits):
        words = self.mask_words() + [0] * (block.DRAW_WORDS - block.MSG_WORDS)
        result = block.reconstruct(bits_to_words(bits), self.case.record, words)
        if result["status"] == "ERR_HEALTH":
            return result, None
        return result, level_outcome(result, self.device)

    def find(self, what, recipe, wanted):
        for attempt in range(ATTEMPTS):
            bits = list(self.device.response)
            recipe(self.rng, bits)
            result, outcome = self.decode(bits)
            if outcome is not None and wanted(outcome, result):
                print(f"gen: {what}: found after {attempt + 1} patterns: {describe(outcome)}")
                return bits, outcome
        raise ValueError(f"{what}: no pattern found in {ATTEMPTS}")


# Recipes. On the device with every bit in class 3 a clean block has margin and
# reliability 448, an index error of 17 flips a margin near 28 and one of 23 flips
# near 196, and a sign error with 16 bits kept a reliability of 224.

def level1_errors(count, flips=17):
    def recipe(rng, bits):
        for b in rng.choice(range(BLOCKS - len(SOFT_BLOCKS)), count, replace=False):
            index_error(rng, bits, int(b), flips + int(rng.integers(0, 2)))
    return recipe


def level2_errors(count, kept=16, extra=0):
    def recipe(rng, bits):
        chosen = rng.choice(BLOCKS, count + extra, replace=False)
        for b in chosen[:count]:
            sign_error(rng, bits, int(b), kept + int(rng.integers(0, 3)))
        for b in chosen[count:]:
            soften(rng, bits, int(b), 18)
    return recipe


def both(first, second):
    def recipe(rng, bits):
        first(rng, bits)
        second(rng, bits)
    return recipe


def wanted_pass(level, trial, limit=None, right_erased=0):
    def check(outcome, result):
        if right_erased and (outcome[f"right_erased{level}"] or 0) < right_erased:
            return False
        if outcome["status"] != "OK" or outcome[f"trial{level}"] != trial:
            return False
        if level == 2 and outcome["trial1"] != 0:
            return False
        if level == 1 and outcome["trial2"] != 0:
            return False
        return limit is None or outcome[f"limit{level}"] == limit
    return check


# First passes at every trial of both levels. Trial t erases 2t symbols, so 4 + t
# errors among the 2t least reliable blocks give 2 tau + delta = 8 at trial t. With
# two right symbols below the errors, 2 + t errors pass first at trial t = 3 or 4,
# again at the limit.
def pass_targets():
    targets = []
    for trial in range(TRIALS):
        targets.append((f"level 1, trial {trial}, 2 tau + delta = 8", False,
                        level1_errors(4 + trial), wanted_pass(1, trial, LIMIT)))
    for trial in (3, 4):
        targets.append((f"level 1, trial {trial}, two right symbols erased", True,
                        level1_errors(2 + trial, flips=23), wanted_pass(1, trial, LIMIT, 2)))
    for trial in range(TRIALS):
        targets.append((f"level 2, trial {trial}, 2 tau + delta = 8", False,
                        level2_errors(4 + trial), wanted_pass(2, trial, LIMIT)))
    for trial in (3, 4):
        targets.append((f"level 2, trial {trial}, two right bits erased", False,
                        level2_errors(2 + trial, extra=2), wanted_pass(2, trial, LIMIT, 2)))
    return targets


def failure_targets():
    def level1_wrong(outcome, result):
        return outcome["status"] == "ERR_TAG" and outcome["level"] == 1

    def level2_fails(outcome, result):
        return outcome["status"] == "ERR_DECODE" and not outcome["wrong1"]

    return [
        ("level 1 decodes a wrong word, tag fails", False, level1_errors(11), level1_wrong),
        ("level 1 decodes a wrong word at trial 4, tag fails", False, level1_errors(9),
         lambda o, r: level1_wrong(o, r) and o["trial1"] == TRIALS - 1),
        ("level 2 fails every trial", False, level2_errors(9, kept=12), level2_fails),
        ("level 2 fails with 12 sign errors", False, level2_errors(12, kept=0), level2_fails),
        ("level 1 at trial 3 and level 2 at trial 2", False,
         both(level1_errors(7), level2_errors(6)),
         lambda o, r: o["status"] == "OK" and o["trial1"] == 3 and o["trial2"] == 2),
    ]


def block_bits(result, b):
    return result["masked"][BLOCK_BITS * b:BLOCK_BITS * (b + 1)]


def level2_at(result, classes, indices):
    """Level-2 decode with the correlations taken at the given block indices."""
    correlations = [rm.correlate(block_bits(result, b), classes[BLOCK_BITS * b:BLOCK_BITS * (b + 1)],
                                 indices[b]) for b in range(BLOCKS)]
    decoded = gmd.decode([rm.sign_bit(v) for v in correlations], [abs(v) for v in correlations],
                         CODE.field, CODE.nsym, TRIALS, CODE.erase_step, binary=True)
    return decoded["chosen"], decoded["passed"]


# A block whose index is wrong and whose sign at the wrong index differs from the
# sign at the right one. Level 1 corrects it, and level 2 must take the correlation
# at the corrected index. Four sign errors elsewhere make level 2 pass at trial 0,
# so the sign at the received index would move the first passing trial.
CORRECTED_BLOCK = 20


def corrected_index_target(device):
    def recipe(rng, bits):
        index_error(rng, bits, CORRECTED_BLOCK, 19, sign=1)
        others = [b for b in range(BLOCKS) if b != CORRECTED_BLOCK]
        for b in rng.choice(others, 4, replace=False):
            sign_error(rng, bits, int(b), 16)

    def wanted(outcome, result):
        received = result["blocks"][CORRECTED_BLOCK][0]
        decoded = result["level1"]["decoded"]
        if outcome["status"] != "OK" or outcome["trial2"] != 0 or received == decoded[CORRECTED_BLOCK]:
            return False
        right = result["correlations"][CORRECTED_BLOCK]
        at_received = list(decoded)
        at_received[CORRECTED_BLOCK] = received
        wrong = rm.correlate(block_bits(result, CORRECTED_BLOCK),
                             device.classes[BLOCK_BITS * CORRECTED_BLOCK:
                                            BLOCK_BITS * (CORRECTED_BLOCK + 1)], received)
        if (right < 0) == (wrong < 0):
            return False
        chosen, passed = level2_at(result, device.classes, at_received)
        return (chosen, passed) != (result["level2"]["chosen"], result["level2"]["passed"])

    return ("wrong index corrected at level 1, other sign at the received index", False,
            recipe, wanted)


# A level-2 word whose every trial gives a codeword with a symbol other than 0 or 1
# is searched first: the 39 message symbols are set to random bits, and an encoding
# is kept whose parity has at most four symbols other than 0 and 1. Rounding those
# gives a binary word within four symbols of that codeword. None can exist, because
# a binary word has S_2k = S_k^2 for k = 1 to 4, which forces every error value of
# weight 4 or less to be 0 or 1. The search therefore always ends empty, and the
# word of the model's own test is used instead: five sign errors on blocks outside
# the first eight positions of the ranking, where trial 0 fails its syndromes and
# trials 1 to 4 give codewords with symbols other than 0 and 1.
NONBINARY_MESSAGES = 20000


def nonbinary_search(rng, tries=NONBINARY_MESSAGES):
    for attempt in range(tries):
        message = [int(b) for b in rng.integers(0, 2, CODE.k1)]
        word = rs.encode(message, CODE.field, CODE.nsym)
        outside = [CODE.k1 + j for j, v in enumerate(word[CODE.k1:]) if v > 1]
        if 1 <= len(outside) <= 4:
            return word, outside
    return None, None


def nonbinary_target(rng):
    word, outside = nonbinary_search(rng)
    if word is not None:
        raise ValueError(f"binary word within four symbols of a non-binary codeword at {outside}")
    print(f"gen: no binary message of {NONBINARY_MESSAGES} has at most four non-binary parity "
          f"symbols, so trial 0 fails its syndromes instead")

    def recipe(rng_, bits):
        for b in rng_.choice(range(CODE.erase_step * (TRIALS - 1), BLOCKS), 5, replace=False):
            sign_error(rng_, bits, int(b))

    def wanted(outcome, result):
        level2 = result["level2"]
        if outcome["status"] != "ERR_DECODE" or outcome["wrong1"] or level2 is None:
            return False
        details = level2["details"]
        return (not details[0]["codeword"] and
                all(d["codeword"] and not d["binary"] for d in details[1:]))

    return ("level 2, trial 0 off the code and trials 1 to 4 non-binary", False, recipe, wanted)


# Cases

def injected(case, name, device, bits, outcome):
    """A reconstruct from a fixed readout, with the model's outcome of both levels."""
    index = case.fixed_readout(bits_to_words(bits))
    case.set(f"{name}.readout", index)
    result = case.reconstruct(name, readout=bits_to_words(bits))
    seen = level_outcome(result, device)
    assert seen == outcome, (name, seen, outcome)
    case.set(f"{name}.level", outcome["level"])
    return result


def case_gc_agree(case, args):
    plain = Device(case, soft=False)
    soft = Device(case, soft=True)
    rng = np.random.default_rng([0x6C, args.seed])
    steps = "gc"
    runs = []

    targets = pass_targets() + failure_targets() + [corrected_index_target(plain)]
    for device, label in ((plain, "plain"), (soft, "soft")):
        device.enroll(f"{label}.nvm")
        search = Search(case, device)
        chosen = [t for t in targets if t[1] == (device is soft)]
        if device is plain:
            chosen.append(nonbinary_target(rng))
        for what, _, recipe, wanted in chosen:
            name = f"{steps}{len(runs)}"
            bits, outcome = search.find(what, recipe, wanted)
            case.set(f"{name}.record", case.records - 1)
            injected(case, name, device, bits, outcome)
            case.derive(0, ROOT, EXPORTABLE, name=f"{name}.derive")
            case.sideload(0, 0, name=f"{name}.sideload")
            runs.append(what)
    case.set("runs", len(runs))
    for index, what in enumerate(runs):
        print(f"gen: {steps}{index}: {what}")
    ro_injected(case)


# RO reconstructs with errors placed by swapping the two oscillators of chosen
# pairs, which flips their response bits. The record is enrolled offline from the
# array at its nominal noise, so its classes are the array's own.
RO_SEED = 611
RO_GATE = ro.GATE_MIN


class RoDevice:
    def __init__(self, case):
        self.case = case
        gen_ro.ro_device(case, 0, RO_SEED)
        self.f_fix, self.sigma = case.ro_devices[0]
        case.vault.ro_config = gen_ro_top.ro_config(ro.SIGMA_NOISE_MHZ)
        gen_ro_top.ro_enroll_offline(case, "ro.nvm", gate=RO_GATE)

    def swapped(self, bits):
        """Frequencies with the oscillators of every pair whose bit is set swapped."""
        f_fix = np.array(self.f_fix, copy=True)
        for i, flip in enumerate(bits):
            if flip:
                a = ro.oscillator(i // 32, i % 32, 0)
                b = ro.oscillator(i // 32, i % 32, 1)
                f_fix[a], f_fix[b] = f_fix[b], f_fix[a]
        return f_fix


def ro_search(case, device, what, recipe, wanted):
    """Find a pair swap pattern whose RO reconstruct gives the wanted outcome."""
    rng = np.random.default_rng([0x6C50, len(what)])
    seed = case.seed64()
    words = case.pool[case.pool_next:case.pool_next + block.MSG_WORDS]
    words = words + [0] * (block.DRAW_WORDS - block.MSG_WORDS)
    truth_device = type("Truth", (), {"codeword": case.codeword})
    for attempt in range(ATTEMPTS // 4):
        flips = [0] * CODE.bits
        recipe(rng, flips)
        f_fix = device.swapped(flips)
        counts, _ = ro.reconstruct_counts(f_fix, device.sigma, seed, gate=RO_GATE)
        result = block.reconstruct_ro(counts, case.record, words,
                                      config=case.vault.ro_config)
        if result["status"] == "ERR_HEALTH":
            continue
        outcome = level_outcome(result, truth_device)
        if wanted(outcome, result):
            print(f"gen: RO {what}: found after {attempt + 1} patterns: {describe(outcome)}")
            return f_fix, seed, outcome
    raise ValueError(f"RO {what}: no pattern found")


def ro_targets():
    return [
        ("level 1, trial 2", level1_errors(6), wanted_pass(1, 2)),
        ("level 2, trial 1", level2_errors(5), wanted_pass(2, 1)),
        ("level 1 decodes a wrong word, tag fails", level1_errors(11),
         lambda o, r: o["status"] == "ERR_TAG" and o["level"] == 1),
        ("level 2 fails every trial", level2_errors(9, kept=12),
         lambda o, r: o["status"] == "ERR_DECODE" and not o["wrong1"]),
    ]


def ro_injected(case):
    device = RoDevice(case)
    record_index = case.records - 1
    case.codeword = case.enrolled_codeword
    runs = 0
    for what, recipe, wanted in ro_targets():
        name = f"gr{runs}"
        f_fix, seed, outcome = ro_search(case, device, what, recipe, wanted)
        index = runs + 1
        ro.write_hex(f_fix, os.path.join(case.out, f"ro{index}.hex"))
        case.ro_devices[index] = (f_fix, device.sigma)
        case.set(f"rodev{index}.sigma", device.sigma)
        case.set(f"{name}.rodevice", index)
        case.set(f"{name}.record", record_index)
        case.ro_index = index
        result = ro_reconstruct_seeded(case, name, seed)
        seen = level_outcome(result, type("Truth", (), {"codeword": case.codeword}))
        assert seen == outcome, (name, seen, outcome)
        case.set(f"{name}.level", outcome["level"])
        port = runs % vault.PORTS
        case.derive(port, ROOT, EXPORTABLE | port, name=f"{name}.derive")
        case.sideload(port, port, name=f"{name}.sideload")
        runs += 1
    case.set("ro_runs", runs)
    case.set("ro_gate", RO_GATE)


def ro_reconstruct_seeded(case, name, seed):
    """An RO reconstruct of the selected device with a seed chosen before it."""
    f_fix, sigma = case.ro_devices[case.ro_index]
    case.set(f"{name}.seed", seed)
    case.set(f"{name}.gate", RO_GATE)
    words = case.take_entropy(name, block.DRAW_WORDS)
    counts, _ = ro.reconstruct_counts(f_fix, sigma, seed, gate=RO_GATE)
    result = case.vault.reconstruct_ro(counts, case.record, words)
    case.set(f"{name}.status", result["code"])
    case.set(f"{name}.vault", case.vault.vault_status())
    trials = case.decode_fields(name, result)
    print(f"gen: {name}: RO reconstruct {result['status']}, first passing trials {trials}")
    return result


# Zeroize and one-cycle reset in each decode step: the level-1 pass, the level-1
# GMD trials, the level-2 pass and the level-2 GMD trials
DECODE_STEPS = 4
ABORT_ZEROIZE = 0
ABORT_RESET = 1


def case_decode_abort(case, args):
    case.device(0, 251, 0.15)
    case.enroll_offline("nvm")
    gen_pair.checked_root(case, "start")
    index = 0
    for step in range(1, DECODE_STEPS + 1):
        for kind in (ABORT_ZEROIZE, ABORT_RESET):
            name = f"da{index}"
            case.set(f"{name}.step", step)
            case.set(f"{name}.kind", kind)
            case.reconstruct(f"{name}.run")
            if kind == ABORT_ZEROIZE:
                case.vault.zeroize()
            else:
                case.vault.reset()
            gen_pair.checked_root(case, f"{name}.after", port=index % vault.PORTS)
            index += 1
    case.set("aborts", index)


CASES = {
    "gc_agree": case_gc_agree,
    "decode_abort": case_decode_abort,
}
