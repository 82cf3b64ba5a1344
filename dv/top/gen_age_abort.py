"""Cases of the anti-aging abort tests."""

from igp_model import vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE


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


CASES = {
    "age_abort": case_age_abort,
}
