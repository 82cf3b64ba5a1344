"""Cases of the one-cycle reset tests."""

from igp_model import record, ro, vault

import gen_age_abort
import gen_pair
import gen_ro


def case_reset_mid(case, args):
    case.device(0, 211, 0.15)
    case.enroll_offline("nvm")
    record_words = case.record
    gen_age_abort.checked_root(case, "ref", 0)

    # Reset in the reads of a reconstruct, the writes of an enroll and the dwell
    for prefix, port, command in (("rr", 1, "reconstruct"), ("rw", 2, "enroll"),
                                  ("rd", 3, "reconstruct")):
        if command == "enroll":
            case.enroll(f"{prefix}.run")
            case.record = record_words
        else:
            case.reconstruct(f"{prefix}.run")
        case.vault.reset()
        gen_age_abort.checked_root(case, f"{prefix}.after", port)


def case_ro_reset_mid(case, args):
    gen_ro.set_gate(case, ro.GATE_MIN)
    gen_ro.reset_registers(case, "reset")
    gen_ro.ro_device(case, 0, 221)

    # Offline RO enroll, the record for every reconstruct
    f_fix, sigma = case.ro_devices[0]
    counts, _ = ro.enroll_counts(f_fix, sigma, case.seed64(), gate=ro.GATE_MIN)
    result = vault.Vault(ro_config=case.vault.ro_config).enroll_ro(counts,
                                                                   case.enroll_words())
    assert result["status"] == "OK", result["status"]
    assert result["record"][0] == record.HEADER_RO
    case.record = list(result["record"])
    case.set("nvm.record", case.write_record(case.record))
    print(f"gen: nvm: offline RO enroll, record {case.values['nvm.record']}")
    gen_ro.ro_checked(case, "ref", 0)

    # Reset in a gate and in the count reads of a reconstruct
    for prefix, port in (("rg", 1), ("rc", 2)):
        gen_ro.ro_reconstruct(case, f"{prefix}.run")
        case.vault.reset()
        gen_ro.ro_checked(case, f"{prefix}.after", port)


# Points of a one-cycle reset inside a reconstruct window, numbered as in
# igp_reset_mid_test.svh: what it hits, point and its event count. The feed and
# read counts are transfers and candidate reads, the trial count is the trial end
# the reset comes before, and the permutation count is the digest block whose
# permutation it hits.
POINT_FEED = 1
POINT_TRIAL = 2
POINT_READ = 3
POINT_PERMUTATION = 4
DECODE_RESETS = (
    ("RM feed", POINT_FEED, 20),
    ("GMD trial", POINT_TRIAL, 2),
    ("candidate reads", POINT_READ, 22),
    ("digest permutation", POINT_PERMUTATION, 1),
)


def case_reset_decode(case, args):
    case.device(0, 251, 0.15)
    case.enroll_offline("nvm")
    gen_pair.checked_root(case, "ref", 0)
    for index, (what, point, count) in enumerate(DECODE_RESETS):
        case.set(f"rs{index}.point", point)
        case.set(f"rs{index}.at", count)
        print(f"gen: rs{index}: reset in the {what}, event {count}")
        case.reconstruct(f"rs{index}.run")
        case.vault.reset()
        gen_pair.checked_root(case, f"rs{index}.after", port=(index + 1) % vault.PORTS)
    case.set("resets", len(DECODE_RESETS))


CASES = {
    "reset_mid": case_reset_mid,
    "ro_reset_mid": case_ro_reset_mid,
    "reset_decode": case_reset_decode,
}
