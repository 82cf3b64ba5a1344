"""Cases of the keystream check test: generator deposits in busy and idle cycles."""

from igp_model import vault

ROOT = vault.PARENT_ROOT
EXPORTABLE = vault.POLICY_EXPORTABLE

# Deposits, one bit each
STREAM_ZERO = 1
STREAM_UNSEEDED = 2

# Where the deposit lands: the Keccak unit busy in an enroll, in a reconstruct window
# or in a derive, or the generator seeded and idle in a reconstruct readout
COMMAND_ENROLL = 1
COMMAND_WINDOW = 2
COMMAND_DERIVE = 3
COMMAND_READOUT = 4

# Keccak modes whose busy cycles a deposit counts
MODE_ANY = 0
MODE_DIGEST = 1
MODE_KDF = 2
MODE_HMAC = 3

# Command, deposit, Keccak mode and the busy cycle of that mode in the command. The
# window's deposits land in its digest, its KDF and its HMAC.
STREAM_POINTS = (
    (COMMAND_ENROLL, STREAM_ZERO, MODE_ANY, 100),
    (COMMAND_ENROLL, STREAM_UNSEEDED, MODE_ANY, 600),
    (COMMAND_WINDOW, STREAM_ZERO, MODE_DIGEST, 100),
    (COMMAND_WINDOW, STREAM_UNSEEDED, MODE_KDF, 300),
    (COMMAND_WINDOW, STREAM_ZERO, MODE_HMAC, 300),
    (COMMAND_DERIVE, STREAM_ZERO, MODE_ANY, 20),
    (COMMAND_DERIVE, STREAM_UNSEEDED, MODE_ANY, 60),
    (COMMAND_READOUT, STREAM_ZERO, MODE_ANY, 0),
    (COMMAND_READOUT, STREAM_UNSEEDED, MODE_ANY, 0),
)

# Deposits in the last busy cycle of a derive and in the one before it, counted back
# from the end of a reference derive, each with the engine of the derive's port asking
# for the slot from the given phase on, in busy cycles
END_POINTS = (
    (STREAM_ZERO, 0, 0),
    (STREAM_ZERO, 0, 1),
    (STREAM_ZERO, 0, 2),
    (STREAM_ZERO, 0, 3),
    (STREAM_UNSEEDED, 0, 0),
    (STREAM_ZERO, 1, 0),
    (STREAM_ZERO, 1, 1),
    (STREAM_ZERO, 1, 2),
    (STREAM_ZERO, 1, 3),
    (STREAM_UNSEEDED, 1, 0),
)
DERIVE_SLOT = 7
CHECKED_SLOTS = 6


def checked_root(case, name, slot):
    """Reconstruct, fill a slot from the root and fetch it on its port."""
    port = slot % vault.PORTS
    case.reconstruct(name)
    case.derive(slot, ROOT, EXPORTABLE | port, name=f"{name}.derive")
    case.sideload(port, slot, name=f"{name}.sideload")


def case_keystream(case, args):
    case.device(0, 291, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start", 1)

    for index, (command, deposit, mode, busy) in enumerate(STREAM_POINTS):
        name = f"ks{index}"
        run = f"{name}.run"
        case.set(f"{name}.command", command)
        case.set(f"{name}.deposit", deposit)
        case.set(f"{name}.mode", mode)
        case.set(f"{name}.busy", busy)

        # The fault zeroizes the vault, and a reset ends the fatal state
        if command == COMMAND_ENROLL:
            record = case.record
            case.enroll(run)
            case.record = record
            case.vault.zeroize()
        elif command == COMMAND_DERIVE:
            case.derive(DERIVE_SLOT, ROOT, EXPORTABLE | (DERIVE_SLOT % vault.PORTS), name=run)
            case.vault.zeroize()
        else:
            case.reconstruct(run, fault="ERR_FAULT")
        case.set(f"{run}.vault", case.vault.vault_status())
        case.vault.reset()

        # A clean enroll writes its record again after an enroll fault
        if command == COMMAND_ENROLL:
            case.enroll(f"{name}.enroll")
        checked_root(case, f"{name}.after", 1 + index % CHECKED_SLOTS)
    case.set("points", len(STREAM_POINTS))

    # Deposits in an idle block, then commands that must not set the cause
    checked_root(case, "idle.before", 3)
    checked_root(case, "idle.after", 4)
    print(f"gen: {len(STREAM_POINTS)} keystream deposits in commands and one in an idle block")


def case_keystream_end(case, args):
    case.device(0, 293, 0.15)
    case.enroll_offline("nvm")
    checked_root(case, "start", 1)
    for index, (deposit, back, phase) in enumerate(END_POINTS):
        name = f"ke{index}"
        run = f"{name}.run"
        case.set(f"{name}.deposit", deposit)
        case.set(f"{name}.back", back)
        case.set(f"{name}.phase", phase)
        result = case.derive(DERIVE_SLOT, ROOT, EXPORTABLE | (DERIVE_SLOT % vault.PORTS), name=run)
        case.set(f"{run}.key", vault.key_to_int(result["key"]))
        case.vault.zeroize()
        case.set(f"{run}.vault", case.vault.vault_status())
        case.vault.reset()
        checked_root(case, f"{name}.after", 1 + index % CHECKED_SLOTS)
    case.set("points", len(END_POINTS))
    print(f"gen: {len(END_POINTS)} keystream deposits at the end of a derive")


CASES = {"keystream": case_keystream, "keystream_end": case_keystream_end}
