"""Cases of the masked Keccak tests: clears, keystream seed draws and derive leakage."""

from igp_model import block, keystream, vault
from igp_model.stats import threshold

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE

# Where a test stops a reconstruct, and how
STOP_ZEROIZE = 1
STOP_RESET = 2
STAGE_KDF = 1
STAGE_HMAC = 2
MASK_POINTS = (
    ("mz0", STOP_ZEROIZE, STAGE_KDF),
    ("mz1", STOP_ZEROIZE, STAGE_HMAC),
    ("mz2", STOP_RESET, STAGE_KDF),
    ("mz3", STOP_RESET, STAGE_HMAC),
)

# Commands whose keystream seed draw is held, and the seed word held
HOLD_ENROLL = 1
HOLD_RECONSTRUCT = 2
HOLD_DERIVE = 3
HOLD_POINTS = (
    ("hold0", HOLD_ENROLL, 0, False),
    ("hold1", HOLD_RECONSTRUCT, 3, False),
    ("hold2", HOLD_DERIVE, 0, False),
    ("hold3", HOLD_DERIVE, 5, False),
    ("hold4", HOLD_ENROLL, 2, True),
    ("hold5", HOLD_RECONSTRUCT, 0, True),
    ("hold6", HOLD_DERIVE, 4, True),
)

# Parent and child slots of the leakage runs, and the runs in each group
LEAK_PARENT = 4
LEAK_CHILD = 5
LEAK_RUNS = 250
LEAK_MOST_TESTS = 64
BOUND_SCALE = 1000000

# Stored parent of the refresh runs, and the derives made from it and from the root
REFRESH_PARENT = 0
REFRESH_DERIVES = 10
KEY_LANES = 4
# Parent key, label, policy and slot bytes and six zero bytes, in 64-bit lanes
DERIVE_LANES = (32 + 32 + 2 + 6) // 8


STATE_CHUNK = 256


