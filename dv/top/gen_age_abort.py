"""Cases of the anti-aging abort tests and of the unit status fault test."""

from igp_model import vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE

# Unit status faults: unit, forced code and command. Codes 5 to 7 are outside the
# unit status set
UNIT_PUF = 1
UNIT_HELPER = 2
STATUS_FAULTS = (
    (UNIT_PUF, 6, "enroll"),
    (UNIT_PUF, 5, "reconstruct"),
    (UNIT_PUF, 6, "reconstruct"),
    (UNIT_PUF, 7, "reconstruct"),
    (UNIT_HELPER, 5, "reconstruct"),
    (UNIT_HELPER, 6, "reconstruct"),
    (UNIT_HELPER, 7, "reconstruct"),
)


def checked_root(case, name, port):
    """Reconstruct, then derive a key for one port from the root and fetch it."""
    result = case.reconstruct(name)
    case.derive(port, ROOT, EXPORTABLE | port, name=f"{name}.derive")
    case.sideload(port, port, name=f"{name}.sideload")
    return result


def case_age_abort(case, args):
    case.device(0, 151, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "ref", 0)

    # Acknowledge held high past the timeout after the dwell
    case.reconstruct("at.run", fault="ERR_POWER")
    checked_root(case, "at.after", 1)

    # Zeroize in the write phase and in the dwell
    for prefix, port in (("zw", 2), ("zd", 3)):
        case.reconstruct(f"{prefix}.run")
        case.vault.zeroize()
        checked_root(case, f"{prefix}.after", port)

    # Reset in the writes of a reconstruct and of an enroll, and once more in a
    # reconstruct before PWR_OFF is raised. The aborted enroll leaves the offline
    # record in NVM
    record = case.record
    for prefix, port, command in (("rw", 0, "reconstruct"), ("re", 1, "enroll"),
                                  ("rp", 2, "reconstruct"), ("ro", 3, "reconstruct")):
        if command == "enroll":
            case.enroll(f"{prefix}.run")
            case.record = record
        else:
            case.reconstruct(f"{prefix}.run")
        case.vault.reset()
        checked_root(case, f"{prefix}.after", port)


def case_status_fault(case, args):
    case.device(0, 161, 0.15)
    case.enroll_offline("nvm")
    record = case.record
    for index, (unit, code, command) in enumerate(STATUS_FAULTS):
        name = f"sf{index}"
        case.set(f"{name}.unit", unit)
        case.set(f"{name}.code", code)
        case.set(f"{name}.enroll", command == "enroll")
        if command == "enroll":
            case.enroll(f"{name}.run", fault="ERR_FAULT")
            case.record = record
        else:
            case.reconstruct(f"{name}.run", fault="ERR_FAULT")
        case.check_vault(f"{name}.run")
        case.derive(0, ROOT, EXPORTABLE, name=f"{name}.derive")
        case.reconstruct(f"{name}.after")
    case.set("faults", len(STATUS_FAULTS))
    case.derive(0, ROOT, EXPORTABLE, name="last.derive")
    case.sideload(0, 0, name="last.sideload")


CASES = {
    "age_abort": case_age_abort,
    "status_fault": case_status_fault,
}
