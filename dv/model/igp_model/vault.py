# Command-level model of the key vault

from . import block
from .block import STATUS

OP_ENROLL = 1
OP_RECONSTRUCT = 2
OP_DERIVE = 3
OP_LOCK = 4
OP_ATTEST_KEY = 5
OP_ATTEST_SIGN = 6
OP_MEASURE = 7
PARENT_ROOT = 8
SLOTS = 8
PORTS = 4

POLICY_PORT = 0x3
POLICY_EXPORTABLE = 0x4
POLICY_LOCK = 0x8


def push_accepted(opcode, parent=0):
    """Return whether CMD accepts a push with these fields (queue state aside)."""
    if opcode not in (OP_ENROLL, OP_RECONSTRUCT, OP_DERIVE, OP_LOCK, OP_ATTEST_KEY,
                      OP_ATTEST_SIGN, OP_MEASURE):
        return False
    return opcode != OP_DERIVE or 0 <= parent <= PARENT_ROOT


def result_word(opcode, status):
    """Return the RESULT register value of a posted result."""
    return (1 << 31) | ((opcode & 0xF) << 8) | STATUS[status]


def key_to_int(key):
    """Key byte i sits in bits 8i+7 to 8i."""
    return int.from_bytes(key, "little")


class Vault:
    """Root key, eight slots and the lock, changed by commands in order."""

    def __init__(self, health_limits=block.HEALTH_DEFAULTS, ro_config=block.RO_DEFAULTS):
        self.health_limits = dict(health_limits)
        self.ro_config = dict(ro_config)
        self.reset()

    def reset(self):
        self.locked = False
        self.fatal = False
        self.zeroize()

    def accepts(self, opcode, parent=0):
        """Return whether a push is accepted, queue state aside."""
        return not self.fatal and push_accepted(opcode, parent)

    def zeroize(self):
        """Clear the root and every slot. The lock and the fatal state are kept."""
        self.root = None
        self.slots = [None] * SLOTS

    # Commands, each returning a dict with at least status and code

    def enroll(self, readouts16, entropy_words, fault=None):
        self._check_accepting()
        if self.locked:
            return _refused()
        if fault:
            return self._fault(fault)
        return block.enroll(readouts16, entropy_words, self.health_limits)

    def enroll_ro(self, counts, entropy_words, fault=None):
        """Enroll from an RO readout, counts[94][16][64]."""
        self._check_accepting()
        if self.locked:
            return _refused()
        if fault:
            return self._fault(fault)
        return block.enroll_ro(counts, entropy_words, self.health_limits, self.ro_config)

    def reconstruct(self, readout, record_words, entropy_words, fault=None):
        self._check_accepting()
        if self.locked:
            return _refused()
        self.root = None
        if fault:
            return self._fault(fault)
        result = block.reconstruct(readout, record_words, entropy_words, self.health_limits)
        if result["status"] == "OK":
            self.root = result["k_root"]
        return result

    def reconstruct_ro(self, counts, record_words, entropy_words, fault=None):
        """Reconstruct from an RO readout, counts[94][64]."""
        self._check_accepting()
        if self.locked:
            return _refused()
        self.root = None
        if fault:
            return self._fault(fault)
        result = block.reconstruct_ro(counts, record_words, entropy_words, self.health_limits,
                                      self.ro_config)
        if result["status"] == "OK":
            self.root = result["k_root"]
        return result

    def _fault(self, status):
        """Post an injected failure. ERR_FAULT is fatal and zeroizes the vault."""
        result = _fault(status)
        if status == "ERR_FAULT":
            self.fatal = True
            self.zeroize()
        return result

    def _check_accepting(self):
        # A push after a fatal alert is refused, so no command can run
        if self.fatal:
            raise ValueError("command pushed after a fatal alert")

    def derive(self, slot, parent, policy, label_words, entropy_words=None):
        """Derive into a slot. A derive that passes its checks draws the keystream seed.

        The seed words never change the key, so entropy_words may be left out.
        """
        self._check_accepting()
        status = self.derive_status(slot, parent)
        if status != "OK":
            return {"status": status, "code": STATUS[status], "entropy_used": 0}
        if entropy_words is not None:
            block.EntropySource(entropy_words).draw(block.KS_SEED_WORDS)
        parent_key = self.root if parent == PARENT_ROOT else self.slots[parent]["key"]
        key = block.derive(parent_key, label_words, policy & 0xF, slot)
        self.slots[slot] = {"key": key, "policy": policy & 0xF}
        return {"status": "OK", "code": STATUS["OK"], "entropy_used": block.KS_SEED_WORDS,
                "key": key}

    def derive_status(self, slot, parent):
        """Apply the derive checks in their fixed order."""
        if self.locked:
            return "ERR_LOCKED"
        target = self.slots[slot]
        if target is not None and target["policy"] & POLICY_LOCK:
            return "ERR_SLOT_LOCKED"
        if parent != PARENT_ROOT:
            source = self.slots[parent]
            if parent == slot or source is None or source["policy"] & POLICY_EXPORTABLE:
                return "ERR_PARENT"
        elif self.root is None:
            return "ERR_NO_ROOT"
        return "OK"

    def lock(self):
        self._check_accepting()
        self.locked = True
        return {"status": "OK", "code": STATUS["OK"], "entropy_used": 0}

    def apply(self, command, **inputs):
        """Run one command dict (opcode, slot, parent, policy, label).

        An enroll or reconstruct with counts given takes the RO array.
        """
        opcode = command["opcode"]
        if opcode == OP_ENROLL and "counts" in inputs:
            return self.enroll_ro(inputs["counts"], inputs["entropy"], inputs.get("fault"))
        if opcode == OP_ENROLL:
            return self.enroll(inputs["readouts"], inputs["entropy"], inputs.get("fault"))
        if opcode == OP_RECONSTRUCT and "counts" in inputs:
            return self.reconstruct_ro(inputs["counts"], inputs["record"], inputs["entropy"],
                                       inputs.get("fault"))
        if opcode == OP_RECONSTRUCT:
            return self.reconstruct(inputs["readout"], inputs["record"], inputs["entropy"],
                                    inputs.get("fault"))
        if opcode == OP_DERIVE:
            return self.derive(command["slot"], command["parent"], command["policy"],
                               command.get("label", [0] * 8), inputs.get("entropy"))
        if opcode == OP_LOCK:
            return self.lock()
        raise ValueError(f"opcode {opcode} is refused at the push")

    # Sideload and register views

    def sideload(self, port, slot, zeroizing=False):
        """Return (err, key as a 256-bit integer) of one acknowledge."""
        entry = self.slots[slot]
        granted = (
            not zeroizing
            and entry is not None
            and entry["policy"] & POLICY_EXPORTABLE
            and entry["policy"] & POLICY_PORT == port
        )
        if not granted:
            return 1, 0
        return 0, key_to_int(entry["key"])

    def vault_status(self):
        valid = sum(1 << s for s in range(SLOTS) if self.slots[s] is not None)
        locked = sum(1 << s for s in range(SLOTS)
                     if self.slots[s] is not None and self.slots[s]["policy"] & POLICY_LOCK)
        return valid | (locked << 8) | ((self.root is not None) << 16)

    def slot_policy(self):
        return sum((entry["policy"] if entry else 0) << (4 * s)
                   for s, entry in enumerate(self.slots))


def _refused():
    return {"status": "ERR_LOCKED", "code": STATUS["ERR_LOCKED"], "entropy_used": 0,
            "k_root": None}


def _fault(status):
    if status not in ("ERR_POWER", "ERR_BUS", "ERR_FAULT"):
        raise ValueError(f"{status} is not an injected fault")
    return {"status": status, "code": STATUS[status], "entropy_used": None, "k_root": None}
