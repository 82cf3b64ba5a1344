"""Cases of the attestation tests: MEASURE, ATTEST_KEY and ATTEST_SIGN at the top level."""

import functools
import os
import re

from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import ec
from cryptography.hazmat.primitives.asymmetric.utils import encode_dss_signature

from igp_model import attest, p256, vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE

KIND_LOCK = 3
KIND_RECONSTRUCT = 4
KIND_MEASURE = 9
KIND_ATTEST_KEY = 10
KIND_ATTEST_SIGN = 11

OPCODES = {KIND_MEASURE: 7, KIND_ATTEST_KEY: 5, KIND_ATTEST_SIGN: 6}

# Where a test aborts or faults an attest command, as igp_attest_test.svh numbers them
ABORT_ZEROIZE = 1
ABORT_RESET = 2
DEPOSIT_ROW = 1
DEPOSIT_ALU = 2

# Ladder step of every abort and deposit: early, so that an aborted run is short
EARLY_STEP = 3

# Entropy acknowledge withheld for this many cycles, well past the cover point's 64
HOLD_CYCLES = 300

# Roots of the long runs, one test each
LONG_ROOTS = 3

ALL_ONES = [0xFFFFFFFF] * 8
ZERO = [0] * 8

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = os.path.join(HERE, "..", "..", "doc", "interface.rst")
DIGEST_CASE = os.path.join(HERE, "..", "tests", "cases", "attest_digest.txt")
CONSTANTS = ("CYCLES_MEASURE", "CYCLES_ATTEST_KEY", "CYCLES_ATTEST_SIGN")


def spec_constants():
    """Return the cycle constants the specification gives a value, by name."""
    with open(SPEC) as handle:
        text = " ".join(handle.read().split())
    found = {}
    for name in CONSTANTS:
        values = set(re.findall(name + r"`*[\s:=|*(-]*(?:is\s+)?(\d[\d,]*\d)\b", text))
        if len(values) > 1:
            raise ValueError(f"{SPEC}: {name} has the values {sorted(values)}")
        if values:
            found[name] = int(values.pop().replace(",", ""))
    return found


def large_digest():
    """Return the digest words of the case file whose e is at least n with M = 0."""
    words = None
    with open(DIGEST_CASE) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line.startswith("digest"):
                words = [int(w, 16) for w in line.split()[1:]]
    if words is None or len(words) != 8:
        raise ValueError(f"{DIGEST_CASE}: no digest line of eight words")
    _, e = attest.message_digest(bytes(32), words)
    assert e >= p256.N, "the digest of the case file gives e below n"
    return words


def set_out(case, name):
    case.set(f"{name}.out.first", pack(case.attest_out[:8]))
    case.set(f"{name}.out.second", pack(case.attest_out[8:]))


def pack(words):
    return sum((w & 0xFFFFFFFF) << (32 * i) for i, w in enumerate(words))


def setup(case):
    """Start the measurement register and ATTEST_OUT at their reset values."""
    case.measure = bytes(32)
    case.attest_out = [0] * attest.OUT_WORDS
    for name, value in spec_constants().items():
        case.set(f"spec.{name.lower()}", value)


def reset(case):
    case.vault.reset()
    case.measure = bytes(32)
    case.attest_out = [0] * attest.OUT_WORDS


def zeroize(case):
    """Clear the vault and ATTEST_OUT, keeping M."""
    case.vault.zeroize()
    case.attest_out = [0] * attest.OUT_WORDS


def verify(result, digest, measure):
    """Check Q and (r, s) with the cryptography package, apart from the model."""
    trace = result["trace"]
    key = ec.derive_private_key(trace["d"], ec.SECP256R1())
    numbers = key.public_key().public_numbers()
    if "q" in trace:
        assert trace["q"] == (numbers.x, numbers.y), "Q is not d G"
        return
    message = attest.as_bytes(measure) + attest.as_bytes(digest)
    signature = encode_dss_signature(trace["r"], trace["s2"])
    key.public_key().verify(signature, message, ec.ECDSA(hashes.SHA3_256()))


def draw(case, name, count, engine=None):
    """Append the words of one command to the stream: the seed, then the engine's."""
    words = case.seed_words()
    if count > attest.SEED_WORDS:
        words += list(engine) if engine is not None else case.words(count - attest.SEED_WORDS)
    assert len(words) == count
    case.set(f"{name}.entropy_at", len(case.entropy))
    case.entropy.extend(words)
    return words