def seed_state(case, name, offset):
    """Expect the generator state after the seed words at offset of a command."""
    at = case.values[f"{name}.entropy_at"] + offset
    state = keystream.warm_state(case.entropy[at:at + block.KS_SEED_WORDS])
    chunks = -(-keystream.INSTANCES * keystream.STATE_BITS // STATE_CHUNK)
    for index in range(chunks):
        case.set(f"{name}.stream{index}", (state >> (STATE_CHUNK * index)) & ((1 << STATE_CHUNK) - 1))
    case.set(f"{name}.streams", chunks)


def checked_root(case, name, slot):
    """Reconstruct, fill a slot from the root and fetch it on its port."""
    port = slot % vault.PORTS
    case.reconstruct(name)
    case.derive(slot, ROOT, EXPORTABLE | port, name=f"{name}.derive")
    case.sideload(port, slot, name=f"{name}.sideload")


def case_mask_zero(case, args):
    case.device(0, 251, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "ref", 0)
    for index, (name, stop, stage) in enumerate(MASK_POINTS):
        case.set(f"{name}.stop", stop)
        case.set(f"{name}.stage", stage)
        case.reconstruct(f"{name}.run")
        if stop == STOP_ZEROIZE:
            case.vault.zeroize()
        else:
            case.vault.reset()
        checked_root(case, f"{name}.after", index + 1)
    case.set("points", len(MASK_POINTS))


def case_derive_seed(case, args):
    case.device(0, 261, 0.15)
    case.enroll_offline("nvm")
    record = case.record

    # Refused before any root, then derives from the root and from a slot
    case.derive(0, ROOT, EXPORTABLE, name="refused")
    case.reconstruct("recon")
    seed_state(case, "recon", block.MSG_WORDS + block.SEED_WORDS)
    case.derive(0, ROOT, EXPORTABLE | 0, name="root")
    seed_state(case, "root", 0)
    case.sideload(0, 0, name="root.sideload")
    case.derive(1, ROOT, 0, name="parent")
    case.derive(2, 1, EXPORTABLE | 2, name="child")
    seed_state(case, "child", 0)
    case.sideload(2, 2, name="child.sideload")
    case.derive(3, 0, 0, name="bad_parent")
    case.check_vault("derived")

    # One seed word held in each command, then released or ended by a zeroize
    for index, (name, command, word, zeroize) in enumerate(HOLD_POINTS):
        case.set(f"{name}.command", command)
        case.set(f"{name}.word", word)
        case.set(f"{name}.zeroize", zeroize)
        run = f"{name}.run"
        if command == HOLD_ENROLL:
            case.enroll(run)
            case.set(f"{name}.held", case.values[f"{run}.entropy_at"] + block.MSG_WORDS
                     + block.SEED_WORDS + word)
            case.record = record
        elif command == HOLD_RECONSTRUCT:
            case.reconstruct(run)
            case.set(f"{name}.held", case.values[f"{run}.entropy_at"] + block.MSG_WORDS
                     + block.SEED_WORDS + word)
        else:
            case.derive(3, ROOT, EXPORTABLE | 3, name=run)
            case.set(f"{name}.held", case.values[f"{run}.entropy_at"] + word)
        if zeroize:
            case.vault.zeroize()
            checked_root(case, f"{name}.after", index % vault.PORTS)
        elif command == HOLD_DERIVE:
            case.sideload(3, 3, name=f"{name}.sideload")
    case.set("holds", len(HOLD_POINTS))


def case_derive_leak(case, args):
    case.device(0, 271, 0.15)
    case.enroll_offline("nvm")
    case.reconstruct("recon")

    # Fixed or random parent key, then a child of it with one label
    fixed_label = case.label()
    child_label = case.label()
    groups = [0] * LEAK_RUNS + [1] * LEAK_RUNS
    case.rng.shuffle(groups)
    for index, group in enumerate(groups):
        name = f"leak{index}"
        case.set(f"{name}.group", group)
        label = fixed_label if group == 0 else case.label()
        parent = case.vault.derive(LEAK_PARENT, ROOT, 0, label)
        child = case.vault.derive(LEAK_CHILD, LEAK_PARENT, EXPORTABLE, child_label)
        assert parent["status"] == child["status"] == "OK"
        case.set(f"{name}.label", sum(w << (32 * i) for i, w in enumerate(label)))
        case.set(f"{name}.key", vault.key_to_int(child["key"]))
    case.set("child.label", sum(w << (32 * i) for i, w in enumerate(child_label)))
    case.set("runs", len(groups))

    # Bonferroni bounds on |t| for every number of tests the run may make
    for tests in range(1, LEAK_MOST_TESTS + 1):
        case.set(f"bound{tests}", round(threshold(tests, LEAK_RUNS - 1) * BOUND_SCALE))
    print(f"gen: {LEAK_RUNS} runs with a fixed parent and {LEAK_RUNS} with a random one")


def case_derive_refresh(case, args):
    case.device(0, 281, 0.15)
    case.enroll_offline("nvm")
    case.reconstruct("recon")
    case.derive(REFRESH_PARENT, ROOT, 0, name="parent")

    # Repeated derives from the stored slot key, then from the root
    for group, parent in (("slot", REFRESH_PARENT), ("root", ROOT)):
        key = case.vault.root if parent == ROOT else case.vault.slots[parent]["key"]
        case.set(f"{group}.parent", parent)
        case.set(f"{group}.key", vault.key_to_int(key))
        for index in range(REFRESH_DERIVES):
            slot = 1 + index % (vault.SLOTS - 1)
            port = slot % vault.PORTS
            name = f"{group}{index}"
            result = case.derive(slot, parent, EXPORTABLE | port, name=name)
            assert result["status"] == "OK"
            case.sideload(port, slot, name=f"{name}.sideload")
    case.check_vault("end")
    case.set("derives", REFRESH_DERIVES)
    case.set("key_lanes", KEY_LANES)
    case.set("derive_lanes", DERIVE_LANES)
    print(f"gen: {REFRESH_DERIVES} derives from slot {REFRESH_PARENT} and {REFRESH_DERIVES} "
          "from the root")


# The leakage runs draw six seed words in each of 1,000 derives
ENTROPY_WORDS = {"derive_leak": 8192}

CASES = {
    "mask_zero": case_mask_zero,
    "derive_seed": case_derive_seed,
    "derive_leak": case_derive_leak,
    "derive_refresh": case_derive_refresh,
}
