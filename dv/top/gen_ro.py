"""Cases of the ring-oscillator tests."""

import os

from igp_model import block, record, ro, vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE
ENROLL_WORDS = block.ENROLL_WORDS
RECONSTRUCT_WORDS = block.DRAW_WORDS

# NVM bases of the RO record and of the SRAM record when a test keeps both
RO_BASE = 0x0004_0000
SRAM_BASE = 0x0005_0000

RO_REGISTERS = ("ctrl", "thresh_lo", "thresh_hi", "window_min", "window_max")
RO_ADDRESSES = (0x080, 0x084, 0x088, 0x08C, 0x090)


# Devices and configuration

def ro_device(case, index, seed, dead=(), saturated=(), equal=False,
              sigma_mhz=ro.SIGMA_NOISE_MHZ):
    """Write the frequencies of one RO device to ro<index>.hex and select it."""
    if equal:
        f_fix = ro.all_equal_device()
    else:
        f_fix = ro.make_device(seed)
    if dead:
        f_fix = ro.with_dead(f_fix, dead)
    if saturated:
        f_fix = ro.with_saturated(f_fix, saturated)
    sigma = ro.sigma_fixed(sigma_mhz)
    ro.write_hex(f_fix, os.path.join(case.out, f"ro{index}.hex"))
    if not hasattr(case, "ro_devices"):
        case.ro_devices = {}
    case.ro_devices[index] = (f_fix, sigma)
    case.ro_index = index
    case.set(f"rodev{index}.sigma", sigma)
    kind = "all equal" if equal else f"seed {seed}"
    print(f"gen: RO device {index}, {kind}, noise sigma {sigma_mhz} MHz ({sigma:#x}), "
          f"{len(dead)} dead and {len(saturated)} saturated oscillators")


def use_ro_device(case, index):
    case.ro_index = index


def set_gate(case, gate):
    case.vault.ro_config["gate"] = gate


def ro_registers(case, prefix, config=None):
    """Note the five RO register values of a configuration, the model's by default."""
    config = case.vault.ro_config if config is None else config
    for name, value in zip(RO_REGISTERS, ro.registers(config)):
        case.set(f"{prefix}.{name}", value)


def reset_registers(case, prefix):
    ro_registers(case, prefix, ro.config_from_registers())


# Commands

def ro_enroll(case, name, fault=None):
    """Enroll from the selected RO device, with its readout counted in the model."""
    f_fix, sigma = case.ro_devices[case.ro_index]
    gate = case.vault.ro_config["gate"]
    seed = case.seed64()
    case.set(f"{name}.seed", seed)
    case.set(f"{name}.gate", gate)
    words = case.take_entropy(name, ENROLL_WORDS)
    counts, _ = ro.enroll_counts(f_fix, sigma, seed, gate=gate)
    result = case.vault.enroll_ro(counts, words, fault)
    case.set(f"{name}.status", result["code"])
    case.set(f"{name}.vault", case.vault.vault_status())
    if result["entropy_used"] is not None:
        case.set(f"{name}.entropy_used", result["entropy_used"])
    detail = ""
    if "sums" in result:
        ties = sum(1 for s in result["sums"] if s == 0)
        case.set(f"{name}.ties", ties)
        detail = (f", {ties} ties, {result['ones']} ones, {result['stuck']} stuck words, "
                  f"{result['class0']} class 0 bits, {result['window']} counts outside the window")
    if result["status"] == "OK":
        case.record = list(result["record"])
        case.set(f"{name}.record", case.write_record(case.record))
    print(f"gen: {name}: RO enroll at gate {gate} {result['status']}{detail}")
    return result


def ro_reconstruct(case, name, fault=None):
    """Reconstruct from the selected RO device and the model's current record."""
    f_fix, sigma = case.ro_devices[case.ro_index]
    gate = case.vault.ro_config["gate"]
    seed = case.seed64()
    case.set(f"{name}.seed", seed)
    case.set(f"{name}.gate", gate)
    words = case.take_entropy(name, RECONSTRUCT_WORDS)
    counts, _ = ro.reconstruct_counts(f_fix, sigma, seed, gate=gate)
    result = case.vault.reconstruct_ro(counts, case.record, words, fault)
    case.set(f"{name}.status", result["code"])
    case.set(f"{name}.vault", case.vault.vault_status())
    if result["entropy_used"] is not None:
        case.set(f"{name}.entropy_used", result["entropy_used"])
    detail = ""
    if "ones" in result:
        detail = f", {result['ones']} ones, {result['window']} counts outside the window"
    trials = case.decode_fields(name, result)
    if trials is not None:
        detail += f", first passing trials {trials}"
    print(f"gen: {name}: RO reconstruct at gate {gate} {result['status']}{detail}")
    return result