def command(case, kind, label=ZERO, name=None, listname=None, engine=None):
    """Run one MEASURE, ATTEST_KEY or ATTEST_SIGN in the model and note its results."""
    if name is None:
        name = case.step(listname, kind)
    else:
        case.set(f"{name}.kind", kind)
    label = list(label)
    before = case.measure
    root = case.vault.root
    locked = case.vault.locked
    if kind == KIND_MEASURE:
        refused = locked
        count = attest.SEED_WORDS
    else:
        refused = root is None
        count = attest.SEED_WORDS + (attest.KEY_ENGINE_WORDS if kind == KIND_ATTEST_KEY
                                     else attest.SIGN_ENGINE_WORDS)
    if refused:
        words = []
        case.set(f"{name}.entropy_at", len(case.entropy))
    else:
        words = draw(case, name, count, engine)
    if kind == KIND_MEASURE:
        result = attest.measure(root, before, label, words, locked=locked)
        case.measure = result["measure"]
    elif kind == KIND_ATTEST_KEY:
        result = attest.attest_key(root, before, label, words)
    else:
        result = attest.attest_sign(root, before, label, words)
    if result["status"] == "OK" and kind != KIND_MEASURE:
        verify(result, label, before)
    case.set(f"{name}.label", pack(label))
    case.set(f"{name}.status", result["code"])
    case.set(f"{name}.entropy_used", result["entropy_used"])
    case.set(f"{name}.measure", int.from_bytes(case.measure, "little"))
    if kind != KIND_MEASURE:
        ok = result["status"] == "OK"
        case.attest_out = list(result["out_words"]) if ok else [0] * attest.OUT_WORDS
    set_out(case, name)
    note = ""
    if "trace" in result:
        trace = result["trace"]
        note = f", m {trace['m']:016x}"
        if kind == KIND_ATTEST_SIGN:
            note += f", e {'>=' if trace['e'] >= p256.N else '<'} n"
    print(f"gen: {name}: {attest_name(kind)} {result['status']}{note}")
    return result


def attest_name(kind):
    return {KIND_MEASURE: "MEASURE", KIND_ATTEST_KEY: "ATTEST_KEY",
            KIND_ATTEST_SIGN: "ATTEST_SIGN"}[kind]


def hold(case, name, word):
    """Withhold the acknowledge of one word of a command's draw."""
    case.set(f"{name}.hold", case.values[f"{name}.entropy_at"] + word)
    case.set(f"{name}.hold_cycles", HOLD_CYCLES)


def abort(case, name, how, step=EARLY_STEP):
    """Mark a command that a zeroize or a one-cycle reset ends in the ladder."""
    case.set(f"{name}.abort", how)
    case.set(f"{name}.abort_step", step)


def deposit(case, name, target, step=EARLY_STEP):
    """Mark a command that a deposit in the ladder makes post ERR_FAULT."""
    case.set(f"{name}.deposit", target)
    case.set(f"{name}.deposit_step", step)


def ended(case, name, measure):
    """A command that a zeroize or reset ended: no result, M as given, ATTEST_OUT zero."""
    case.measure = measure
    case.attest_out = [0] * attest.OUT_WORDS
    case.set(f"{name}.measure", int.from_bytes(measure, "little"))
    set_out(case, name)


def fault_result(case, name):
    """The model's view of a command ended by a failed check: ERR_FAULT and the zeroize."""
    case.set(f"{name}.status", 0x0B)
    case.vault.fatal = True
    zeroize(case)
    set_out(case, name)


def root_of(case, device, seed, listname):
    case.device(device, seed, 0.15)
    case.enroll_offline(f"nvm{device}")
    case.reconstruct(listname=listname)


# Tests


def case_measure(case, args):
    setup(case)
    case.device(0, 401, 0.15)
    case.enroll_offline("nvm")
    steps = "pre"
    command(case, KIND_ATTEST_KEY, listname=steps)
    command(case, KIND_ATTEST_SIGN, case.label(), listname=steps)
    for label in (case.label(), ZERO, ALL_ONES):
        command(case, KIND_MEASURE, label, listname=steps)

    # A MEASURE with its seed draw held, one ended by a zeroize and one by reset
    command(case, KIND_MEASURE, case.label(), name="held")
    hold(case, "held", 2)
    kept = case.measure
    command(case, KIND_MEASURE, case.label(), name="zeroized")
    ended(case, "zeroized", kept)
    zeroize(case)
    command(case, KIND_MEASURE, case.label(), name="after_zeroize")

    # A root, then the zeroize clears it and keeps M
    case.reconstruct("root")
    command(case, KIND_MEASURE, case.label(), name="with_root")
    zeroize(case)
    command(case, KIND_ATTEST_KEY, name="no_root.key")
    command(case, KIND_ATTEST_SIGN, case.label(), name="no_root.sign")

    # LOCK freezes M
    steps = "locked"
    case.lock(listname=steps)
    command(case, KIND_MEASURE, case.label(), listname=steps)
    command(case, KIND_ATTEST_KEY, listname=steps)
    command(case, KIND_MEASURE, ALL_ONES, listname=steps)

    # Reset clears M and the lock, and MEASURE extends from zero again. A one-cycle
    # reset in a MEASURE clears M as well.
    reset(case)
    command(case, KIND_MEASURE, case.label(), name="after_reset")
    command(case, KIND_MEASURE, case.label(), name="reset_mid")
    reset(case)
    ended(case, "reset_mid", case.measure)
    command(case, KIND_MEASURE, case.label(), name="last")


