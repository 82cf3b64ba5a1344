"""Cases of the zeroize under sideload traffic and of the free power acknowledges."""

from igp_model import record, ro, vault

import gen_ro

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE

# Zeroize under traffic: the engines of each variant, ports 1 and 3, then all four.
# Slot s is bound to port ports[s % len(ports)], so every slot is fetched.
ZEROIZE_VARIANTS = (("z2", (1, 3)), ("z4", (0, 1, 2, 3)))

# Acknowledge glitches in an idle block: cycles idle after the off-time of the last
# readout, and edges with the acknowledge high
SRAM_GLITCHES = ((300, 1), (1000, 2), (2000, 300), (700, 37), (1500, 2000))
RO_GLITCHES = ((300, 1), (2000, 2), (800, 300), (1200, 2000))

# Late acknowledges with PWR_TIMEOUT at 200: cycles from the request rise to the
# acknowledge rise, and edges with the acknowledge high
SRAM_LATE = ((520, 1), (700, 2), (880, 150), (1060, 200))
RO_LATE = ((520, 1), (1060, 200), (760, 57))


def key_check(case, name, port):
    """Derive an exportable key from the root and fetch it on its port."""
    case.derive(port, ROOT, EXPORTABLE | port, name=f"{name}.derive")
    case.sideload(port, port, name=f"{name}.sideload")


def ro_record(case, seed):
    """Select RO device 0 at the shortest gate and enroll it offline."""
    case.vault.ro_config.update(source=1, gate=ro.GATE_MIN)
    gen_ro.ro_device(case, 0, seed)
    f_fix, sigma = case.ro_devices[0]
    counts, _ = ro.enroll_counts(f_fix, sigma, case.seed64(), gate=ro.GATE_MIN)
    result = vault.Vault(ro_config=case.vault.ro_config).enroll_ro(counts, case.enroll_words())
    assert result["status"] == "OK", result["status"]
    assert result["record"][0] == record.HEADER_RO
    case.record = list(result["record"])
    case.set("ronvm.record", case.write_record(case.record))
    print(f"gen: ronvm: offline RO enroll, record {case.values['ronvm.record']}")


def case_zeroize_sideload(case, args):
    case.device(0, 241, 0.15)
    case.enroll_offline("nvm")

    # A zeroize without traffic
    case.reconstruct("zq.recon")
    case.derive(0, ROOT, EXPORTABLE, name="zq.slot")
    case.vault.zeroize()

    for prefix, ports in ZEROIZE_VARIANTS:
        case.set(f"{prefix}.ports", len(ports))
        for index, port in enumerate(ports):
            case.set(f"{prefix}.port{index}", port)
        case.reconstruct(f"{prefix}.recon")
        for slot in range(vault.SLOTS):
            port = ports[slot % len(ports)]
            name = f"{prefix}.slot{slot}"
            case.derive(slot, ROOT, EXPORTABLE | port, name=name)
            err, key = case.vault.sideload(port, slot)
            assert not err
            case.set(f"{name}.port", port)
            case.set(f"{name}.key", key)
        case.check_vault(f"{prefix}.full")

        # Every request from cycle 2 of the zeroize on gets an error acknowledge. The
        # zeroize ends, a reconstruct pushed under the traffic loads the root again,
        # and a derive gives its key on the first port
        case.vault.zeroize()
        case.reconstruct(f"{prefix}.after")
        key_check(case, f"{prefix}.after", ports[0])


def case_ack_glitch(case, args):
    case.device(0, 251, 0.15)
    case.enroll_offline("nvm")
    case.reconstruct("g.ref")
    for index, (idle, high) in enumerate(SRAM_GLITCHES):
        name = f"g{index}"
        case.set(f"{name}.idle", idle)
        case.set(f"{name}.high", high)
        case.reconstruct(f"{name}.run")
        key_check(case, f"{name}.run", index % vault.PORTS)
    case.set("g.count", len(SRAM_GLITCHES))

    ro_record(case, 252)
    gen_ro.ro_reconstruct(case, "rg.ref")
    for index, (idle, high) in enumerate(RO_GLITCHES):
        name = f"rg{index}"
        case.set(f"{name}.idle", idle)
        case.set(f"{name}.high", high)
        gen_ro.ro_reconstruct(case, f"{name}.run")
        key_check(case, f"{name}.run", index % vault.PORTS)
    case.set("rg.count", len(RO_GLITCHES))


def case_ack_late(case, args):
    case.device(0, 261, 0.15)
    case.enroll_offline("nvm")
    for index, (late, high) in enumerate(SRAM_LATE):
        name = f"l{index}"
        case.set(f"{name}.late", late)
        case.set(f"{name}.high", high)
        case.reconstruct(f"{name}.fail", fault="ERR_POWER")
        case.reconstruct(f"{name}.run")
        key_check(case, f"{name}.run", index % vault.PORTS)
    case.set("l.count", len(SRAM_LATE))

    ro_record(case, 262)
    for index, (late, high) in enumerate(RO_LATE):
        name = f"rl{index}"
        case.set(f"{name}.late", late)
        case.set(f"{name}.high", high)
        gen_ro.ro_reconstruct(case, f"{name}.fail", fault="ERR_POWER")
        gen_ro.ro_reconstruct(case, f"{name}.run")
        key_check(case, f"{name}.run", index % vault.PORTS)
    case.set("rl.count", len(RO_LATE))


CASES = {
    "zeroize_sideload": case_zeroize_sideload,
    "ack_glitch": case_ack_glitch,
    "ack_late": case_ack_late,
}
