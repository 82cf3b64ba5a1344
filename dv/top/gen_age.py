"""Cases of the anti-aging tests."""

import os

from igp_model import aging, block
from igp_model.vault import PARENT_ROOT, POLICY_EXPORTABLE

ENROLL_WORDS = block.ENROLL_WORDS
READOUTS = 16
STUCK_WORD = 0x5A5AC3C3

# AGE_CTRL of each command: enable, dwell
SETTINGS = {
    "en": (True, 0),
    "rc": (True, 0),
    "off": (False, 500),
    "dwell": (True, 1000),
    "dwell_max": (True, aging.DWELL_MAX),
    "busy": (True, 100),
    "zero": (True, 64),
    "stuck": (True, 0),
    "after": (True, 0),
}

# Values written while the busy enroll runs, each refused
BUSY_WRITES = ((False, 4000), (True, 0))


def write_plan(case, name, readouts):
    """Write the model's writes of a command's readouts into writes<k>.hex."""
    enable, dwell = SETTINGS[name]
    index = getattr(case, "write_files", 0)
    case.write_files = index + 1
    plans = aging.command_writes(readouts, enable)
    with open(os.path.join(case.out, f"writes{index}.hex"), "w") as handle:
        for plan in plans:
            handle.writelines(f"{address:02x} {data:08x}\n" for address, data in plan)
    case.set(f"{name}.writes", index)
    case.set(f"{name}.write_count", sum(len(plan) for plan in plans))
    case.set(f"{name}.readouts", len(readouts))
    case.set(f"{name}.age_ctrl", aging.age_ctrl(enable, dwell))
    case.set(f"{name}.age_enable", enable)
    case.set(f"{name}.age_dwell", dwell)
    print(f"gen: {name}: {sum(len(plan) for plan in plans)} writes in {len(readouts)} readouts, "
          f"AGE_CTRL {aging.age_ctrl(enable, dwell):08x}")


def age_enroll(case, name):
    case.enroll(name)
    write_plan(case, name, case.readouts(READOUTS, case.values[f"{name}.seed"]))


def age_reconstruct(case, name, readout=None):
    result = case.reconstruct(name, readout=readout)
    if readout is None:
        readout = case.readouts(1, case.values[f"{name}.seed"])[0]
    write_plan(case, name, [readout])
    return result


def key_check(case, name, port):
    """Derive an exportable key from the root and fetch it on its port."""
    case.derive(port, PARENT_ROOT, POLICY_EXPORTABLE | port, name=f"{name}.derive")
    case.sideload(port, port, name=f"{name}.sideload")


def case_age(case, args):
    case.device(0, 151, 0.15)

    # AGE_CTRL unwritten since reset: an enroll, then a reconstruct from its record
    age_enroll(case, "en")
    age_reconstruct(case, "rc")
    key_check(case, "rc", 0)

    # AGE_CTRL with every bit written and with one byte strobe
    case.set("reg.reset", aging.AGE_CTRL_RESET)
    case.set("reg.all_ones", aging.written_age_ctrl(aging.AGE_CTRL_RESET, 0xFFFFFFFF))
    case.set("reg.strobed", aging.written_age_ctrl(case.values["reg.all_ones"], 0x00AB0000, 0x4))

    # Enable clear, a dwell, the longest dwell
    age_reconstruct(case, "off")
    key_check(case, "off", 1)
    age_reconstruct(case, "dwell")
    age_reconstruct(case, "dwell_max")
    key_check(case, "dwell_max", 2)

    # Refused AGE_CTRL writes while an enroll runs
    age_enroll(case, "busy")
    for index, (enable, dwell) in enumerate(BUSY_WRITES):
        case.set(f"busy.refused{index}", aging.age_ctrl(enable, dwell))

    # Health failures are written back and held like a passing readout
    age_reconstruct(case, "zero", readout=[0] * aging.WORDS)
    case.set("stuck.word", STUCK_WORD)
    name = "stuck"
    case.set(f"{name}.seed", case.seed64())
    result = case.vault.enroll([[STUCK_WORD] * aging.WORDS] * READOUTS,
                               case.take_entropy(name, ENROLL_WORDS))
    case.set(f"{name}.status", result["code"])
    print(f"gen: {name}: enroll {result['status']}")
    write_plan(case, name, [[STUCK_WORD] * aging.WORDS] * READOUTS)

    # Back to the reset values
    age_reconstruct(case, "after")
    key_check(case, "after", 3)


CASES = {"age": case_age}