def key_check(case, name, port):
    """Derive an exportable key from the root and fetch it on its port."""
    case.derive(port, ROOT, EXPORTABLE | port, name=f"{name}.derive")
    case.sideload(port, port, name=f"{name}.sideload")


def ro_checked(case, name, port):
    result = ro_reconstruct(case, name)
    key_check(case, name, port)
    return result


def sram_checked(case, name, port):
    result = case.reconstruct(name)
    key_check(case, name, port)
    return result


# RO_CTRL writes of the refusal check: value and byte strobes
GATE_WRITES = (
    (0x02330000, 0xF),
    (0x02330901, 0xF),
    (0x02330D01, 0xF),
    (0x02330F01, 0xF),
    (0x00000900, 0x2),
    (0x00000000, 0x1),
    (0x00000000, 0x0),
    (0x00000000, 0xD),
    (0x01FF0B00, 0xF),
    (0x00000C00, 0x2),
    (0xFFFF0AFF, 0xF),
)

# Writes of every RO register while a command runs
BUSY_VALUES = (0x01000B00, 0x00400020, 0x00000100, 0x00008000, 0x000F0000)


def case_ro(case, args):
    # An SRAM device and its record, kept at SRAM_BASE
    case.device(0, 171, 0.15)
    case.enroll_offline("sram")
    sram_record = case.record
    reset_registers(case, "reset")
    case.vault.ro_config["source"] = 1

    # RO enroll and reconstruct at the shortest gate
    ro_device(case, 0, 172)
    set_gate(case, ro.GATE_MIN)
    ro_enroll(case, "en")
    ro_record = case.record
    ro_checked(case, "rc", 0)

    # SRAM and RO commands alternating
    for index in range(4):
        name = f"alt{index}"
        if index % 2 == 0:
            case.record = sram_record
            sram_checked(case, name, index)
        else:
            case.record = ro_record
            ro_checked(case, name, index)

    # A record of one source reconstructed with the other source selected
    case.record = ro_record
    case.reconstruct("x_sram")
    case.record = sram_record
    ro_reconstruct(case, "x_ro")
    case.record = ro_record

    # The gate alone changed since the enroll
    for gate in (ro.GATE_MAX, ro.GATE_MAX - 1):
        set_gate(case, gate)
        ro_checked(case, f"g{gate}", gate % 4)
    set_gate(case, ro.GATE_MIN)

    # RO register writes while a reconstruct runs are refused
    ro_registers(case, "busy.before")
    for index, value in enumerate(BUSY_VALUES):
        case.set(f"busy.w{index}.addr", RO_ADDRESSES[index])
        case.set(f"busy.w{index}.value", value)
    ro_checked(case, "busy", 1)

    # RO_CTRL gate writes, refused outside 10 to 12 after the byte strobes
    ctrl = ro.registers(case.vault.ro_config)[0]
    case.set("gw.start", ctrl)
    for index, (value, strobes) in enumerate(GATE_WRITES):
        accepted, new = ro.written_ro_ctrl(ctrl, value, strobes)
        name = f"gw{index}"
        case.set(f"{name}.value", value)
        case.set(f"{name}.strobes", strobes)
        case.set(f"{name}.refused", not accepted)
        case.set(f"{name}.after", new)
        print(f"gen: {name}: RO_CTRL {ctrl:08x} written with {value:08x} strobes {strobes:x}: "
              f"{'accepted' if accepted else 'refused'}, {new:08x}")
        ctrl = new
    case.set("gw.count", len(GATE_WRITES))
    case.vault.ro_config = ro.config_from_registers(ctrl)
    ro_registers(case, "gw.end")

    # An acknowledge that never comes, then a reconstruct that passes
    set_gate(case, ro.GATE_MIN)
    case.vault.ro_config["source"] = 1
    ro_reconstruct(case, "never", fault="ERR_POWER")
    ro_checked(case, "never.after", 2)


# Oscillators broken in the health cases
DEAD_OSCILLATOR = ro.oscillator(77, 13, 1)
SATURATED_OSCILLATOR = ro.oscillator(70, 30, 0)


