"""Cases of the unit status fault test."""

from igp_model import block, vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE

ENROLL_WORDS = block.ENROLL_WORDS

UNIT_PUF = 1
UNIT_HELPER = 2

# Command step in which the testbench forces the status
STEP_READOUT = 1
STEP_FETCH = 2
STEP_HEADER = 3
STEP_DIGEST = 4
STEP_TAG = 5

# Unit, forced code, command, step and the number of commands queued behind it.
# Every code lies outside the unit's set: all zeros, all ones, UNIT_OK with one bit
# flipped, and a code that belongs to the other unit only
STATUS_FAULTS = (
    (UNIT_PUF, 0b0000, "enroll", STEP_READOUT, 0),
    (UNIT_PUF, 0b1111, "reconstruct", STEP_READOUT, 1),
    (UNIT_PUF, 0b1001, "reconstruct", STEP_READOUT, 2),
    (UNIT_PUF, 0b0100, "reconstruct", STEP_READOUT, 3),
    (UNIT_HELPER, 0b0000, "reconstruct", STEP_FETCH, 0),
    (UNIT_HELPER, 0b1111, "reconstruct", STEP_FETCH, 1),
    (UNIT_HELPER, 0b0011, "reconstruct", STEP_FETCH, 2),
    (UNIT_HELPER, 0b0111, "enroll", STEP_HEADER, 3),
    (UNIT_HELPER, 0b0110, "enroll", STEP_DIGEST, 1),
    (UNIT_HELPER, 0b1000, "enroll", STEP_TAG, 2),
    (UNIT_HELPER, 0b1101, "reconstruct", STEP_DIGEST, 1),
)

# Pushes tried after the fault, each refused until reset
REFUSED_PUSHES = (
    (vault.OP_RECONSTRUCT, 0),
    (vault.OP_ENROLL, 0),
    (vault.OP_DERIVE, ROOT),
    (vault.OP_LOCK, 0),
)


def checked_root(case, name):
    """Reconstruct, then fill slot 1 from the root and fetch it on port 1."""
    case.reconstruct(name)
    case.derive(1, ROOT, EXPORTABLE | 1, name=f"{name}.derive")
    case.sideload(1, 1, name=f"{name}.sideload")


def fault_entropy(case, name, command, step):
    """Entropy words the command has drawn when the forced status stops it."""
    if command == "reconstruct" or step == STEP_READOUT:
        return block.DRAW_WORDS
    seed = case.values[f"{name}.seed"]
    at = case.values[f"{name}.entropy_at"]
    words = case.entropy[at:at + ENROLL_WORDS]
    result = block.enroll(case.readouts(16, seed), words)
    assert result["status"] == "OK", result["status"]
    return result["entropy_used"]



def case_status_fault(case, args):
    case.device(0, 161, 0.15)
    case.enroll_offline("nvm")
    record = case.record
    checked_root(case, "start")
    for index, (unit, code, command, step, queued) in enumerate(STATUS_FAULTS):
        name = f"sf{index}"
        run = f"{name}.run"
        case.set(f"{name}.unit", unit)
        case.set(f"{name}.code", code)
        case.set(f"{name}.enroll", command == "enroll")
        case.set(f"{name}.step", step)

        # Commands queued behind the faulty one never run, and the zeroize counts
        # them but not the command that posted ERR_FAULT
        for slot in range(queued):
            case.set(f"{name}.queued{slot}.slot", 2 + slot)
        case.set(f"{name}.queued", queued)
        case.set(f"{name}.discarded", queued)

        if command == "enroll":
            case.enroll(run, fault="ERR_FAULT")
            case.record = record
        else:
            case.reconstruct(run, fault="ERR_FAULT")
        case.set(f"{run}.entropy", fault_entropy(case, run, command, step))
        case.check_vault(run)

        # Every push is refused after the fatal alert
        for push, (opcode, parent) in enumerate(REFUSED_PUSHES):
            case.set(f"{name}.refused{push}.opcode", opcode)
            case.set(f"{name}.refused{push}.parent", parent)
            case.set(f"{name}.refused{push}.refused", not case.vault.accepts(opcode, parent))
        case.set(f"{name}.refused", len(REFUSED_PUSHES))

        # Reset clears the fatal state, and the next reconstruct passes
        case.vault.reset()
        checked_root(case, f"{name}.after")
    case.set("faults", len(STATUS_FAULTS))


CASES = {
    "status_fault": case_status_fault,
}
