"""RO cases of the window and wipe tests, and the RO agreement test."""

import os

from igp_model import record, ro, vault

import gen_ro

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE
AGREE_GATE = ro.GATE_MIN

# The stressed array has about 15% class 0 bits at its own thresholds, so an
# enroll at the reset limit of 300 would fail. The limit is raised to 20%.
STRESSED_CLASS0_MAX = 602

# Reconstruct noise of the noisy devices, enrolled at the nominal noise with the
# reset thresholds. sweep_ro_noise.py over six devices of 20 reconstructs gave 21%
# failed decodes at lambda 1.10, 64% at 1.20 and 95% at 1.30, with first passes at
# level-1 trials 1 to 3 at 1.10, so 1.10 is used.
NOISY_LAMBDA = 1.10
NOISY_SIGMA_NOISE_MHZ = NOISY_LAMBDA * ro.SIGMA_PV_MHZ

# Agreement devices: a noise level (name, enroll noise sigma in MHz, reconstruct
# noise sigma in MHz), then the seed and the number of reconstructs of every device.
# CI runs the first devices of each level and make ro-agree the rest, 500 responses
# at the stressed noise, 100 at the nominal noise and 100 noisy ones in all.
NOMINAL = ("nominal", ro.SIGMA_NOISE_MHZ, ro.SIGMA_NOISE_MHZ)
STRESSED = ("stressed", ro.STRESSED_SIGMA_NOISE_MHZ, ro.STRESSED_SIGMA_NOISE_MHZ)
NOISY = ("noisy", ro.SIGMA_NOISE_MHZ, NOISY_SIGMA_NOISE_MHZ)
LEVELS = ("nominal", "stressed", "noisy")
AGREE_CI = (
    (STRESSED, ((301, 10),)),
    (NOMINAL, ((401, 10),)),
    (NOISY, ((502, 8),)),
)
AGREE_REST = (
    (NOISY, ((501, 20),) + tuple((seed, 20) for seed in range(503, 506)) + ((506, 12),)),
    (STRESSED, tuple((seed, 20) for seed in range(302, 326)) + ((326, 10),)),
    (NOMINAL, tuple((seed, 20) for seed in range(402, 406)) + ((406, 10),)),
)
AGREE_OUTCOMES = ("trial0", "trial1", "trial2", "trial3", "trial4", "failed", "health")


def ro_config(sigma_mhz, class0_max=ro.DEFAULTS["class0_max"]):
    """RO source at the agreement gate with the thresholds of the array's noise."""
    config = dict(ro.DEFAULTS)
    t1, t2, t3 = ro.thresholds_for(sigma_mhz)
    config.update(source=1, gate=AGREE_GATE, class0_max=class0_max, t1=t1, t2=t2, t3=t3)
    return config


def ro_enroll_offline(case, name, gate=AGREE_GATE):
    """Enroll the selected RO device outside the simulation and keep its record."""
    f_fix, sigma = case.ro_devices[case.ro_index]
    counts, _ = ro.enroll_counts(f_fix, sigma, case.seed64(), gate=gate)
    result = vault.Vault(ro_config=case.vault.ro_config).enroll_ro(counts,
                                                                   case.enroll_words())
    assert result["status"] == "OK", result["status"]
    assert result["record"][0] == record.HEADER_RO
    case.record = list(result["record"])
    case.enrolled_codeword = result["codeword"]
    case.set(f"{name}.record", case.write_record(case.record))
    print(f"gen: {name}: offline RO enroll, record {case.values[f'{name}.record']}")


# Window: RO reconstructs that pass, one with a flipped offset bit and one of
# another device, all against an offline RO record
RO_WINDOW_FLIP = (8 + 6 * 7 + 1, 21)