def failing_test(case, result):
    """Name the one RO health test that fails an enroll, so each case checks one."""
    limits = case.vault.health_limits
    failed = []
    if result["window"]:
        failed.append("window")
    if not limits["hw_min"] <= result["ones"] <= limits["hw_max"]:
        failed.append("bias")
    if result["stuck"] > limits["stuck_max"]:
        failed.append("stuck")
    if result["class0"] > case.vault.ro_config["class0_max"]:
        failed.append("class0")
    return failed


def case_ro_health(case, args):
    set_gate(case, ro.GATE_MIN)
    ro_device(case, 0, 181, dead=[DEAD_OSCILLATOR])
    case.set("dead.oscillator", DEAD_OSCILLATOR)
    cases = [("dead", ro_enroll(case, "dead"), "window")]
    ro_device(case, 1, 182, saturated=[SATURATED_OSCILLATOR])
    case.set("sat.oscillator", SATURATED_OSCILLATOR)
    cases.append(("sat", ro_enroll(case, "sat"), "window"))
    ro_device(case, 2, 0, equal=True)
    cases.append(("equal", ro_enroll(case, "equal"), "class0"))

    # Lower the class 0 limit of a healthy device to one below its class 0 count,
    # with its ties alone still within the limit
    ro_device(case, 3, 183)
    f_fix, sigma = case.ro_devices[3]
    state = case.rng.bit_generator.state
    seed = case.seed64()
    case.rng.bit_generator.state = state
    counts, _ = ro.enroll_counts(f_fix, sigma, seed, gate=case.vault.ro_config["gate"])
    preview = vault.Vault(ro_config=case.vault.ro_config).enroll_ro(counts, [0] * ENROLL_WORDS)
    ties = sum(1 for s in preview["sums"] if s == 0)
    limit = preview["class0"] - 1
    assert ties <= limit, (ties, limit)
    print(f"gen: limit: class 0 limit lowered to {limit}, {ties} ties")
    case.vault.ro_config["class0_max"] = limit
    case.set("limit.class0_max", limit)
    cases.append(("limit", ro_enroll(case, "limit"), "class0"))
    for name, result, test in cases:
        if name != "limit":
            case.vault.ro_config["class0_max"] = ro.DEFAULTS["class0_max"]
        failed = failing_test(case, result)
        print(f"gen: {name}: {result['status']}, failing {', '.join(failed)}")
        assert result["status"] == "ERR_HEALTH" and failed == [test], (name, failed)
        case.vault.ro_config["class0_max"] = limit
    case.vault.ro_config["class0_max"] = ro.DEFAULTS["class0_max"]


def case_ro_abort(case, args):
    set_gate(case, ro.GATE_MIN)
    ro_device(case, 0, 191)

    # Offline RO enroll, the record for every reconstruct
    name = "nvm"
    f_fix, sigma = case.ro_devices[0]
    counts, _ = ro.enroll_counts(f_fix, sigma, case.seed64(), gate=ro.GATE_MIN)
    result = vault.Vault(ro_config=case.vault.ro_config).enroll_ro(counts, case.enroll_words())
    assert result["status"] == "OK", result["status"]
    assert result["record"][0] == record.HEADER_RO
    case.record = list(result["record"])
    case.set(f"{name}.record", case.write_record(case.record))
    print(f"gen: {name}: offline RO enroll, record {case.values[f'{name}.record']}")
    ro_record = case.record

    ro_checked(case, "ref", 0)

    # Zeroize in a gate and in the count reads of a reconstruct, and in an enroll gate
    for prefix, port in (("zg", 1), ("zr", 2)):
        ro_reconstruct(case, f"{prefix}.run")
        case.vault.zeroize()
        ro_checked(case, f"{prefix}.after", port)
    ro_enroll(case, "ze.run")
    case.record = ro_record
    case.vault.zeroize()
    ro_checked(case, "ze.after", 3)

    # Reset in a gate and in the count reads of a reconstruct
    for prefix, port in (("rg", 0), ("rr", 1)):
        ro_reconstruct(case, f"{prefix}.run")
        case.vault.reset()
        ro_checked(case, f"{prefix}.after", port)
    reset_registers(case, "reset")


CASES = {
    "ro": case_ro,
    "ro_health": case_ro_health,
    "ro_abort": case_ro_abort,
}
