"""Cases of the RO cover test: abort points and readout failures of the RO source."""

import os

import numpy as np

from igp_model import record, ro, vault

import gen_ro


# Share of the pairs of the biased device whose oscillator a runs faster
BIAS_SHARE = 0.75

# Groups of the stuck device whose every pair has oscillator a faster, so each
# reads as an all-ones word, and the margin that keeps noise from flipping them
STUCK_GROUPS = (40, 41, 80)
STUCK_MARGIN_MHZ = 2.0


# Devices

def write_device(case, index, f_fix, what):
    """Write a device built here to ro<index>.hex, as gen_ro.ro_device does."""
    sigma = ro.sigma_fixed()
    ro.write_hex(f_fix, os.path.join(case.out, f"ro{index}.hex"))
    if not hasattr(case, "ro_devices"):
        case.ro_devices = {}
    case.ro_devices[index] = (f_fix, sigma)
    case.ro_index = index
    case.set(f"rodev{index}.sigma", sigma)
    print(f"gen: RO device {index}, {what}")


def biased_device(case, index, seed):
    """Order the two oscillators of each pair so that a is faster in BIAS_SHARE of them."""
    f_fix = np.array(ro.make_device(seed), dtype=np.int64)
    faster_a = case.rng.random(ro.GROUPS * ro.PAIRS) < BIAS_SHARE
    for group in range(ro.GROUPS):
        for pair in range(ro.PAIRS):
            a = ro.oscillator(group, pair, 0)
            b = ro.oscillator(group, pair, 1)
            if (f_fix[a] > f_fix[b]) != faster_a[group * ro.PAIRS + pair]:
                f_fix[a], f_fix[b] = f_fix[b], f_fix[a]
    write_device(case, index, f_fix, f"seed {seed}, oscillator a faster in {BIAS_SHARE:.0%} of pairs")


def stuck_device(case, index, seed):
    """Make every pair of STUCK_GROUPS read as 1, so their words are all ones."""
    f_fix = np.array(ro.make_device(seed), dtype=np.int64)
    margin = int(ro.to_fixed(STUCK_MARGIN_MHZ))
    for group in STUCK_GROUPS:
        for pair in range(ro.PAIRS):
            b = ro.oscillator(group, pair, 1)
            f_fix[ro.oscillator(group, pair, 0)] = f_fix[b] + margin
    write_device(case, index, f_fix, f"seed {seed}, groups {STUCK_GROUPS} all ones")


def health_failures(case, result):
    """Name the health tests that failed a reconstruct."""
    limits = case.vault.health_limits
    failed = []
    if result["window"]:
        failed.append("window")
    if not limits["hw_min"] <= result["ones"] <= limits["hw_max"]:
        failed.append("bias")
    if result["stuck"] > limits["stuck_max"]:
        failed.append("stuck")
    return failed


def case_ro_cover(case, args):
    gen_ro.set_gate(case, ro.GATE_MIN)
    gen_ro.reset_registers(case, "reset")
    gen_ro.ro_device(case, 0, 201)

    # Offline RO enroll, the record for every reconstruct
    f_fix, sigma = case.ro_devices[0]
    counts, _ = ro.enroll_counts(f_fix, sigma, case.seed64(), gate=ro.GATE_MIN)
    result = vault.Vault(ro_config=case.vault.ro_config).enroll_ro(counts, case.enroll_words())
    assert result["status"] == "OK", result["status"]
    assert result["record"][0] == record.HEADER_RO
    case.record = list(result["record"])
    case.set("nvm.record", case.write_record(case.record))
    print(f"gen: nvm: offline RO enroll, record {case.values['nvm.record']}")
    ro_record = case.record
    gen_ro.ro_checked(case, "ref", 0)

    # Zeroize in the stop wait of a reconstruct and between two measurements of an enroll
    gen_ro.ro_reconstruct(case, "zs.run")
    case.vault.zeroize()
    gen_ro.ro_checked(case, "zs.after", 1)
    gen_ro.ro_enroll(case, "zm.run")
    case.record = ro_record
    case.vault.zeroize()
    gen_ro.ro_checked(case, "zm.after", 2)

    # Reset in the stop wait and in the count reads of a reconstruct, and between two
    # measurements of an enroll
    for prefix, port in (("rs", 3), ("rd", 0)):
        gen_ro.ro_reconstruct(case, f"{prefix}.run")
        case.vault.reset()
        gen_ro.ro_checked(case, f"{prefix}.after", port)
    gen_ro.ro_enroll(case, "rm.run")
    case.record = ro_record
    case.vault.reset()
    gen_ro.ro_checked(case, "rm.after", 1)

    # Readouts that fail the bias test alone and the stuck-word test alone
    for name, build, seed, test in (("bias", biased_device, 202, "bias"),
                                    ("stuck", stuck_device, 203, "stuck")):
        build(case, 1 if name == "bias" else 2, seed)
        result = gen_ro.ro_reconstruct(case, name)
        failed = health_failures(case, result)
        print(f"gen: {name}: {result['status']}, {result['ones']} ones, {result['stuck']} stuck "
              f"words, failing {', '.join(failed)}")
        assert result["status"] == "ERR_HEALTH" and failed == [test], (name, failed)

    # An acknowledge that stays high after the request falls, then a reconstruct
    gen_ro.use_ro_device(case, 0)
    gen_ro.ro_reconstruct(case, "hold", fault="ERR_POWER")
    gen_ro.ro_checked(case, "hold.after", 2)


CASES = {
    "ro_cover": case_ro_cover,
}