def window_ro(case):
    case.vault.ro_config.update(source=1, gate=AGREE_GATE)
    gen_ro.ro_device(case, 0, 75)
    gen_ro.ro_device(case, 1, 76)
    gen_ro.use_ro_device(case, 0)
    ro_enroll_offline(case, "ronvm")
    runs = [(0, None), (0, None), (0, RO_WINDOW_FLIP), (1, None)]
    for index, (device, flip) in enumerate(runs):
        name = f"rwin{index}"
        gen_ro.use_ro_device(case, device)
        case.set(f"{name}.device", device)
        if flip:
            case.flip(*flip, name=f"{name}.flip")
        gen_ro.ro_reconstruct(case, name)
        if flip:
            case.record[flip[0]] ^= 1 << flip[1]
    case.set("ro_runs", len(runs))


# Wipe: an RO enroll and an RO reconstruct that passes

def wipe_ro(case):
    case.vault.ro_config.update(source=1, gate=AGREE_GATE)
    gen_ro.ro_device(case, 0, 142)
    gen_ro.ro_enroll(case, "roenroll")
    gen_ro.ro_reconstruct(case, "rorecon")


# Agreement

def outcome(result):
    if result["status"] == "ERR_HEALTH":
        return "health"
    if result["status"] == "OK":
        return f"trial{result['trial']}"
    return "failed"


def agree(case, groups):
    """Enroll each device once in the RTL, then reconstruct it several times."""
    words = []
    device = 0
    responses = 0
    tallies = {}
    for (label, enroll_mhz, reconstruct_mhz), seeds in groups:
        class0_max = STRESSED_CLASS0_MAX if label == "stressed" else ro.DEFAULTS["class0_max"]
        config = ro_config(enroll_mhz, class0_max)
        tally = dict.fromkeys(AGREE_OUTCOMES, 0)
        statuses = {}
        for seed, count in seeds:
            name = f"d{device}"
            case.vault.ro_config = dict(config)
            gen_ro.ro_device(case, device, seed, sigma_mhz=enroll_mhz)
            gen_ro.ro_registers(case, name)
            case.set(f"{name}.level", LEVELS.index(label))
            enrolled = gen_ro.ro_enroll(case, f"{name}.enroll")
            assert enrolled["status"] == "OK", (name, enrolled["status"])
            case.set(f"{name}.responses", count)

            # Reconstruct at the level's own noise
            f_fix, _ = case.ro_devices[device]
            sigma = ro.sigma_fixed(reconstruct_mhz)
            case.ro_devices[device] = (f_fix, sigma)
            case.set(f"{name}.sigma", sigma)
            for index in range(count):
                run = f"{name}.r{index}"
                result = gen_ro.ro_reconstruct(case, run)
                port = index % vault.PORTS
                case.derive(port, ROOT, EXPORTABLE | port, name=f"{run}.derive")
                case.sideload(port, port, name=f"{run}.sideload")
                case.set(f"{run}.words_at", len(words))
                words.extend(result["words"])
                tally[outcome(result)] += 1
                statuses[result["status"]] = statuses.get(result["status"], 0) + 1
            device += 1
            responses += count
        print(f"gen: ro_agree {label}: {len(seeds)} devices, {sum(tally.values())} "
              f"responses, statuses {statuses}, outcomes {tally}")
        tallies[label] = tally
    case.set("devices", device)
    case.set("responses", responses)
    with open(os.path.join(case.out, "rowords.hex"), "w") as handle:
        handle.writelines(f"{w:08x}\n" for w in words)
    print(f"gen: {len(words)} reconstruct words for the bit check")
    return tallies


def case_ro_agree(case, args):
    noisy = agree(case, AGREE_CI)["noisy"]

    # The noisy device must fail a decode and pass one at a later trial
    later = noisy["trial1"] + noisy["trial2"] + noisy["trial3"] + noisy["trial4"]
    assert noisy["failed"] > 0 and later > 0, noisy


def case_ro_agree_rest(case, args):
    agree(case, AGREE_REST)


CASES = {
    "ro_agree": case_ro_agree,
    "ro_agree_rest": case_ro_agree_rest,
}

# The rest draws more than the default entropy stream
ENTROPY_WORDS = {"ro_agree_rest": 16384}