def case_attest_key(case, args):
    setup(case)
    steps = "main"
    root_of(case, 0, 411, steps)
    command(case, KIND_MEASURE, case.label(), listname=steps)
    case.derive(1, ROOT, EXPORTABLE | 1, listname=steps)
    case.sideload(1, 1, listname=steps)
    case.lock(listname=steps)
    command(case, KIND_ATTEST_KEY, name="key")
    hold(case, "key", attest.SEED_WORDS + 5)
    case.set("key.read_during", 1)

    # A refused MEASURE leaves M and ATTEST_OUT, and the slot is still served
    command(case, KIND_MEASURE, case.label(), name="after")
    case.sideload(1, 1, name="after.sideload")


def case_attest_sign(case, args):
    setup(case)
    steps = "main"
    root_of(case, 0, 421, steps)
    case.lock(listname=steps)
    command(case, KIND_ATTEST_SIGN, large_digest(), name="sign")
    hold(case, "sign", 3)
    case.set("sign.read_during", 1)


def case_attest_fault(case, args, kind, target):
    setup(case)
    steps = "main"
    root_of(case, 0, 431 + target, steps)
    command(case, KIND_MEASURE, case.label(), listname=steps)
    command(case, kind, case.label(), name="fault")
    deposit(case, "fault", target)
    fault_result(case, "fault")
    reset(case)
    case.reconstruct("after")
    case.derive(2, ROOT, EXPORTABLE | 2, name="after.derive")
    case.sideload(2, 2, name="after.sideload")


def case_attest_fault_row(case, args):
    case_attest_fault(case, args, KIND_ATTEST_SIGN, DEPOSIT_ROW)


def case_attest_fault_alu(case, args):
    case_attest_fault(case, args, KIND_ATTEST_KEY, DEPOSIT_ALU)


def case_attest_zeroize(case, args):
    setup(case)
    steps = "main"
    root_of(case, 0, 441, steps)
    command(case, KIND_MEASURE, case.label(), listname=steps)
    command(case, KIND_MEASURE, case.label(), listname=steps)
    command(case, KIND_ATTEST_KEY, listname=steps)
    command(case, KIND_MEASURE, case.label(), listname=steps)
    command(case, KIND_ATTEST_SIGN, case.label(), name="run")
    abort(case, "run", ABORT_ZEROIZE)
    case.set("run.read_during", 1)
    zeroize(case)
    ended(case, "run", case.measure)
    command(case, KIND_ATTEST_SIGN, case.label(), name="no_root")
    case.reconstruct("again")
    command(case, KIND_ATTEST_SIGN, case.label(), name="after")


def case_attest_reset(case, args):
    setup(case)
    steps = "main"
    root_of(case, 0, 451, steps)
    command(case, KIND_MEASURE, case.label(), listname=steps)
    command(case, KIND_ATTEST_SIGN, case.label(), name="run")
    abort(case, "run", ABORT_RESET)
    reset(case)
    ended(case, "run", case.measure)
    case.reconstruct("again")
    command(case, KIND_ATTEST_SIGN, case.label(), name="after")


# Engine entropy of the long runs: random words, all zero (m = 0, lambda = 1, rho = 0,
# beta = 1, zero nonce bytes) and all ones
def engine_words(case, kind, fill):
    count = (attest.KEY_ENGINE_WORDS if kind == KIND_ATTEST_KEY else attest.SIGN_ENGINE_WORDS)
    if fill is None:
        return None
    return [fill] * count


def case_attest_long(case, args, device):
    """One root: keys and signatures over the digest, measurement and entropy sets."""
    setup(case)
    steps = "main"
    root_of(case, 0, 461 + device, steps)
    digests = [ZERO, ALL_ONES, case.label()]
    if device == 0:
        digests.insert(0, large_digest())
    for fill in (None, 0, 0xFFFFFFFF):
        command(case, KIND_ATTEST_KEY, listname=steps,
                engine=engine_words(case, KIND_ATTEST_KEY, fill))
    for index, digest in enumerate(digests):
        fill = (None, 0, 0xFFFFFFFF)[index % 3]
        command(case, KIND_ATTEST_SIGN, digest, listname=steps,
                engine=engine_words(case, KIND_ATTEST_SIGN, fill))
    command(case, KIND_MEASURE, case.label(), listname=steps)
    for digest in (ZERO, digests[-1], digests[-1]):
        command(case, KIND_ATTEST_SIGN, digest, listname=steps)
    command(case, KIND_MEASURE, ALL_ONES, listname=steps)
    case.lock(listname=steps)
    command(case, KIND_ATTEST_KEY, listname=steps)
    command(case, KIND_ATTEST_SIGN, ALL_ONES, listname=steps,
            engine=engine_words(case, KIND_ATTEST_SIGN, 0))


CASES = {
    "measure": case_measure,
    "attest_key": case_attest_key,
    "attest_sign": case_attest_sign,
    "attest_fault": case_attest_fault_row,
    "attest_fault_alu": case_attest_fault_alu,
    "attest_zeroize": case_attest_zeroize,
    "attest_reset": case_attest_reset,
}
for root in range(LONG_ROOTS):
    CASES[f"attest_long{root}"] = functools.partial(case_attest_long, device=root)
