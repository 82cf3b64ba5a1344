#!/usr/bin/env python3
"""Write the inputs and the model's expected values of one top-level test."""

import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from igp_model import block, record, sram, vault  # noqa: E402
from igp_model.block import STATUS  # noqa: E402
from igp_model.health import health  # noqa: E402

import gen_ack  # noqa: E402
import gen_age  # noqa: E402
import gen_attest  # noqa: E402
import gen_age_abort  # noqa: E402
import gen_keystream  # noqa: E402
import gen_mask  # noqa: E402
import gen_gc  # noqa: E402
import gen_pair  # noqa: E402
import gen_reset_mid  # noqa: E402
import gen_ro  # noqa: E402
import gen_ro_cover  # noqa: E402
import gen_ro_top  # noqa: E402
import gen_status_fault  # noqa: E402

MASK64 = (1 << 64) - 1
RECONSTRUCT_WORDS = block.DRAW_WORDS
ENROLL_WORDS = block.ENROLL_WORDS
KS_SEED_WORDS = block.KS_SEED_WORDS
SEED_AT = block.MSG_WORDS + block.SEED_WORDS

KIND_DERIVE = 1
KIND_SIDELOAD = 2
KIND_LOCK = 3
KIND_RECONSTRUCT = 4
KIND_ENROLL = 5
KIND_VAULT = 6
KIND_FLIP = 7
KIND_DEVICE = 8

EXPORTABLE = vault.POLICY_EXPORTABLE
LOCK = vault.POLICY_LOCK
ROOT = vault.PARENT_ROOT


class Case:
    """Inputs, model state and expected values of one test."""

    def __init__(self, out, seed, entropy_words=4096):
        self.out = out
        self.rng = np.random.default_rng([0x70B, seed])
        self.pool = self.words(entropy_words)
        self.pool_next = 0
        self.seed_rng = np.random.default_rng([0x70B, seed, 0x5EED])
        self.entropy = []
        self.values = {}
        self.vault = vault.Vault()
        self.devices = {}
        self.device_index = None
        self.record = None
        self.records = 0
        self.lists = {}

    # Random inputs

    def words(self, count):
        return [int(w) for w in self.rng.integers(0, 1 << 32, count, dtype=np.uint64)]

    def seed_words(self):
        return [int(w) for w in self.seed_rng.integers(0, 1 << 32, KS_SEED_WORDS,
                                                       dtype=np.uint64)]

    def enroll_words(self):
        """Entropy words of an offline enroll."""
        return self.with_seed(self.words(ENROLL_WORDS - KS_SEED_WORDS))

    def with_seed(self, words):
        # Insert the keystream seed from a generator of its own, so that the message,
        # mask and tie words, and every seed drawn after them, are those of the
        # stream without a seed draw. Records, readouts and trials then stay as they were.
        return words[:SEED_AT] + self.seed_words() + words[SEED_AT:]

    def seed64(self):
        value = 0
        while value == 0:
            value = int(self.rng.integers(0, 1 << 63, dtype=np.uint64)) * 2 + 1
        return value & MASK64

    def label(self):
        return self.words(8)

    def set(self, name, value):
        self.values[name] = int(value)

    def step(self, listname, kind):
        """Return the name of a new step of a step list."""
        index = self.lists.get(listname, 0)
        self.lists[listname] = index + 1
        name = f"{listname}.{index}"
        self.set(f"{name}.kind", kind)
        return name

    # Devices and records

    def device(self, index, seed, error, listname=None):
        p16 = sram.to_p16(sram.make_device(seed, error=error))
        self.devices[index] = [int(v) for v in p16]
        with open(os.path.join(self.out, f"prob{index}.hex"), "w") as handle:
            handle.writelines(f"{int(v):04x}\n" for v in p16)
        self.device_index = index
        if listname:
            self.set(f"{self.step(listname, KIND_DEVICE)}.device", index)
        print(f"gen: device {index} seed {seed} mean error {error}")

    def biased_device(self, index, p16):
        """Write a device whose every cell has the same one-probability."""
        self.devices[index] = [p16] * sram.CELLS
        with open(os.path.join(self.out, f"prob{index}.hex"), "w") as handle:
            handle.writelines(f"{p16:04x}\n" for _ in range(sram.CELLS))
        self.device_index = index
        print(f"gen: device {index} with every cell at one-probability {p16 / 65536}")

    def use_device(self, index, listname=None):
        self.device_index = index
        if listname:
            self.set(f"{self.step(listname, KIND_DEVICE)}.device", index)

    def readouts(self, count, seed):
        return sram.prng_readouts(self.devices[self.device_index], count, seed)

    def write_record(self, words):
        index = self.records
        self.records += 1
        with open(os.path.join(self.out, f"record{index}.hex"), "w") as handle:
            handle.writelines(f"{w:08x}\n" for w in words)
        return index

    def fixed_readout(self, words):
        """Write a readout that the SRAM model returns at every power-up."""
        index = self.fixed_readouts = getattr(self, "fixed_readouts", -1) + 1
        with open(os.path.join(self.out, f"readout{index}.hex"), "w") as handle:
            handle.writelines(f"{w:08x}\n" for w in words)
        return index

    def enroll_offline(self, name):
        """Enroll outside the simulation and return the record index for NVM."""
        readouts = self.readouts(16, self.seed64())
        result = block.enroll(readouts, self.enroll_words())
        assert result["status"] == "OK", result["status"]
        self.codeword = result["codeword"]
        self.record = list(result["record"])
        index = self.write_record(self.record)
        self.set(f"{name}.record", index)
        print(f"gen: {name}: offline enroll, record {index}")
        return index

    # Commands

    def take_entropy(self, name, count):
        """Append the words of one command to the stream and return them.

        A derive takes only its keystream seed. An enroll or reconstruct takes
        the rest from the pool and gets its seed after the mask seed words.
        """
        at = len(self.entropy)
        if count == KS_SEED_WORDS:
            words = self.seed_words()
        else:
            start = self.pool_next
            self.pool_next += count - KS_SEED_WORDS
            if self.pool_next > len(self.pool):
                raise ValueError("entropy stream too short")
            words = self.with_seed(self.pool[start:self.pool_next])
        self.entropy.extend(words)
        self.set(f"{name}.entropy_at", at)
        return words

    def enroll(self, name=None, listname=None, fault=None):
        name = name or self.step(listname, KIND_ENROLL)
        seed = self.seed64()
        self.set(f"{name}.seed", seed)
        words = self.take_entropy(name, ENROLL_WORDS)
        result = self.vault.enroll(self.readouts(16, seed), words, fault)
        self.set(f"{name}.status", result["code"])
        if result["entropy_used"] is not None:
            self.set(f"{name}.entropy_used", result["entropy_used"])
        if result["status"] == "OK":
            self.record = list(result["record"])
            self.set(f"{name}.record", self.write_record(self.record))
        print(f"gen: {name}: enroll {result['status']}")
        return result

    def reconstruct(self, name=None, listname=None, readout=None, fault=None):
        name = name or self.step(listname, KIND_RECONSTRUCT)
        seed = self.seed64()
        self.set(f"{name}.seed", seed)
        words = self.take_entropy(name, RECONSTRUCT_WORDS)
        if readout is None:
            readout = self.readouts(1, seed)[0]
        result = self.vault.reconstruct(readout, self.record, words, fault)
        self.set(f"{name}.status", result["code"])
        self.set(f"{name}.vault", self.vault.vault_status())
        trial = self.decode_fields(name, result)
        print(f"gen: {name}: reconstruct {result['status']}"
              + ("" if trial is None else f", first passing trials {trial}"))
        return result

    def decode_fields(self, name, result):
        """Note the first passing trial and the pass flags of both levels of a decode."""
        if result.get("level1") is None:
            return None
        self.set(f"{name}.trial", result["trial1"])
        self.set(f"{name}.trial1", result["trial1"])
        passed = sum(1 << t for t, ok in enumerate(result["level1"]["passed"]) if ok)
        if result["level2"] is not None:
            passed |= sum(1 << (block.CODE.trials + t)
                          for t, ok in enumerate(result["level2"]["passed"]) if ok)
        if result["trial2"] is not None:
            self.set(f"{name}.trial2", result["trial2"])
        self.set(f"{name}.passed", passed)
        return (result["trial1"], result["trial2"])

    def derive(self, slot, parent, policy, name=None, listname=None):
        name = name or self.step(listname, KIND_DERIVE)
        label = self.label()
        words = self.take_entropy(name, KS_SEED_WORDS)
        result = self.vault.derive(slot, parent, policy, label, words)
        self.set(f"{name}.entropy_used", result["entropy_used"])
        self.set(f"{name}.slot", slot)
        self.set(f"{name}.parent", parent)
        self.set(f"{name}.policy", policy)
        self.set(f"{name}.label", sum(w << (32 * i) for i, w in enumerate(label)))
        self.set(f"{name}.status", result["code"])
        return result

    def sideload(self, port, slot, name=None, listname=None):
        name = name or self.step(listname, KIND_SIDELOAD)
        err, key = self.vault.sideload(port, slot)
        self.set(f"{name}.port", port)
        self.set(f"{name}.slot", slot)
        self.set(f"{name}.err", err)
        self.set(f"{name}.key", key)
        return err, key

    def lock(self, name=None, listname=None):
        name = name or self.step(listname, KIND_LOCK)
        self.set(f"{name}.status", self.vault.lock()["code"])

    def check_vault(self, name=None, listname=None):
        name = name or self.step(listname, KIND_VAULT)
        self.set(f"{name}.vault", self.vault.vault_status())
        self.set(f"{name}.policy", self.vault.slot_policy())

    def flip(self, word, bit, name=None, listname=None):
        """Flip one record bit in NVM, in the testbench and in the model's copy."""
        name = name or self.step(listname, KIND_FLIP)
        self.set(f"{name}.word", word)
        self.set(f"{name}.bit", bit)
        self.record[word] ^= 1 << bit

    def write(self):
        for listname, count in self.lists.items():
            self.set(f"{listname}.count", count)

        # Commands the testbench starts without a seek draw on from the unused pool
        stream = self.entropy + self.pool[self.pool_next:]
        with open(os.path.join(self.out, "entropy.hex"), "w") as handle:
            handle.writelines(f"{w:08x}\n" for w in stream)
        with open(os.path.join(self.out, "expect.txt"), "w") as handle:
            for name in sorted(self.values):
                handle.write(f"{name} {self.values[name]:x}\n")
        print(f"gen: {len(self.values)} expected values, {self.records} records")


# Tests


def case_enroll(case, args):
    case.device(0, 11, 0.15)
    case.enroll("enroll0")
    case.device(1, 12, 0.10)
    case.enroll("enroll1")


def case_reconstruct(case, args):
    case.device(0, 21, 0.15)
    case.enroll("enroll")
    steps = "main"
    case.reconstruct(listname=steps)
    for port in range(4):
        case.derive(port, ROOT, EXPORTABLE | port, listname=steps)
        case.sideload(port, port, listname=steps)

    # Non-exportable parent in slot 4, exportable child in slot 5 for port 2
    case.derive(4, ROOT, 0, listname=steps)
    case.derive(5, 4, EXPORTABLE | 2, listname=steps)
    case.sideload(2, 5, listname=steps)
    case.check_vault(listname=steps)


# Block b's offset words are 8 + 6b and 9 + 6b, its class words 10 + 6b to 13 + 6b,
# and words 290 to 295 are the pad
FLIPS = (
    ("offset", 8 + 6 * 5 + 1, 17),
    ("class", 10 + 6 * 20 + 3, 3),
    ("tag", 4, 9),
    ("header", 0, 16),
    ("pad", record.WORDS - 3, 30),
)


OLD_HEADER = (536 << 16) | (0x01 << 8) | record.VERSION


def case_flip(case, args):
    case.device(0, 31, 0.15)
    case.enroll_offline("nvm")
    case.reconstruct("clean")
    for index, (what, word, bit) in enumerate(FLIPS):
        name = f"flip{index}"
        case.flip(word, bit, name=name)
        case.reconstruct(name)
        case.derive(0, ROOT, EXPORTABLE, name=f"{name}.derive")
        case.flip(word, bit, name=f"{name}.restore")
        case.set(f"{name}.header", what == "header")
    case.set("flips", len(FLIPS))

    # A record of release 1.x, code 1 and 536 words, fails its header
    current = case.record
    case.record = [OLD_HEADER] + current[1:]
    case.set("old.record", case.write_record(case.record))
    case.reconstruct("old.run")
    case.record = current
    case.reconstruct("old.after")


def case_health(case, args):
    case.device(0, 41, 0.15)
    case.enroll_offline("nvm")
    stuck = 0x5A5AC3C3
    case.set("stuck.word", stuck)
    case.reconstruct("zero", readout=[0] * block.PUF_WORDS)
    case.reconstruct("stuck", readout=[stuck] * block.PUF_WORDS)
    name = "stuck_enroll"
    case.set(f"{name}.seed", case.seed64())
    result = case.vault.enroll([[stuck] * block.PUF_WORDS] * 16,
                               case.take_entropy(name, ENROLL_WORDS))
    case.set(f"{name}.status", result["code"])
    case.reconstruct("after")

    # Biased arrays with random words fail the bias test alone
    for index, (name, p16) in enumerate((("bias_low", 0x4000), ("bias_high", 0xC000))):
        case.biased_device(2 + index, p16)
        seed = case.seed64()
        readouts = case.readouts(16, seed)
        passed, ones, stuck = health(readouts[0])
        assert not passed and stuck <= block.HEALTH_DEFAULTS["stuck_max"], (ones, stuck)
        print(f"gen: {name}: first readout has {ones} ones and {stuck} stuck words")
    case.use_device(2)
    case.reconstruct("bias_low")
    case.use_device(3)
    case.enroll("bias_high")
    case.use_device(0)
    case.reconstruct("after_bias")


def case_power(case, args):
    case.device(0, 51, 0.15)
    case.enroll_offline("nvm")
    case.set("timeout", 300)
    case.reconstruct("never", fault="ERR_POWER")
    case.reconstruct("hold", fault="ERR_POWER")
    case.reconstruct("after")


def case_bus(case, args):
    case.device(0, 61, 0.15)
    case.enroll_offline("nvm")
    case.set("retry_limit", 2)
    case.set("error_word", 16 * 3 + 5)
    case.reconstruct("retry")
    case.derive(1, ROOT, EXPORTABLE | 1, name="retry.derive")
    case.sideload(1, 1, name="retry.sideload")
    case.set("fail_word", 16 * 7)
    case.reconstruct("fail", fault="ERR_BUS")

    # The same on the write bursts of an enroll. The failed enroll leaves part of
    # its own record in NVM, so the testbench puts the first one back
    case.set("wretry.error_word", 16 * 2 + 7)
    case.enroll("wretry")
    record = case.record
    case.set("wfail.error_word", 16 * 14)
    case.enroll("wfail", fault="ERR_BUS")
    case.record = record
    case.reconstruct("wafter")


def case_window(case, args):
    case.device(0, 71, 0.15)
    case.enroll_offline("nvm")
    case.device(1, 72, 0.15)
    case.use_device(0)
    runs = []
    for index in range(3):
        result = case.reconstruct(f"win{index}")
        runs.append(("ok", result["status"]))

    # Readout of another device: nearly every block is wrong, and level 2 fails
    case.use_device(1)
    case.reconstruct("win3")
    case.use_device(0)

    # Flipped tag bit with a good readout
    case.flip(2, 5, name="win4.flip")
    case.reconstruct("win4")
    case.set("win4.restore", 1)
    case.record[2] ^= 1 << 5
    case.set("runs", 5)
    case.set("win0.device", 0)
    case.set("win1.device", 0)
    case.set("win2.device", 0)
    case.set("win3.device", 1)
    case.set("win4.device", 0)
    gen_ro_top.window_ro(case)


# Zeroize points of the step sweeps: where the testbench writes ZEROIZE
AT_READOUT = 1
AT_TIE_WORD = 2
AT_AFTER_TIE = 3
AT_GAP_SIXTEENTH = 4
AT_BEFORE_WRITE = 5
AT_WINDOW_SIXTEENTH = 6
AT_BEFORE_RESULT = 7
AT_ENTROPY_WORD = 8

# Enroll: the codeword, mask seed and keystream seed draws, the fifth readout, the
# majority pass, then across the gap between the last tie word and the first NVM
# write (KDF end, header, digest, HMAC, tag)
ENROLL_POINTS = (
    [(AT_ENTROPY_WORD, 3), (AT_ENTROPY_WORD, 8), (AT_ENTROPY_WORD, 9), (AT_ENTROPY_WORD, 12),
     (AT_READOUT, 5),
     (AT_TIE_WORD, 88), (AT_AFTER_TIE, 4), (AT_AFTER_TIE, 16), (AT_AFTER_TIE, 48)]
    + [(AT_GAP_SIXTEENTH, k) for k in range(2, 16, 2)]
    + [(AT_BEFORE_WRITE, c) for c in (96, 48, 24, 12, 6)]
)

# Reconstruct: the mask codeword, mask seed and keystream seed draws, the readout,
# then across the window (decode, KDF, HMAC, tag check)
RECONSTRUCT_POINTS = (
    [(AT_ENTROPY_WORD, 3), (AT_ENTROPY_WORD, 8), (AT_ENTROPY_WORD, 9), (AT_ENTROPY_WORD, 12),
     (AT_READOUT, 1)]
    + [(AT_WINDOW_SIXTEENTH, k) for k in range(1, 16)]
    + [(AT_BEFORE_RESULT, c) for c in (96, 48, 24, 12, 6, 2)]
)


DERIVE_START_POINTS = 9


def zeroize_sweep(case, prefix, points, command):
    """Fill a slot, start a command and zeroize it at each point."""
    for index, (where, at) in enumerate(points):
        name = f"{prefix}{index}"
        case.set(f"{name}.where", where)
        case.set(f"{name}.at", at)
        case.reconstruct(f"{name}.recon")
        case.derive(3, ROOT, EXPORTABLE | 3, name=f"{name}.slot")
        command(f"{name}.run")
        case.vault.zeroize()
    case.set(f"{prefix}.points", len(points))


def case_zeroize(case, args):
    case.device(0, 81, 0.15)
    case.enroll_offline("nvm")

    # Zeroize in idle with four slots, each engine asking during the zeroize
    case.reconstruct("zi.recon")
    for port in range(vault.PORTS):
        case.derive(port, ROOT, EXPORTABLE | port, name=f"zi.slot{port}")
    case.check_vault("zi.full")
    case.vault.zeroize()
    for port in range(vault.PORTS):
        err, _ = case.sideload(port, port, name=f"zi.during{port}")
        assert err
    case.derive(0, ROOT, EXPORTABLE, name="zi.after")

    # Reconstruct, fill slot 0 and three results, then a running reconstruct
    case.reconstruct("z.recon")
    case.derive(0, ROOT, EXPORTABLE, name="z.slot0")
    for index in range(3):
        case.derive(index + 1, ROOT, EXPORTABLE | (index + 1), name=f"z.fill{index}")
    case.reconstruct("z.running")
    for index in range(4):
        case.set(f"z.queued{index}.label", 0)
    case.vault.zeroize()

    # Zeroize during an enroll write burst and during a fetch read burst, then
    # put the offline record back
    record = case.record
    case.enroll("z.enroll")
    case.vault.zeroize()
    case.record = record
    case.reconstruct("z.fetch")
    case.vault.zeroize()

    # Zeroize just before a derive writes its slot
    case.set("z.sweep", 7)
    for index in range(7):
        case.reconstruct(f"z.sweep{index}")
        case.derive(2, ROOT, EXPORTABLE | 2, name=f"z.sweep{index}.derive")
        case.vault.zeroize()


def case_zeroize_steps(case, args):
    case.device(0, 82, 0.15)
    case.enroll_offline("nvm")

    # A reference enroll, then one zeroize in each enroll step. Every aborted enroll
    # leaves the reference record in NVM and the model
    case.enroll("ze.ref")
    record = case.record

    def aborted_enroll(name):
        case.enroll(name)
        case.record = record

    zeroize_sweep(case, "ze", ENROLL_POINTS, aborted_enroll)

    # One zeroize in each reconstruct step, then a last reconstruct
    zeroize_sweep(case, "zr", RECONSTRUCT_POINTS, case.reconstruct)
    case.reconstruct("zr.after")

    # Two derives back to back, zeroized around the end of the first, where the
    # second starts with its checks. Point 0 runs both to the end
    for index in range(DERIVE_START_POINTS):
        name = f"zd{index}"
        case.reconstruct(f"{name}.recon")
        case.derive(1, ROOT, EXPORTABLE | 1, name=f"{name}.first")
        case.check_vault(f"{name}.first")
        case.derive(2, ROOT, EXPORTABLE | 2, name=f"{name}.second")
        case.check_vault(f"{name}.second")
        case.vault.zeroize()
    case.set("zd.points", DERIVE_START_POINTS)


def case_wipe(case, args):
    case.device(0, 141, 0.15)
    case.enroll("enroll")
    case.reconstruct("recon")
    case.flip(3, 11, name="fail.flip")
    case.reconstruct("fail")
    case.flip(3, 11, name="fail.restore")
    case.reconstruct("after")
    gen_ro_top.wipe_ro(case)


def case_reset(case, args):
    case.device(0, 91, 0.15)
    case.enroll_offline("nvm")
    case.reconstruct("aborted_recon")
    case.vault.reset()
    case.reconstruct("after_recon")
    case.derive(0, ROOT, EXPORTABLE, name="after_recon.derive")
    case.sideload(0, 0, name="after_recon.sideload")
    record = case.record
    case.enroll("aborted_enroll")
    case.record = record
    case.vault.reset()
    case.reconstruct("after_enroll")
    case.derive(3, ROOT, EXPORTABLE | 3, name="after_enroll.derive")
    case.sideload(3, 3, name="after_enroll.sideload")

    # Reset in a derive, and a derive pushed in the first cycle after reset
    case.derive(5, ROOT, EXPORTABLE | 1, name="rd.derive")
    case.vault.reset()
    case.derive(6, ROOT, EXPORTABLE | 2, name="rd.after")
    case.check_vault("rd.after")

    # Reset in a LOCK, which the reset clears
    case.reconstruct("rl.recon")
    case.lock(name="rl.lock")
    case.vault.reset()
    case.reconstruct("rl.after")
    case.derive(7, ROOT, EXPORTABLE | 3, name="rl.after.derive")


def sideload_slot(model, port, outcome):
    """Return the first slot that gives this sideload outcome on this port."""
    for slot, entry in enumerate(model.slots):
        if entry is None:
            found = outcome == "empty"
        elif not entry["policy"] & EXPORTABLE:
            found = outcome == "parent"
        elif entry["policy"] & vault.POLICY_PORT == port:
            found = outcome == "granted"
        else:
            found = outcome == "other"
        if found:
            return slot
    raise ValueError(f"no slot gives {outcome} on port {port}")


def case_policy(case, args):
    case.device(0, 101, 0.15)
    case.enroll_offline("nvm")
    steps = "main"
    case.derive(0, ROOT, EXPORTABLE | 1, listname=steps)
    case.reconstruct(listname=steps)
    case.derive(0, ROOT, EXPORTABLE | 1, listname=steps)
    case.sideload(1, 0, listname=steps)
    case.sideload(2, 0, listname=steps)
    case.derive(1, ROOT, 0, listname=steps)
    case.sideload(0, 1, listname=steps)
    case.sideload(3, 7, listname=steps)
    case.derive(2, 0, EXPORTABLE | 2, listname=steps)
    case.derive(2, 6, EXPORTABLE | 2, listname=steps)
    case.derive(1, 1, 0, listname=steps)
    case.derive(3, ROOT, LOCK | EXPORTABLE | 3, listname=steps)
    case.derive(3, ROOT, EXPORTABLE | 3, listname=steps)
    case.derive(3, 6, EXPORTABLE | 3, listname=steps)
    case.derive(4, ROOT, EXPORTABLE | 0, listname=steps)
    case.derive(5, 1, EXPORTABLE | 2, listname=steps)
    case.derive(6, 1, EXPORTABLE | 3, listname=steps)
    case.check_vault(listname=steps)

    # Every outcome on every port: granted, empty, not exportable, another port's
    for port in range(vault.PORTS):
        for outcome in ("granted", "empty", "parent", "other"):
            slot = sideload_slot(case.vault, port, outcome)
            err, _ = case.sideload(port, slot, listname="matrix")
            assert err == (outcome != "granted"), (port, outcome)

    # Every engine at once: ports 0 to 3 fetch slots 4, 0, 5 and 6
    for port, slot in enumerate((4, 0, 5, 6)):
        case.sideload(port, slot, name=f"all.{port}")

    # Replace slot 4 while engine 0 keeps fetching
    case.set("replace.old", case.vault.sideload(0, 4)[1])
    case.derive(4, ROOT, EXPORTABLE | 0, name="replace")
    case.set("replace.new", case.vault.sideload(0, 4)[1])

    # Lock refuses everything after it
    steps = "locked"
    case.lock(listname=steps)
    case.derive(7, ROOT, EXPORTABLE, listname=steps)
    case.derive(3, 1, 0, listname=steps)
    case.reconstruct(listname=steps)
    case.enroll(listname=steps)
    case.sideload(2, 5, listname=steps)
    case.check_vault(listname=steps)


def agree_outcomes(result):
    """Name the outcome of each level: its first passing trial, a wrong or a failed decode."""
    if result["status"] == "OK":
        return f"trial{result['trial1']}", f"trial{result['trial2']}"
    if result["status"] == "ERR_DECODE":
        return f"trial{result['trial1']}", "failed"
    return "wrong", "wrong"


AGREE_OUTCOMES = ("trial0", "trial1", "trial2", "trial3", "trial4", "failed", "wrong")
DRIFT_ERROR = 0.30


def case_agree(case, args):
    # The first --count responses are at mean p_b 0.22. The --drift responses after
    # them come from the same cells pushed to 0.30, where every outcome of both
    # levels occurs
    case.device(0, 111, 0.22)
    case.enroll_offline("nvm")
    case.device(1, 111, DRIFT_ERROR)
    statuses = {}
    tallies = [[dict.fromkeys(AGREE_OUTCOMES, 0) for _ in range(2)] for _ in range(2)]
    for index in range(args.count + args.drift):
        name = f"agree{index}"
        device = 0 if index < args.count else 1
        case.use_device(device)
        case.set(f"{name}.device", device)
        result = case.reconstruct(name)
        statuses[result["status"]] = statuses.get(result["status"], 0) + 1
        if result.get("level1") is not None:
            case.set(f"{name}.level", gen_gc.level_outcome(result, case)["level"])
            for level, named in enumerate(agree_outcomes(result)):
                tallies[device][level][named] += 1
        case.derive(0, ROOT, EXPORTABLE, name=f"{name}.derive")
        case.sideload(0, 0, name=f"{name}.sideload")
    case.set("count", args.count + args.drift)
    print(f"gen: agree statuses {statuses}")
    for device, label in enumerate(("p_b 0.22", "drifted")):
        for level in range(2):
            print(f"gen: agree level {level + 1} at {label}: {tallies[device][level]}")


def case_backtoback(case, args):
    case.device(0, 121, 0.15)
    case.enroll_offline("nvm")

    # Four failing derives fill the result queue
    for index in range(4):
        case.derive(index, ROOT, EXPORTABLE, name=f"fill{index}")

    # Four commands wait behind the full result queue, the fifth push is refused
    case.reconstruct("queued0")
    case.derive(0, ROOT, EXPORTABLE | 0, name="queued1")
    case.derive(1, 0, EXPORTABLE | 1, name="queued2")
    case.lock(name="queued3")
    case.sideload(0, 0, name="sideload")

    # Pushes the field checks refuse or accept, on an idle block after LOCK
    pushes = [(0, 0), (8, 0), (15, 0), (3, 9), (3, 15), (3, 8), (4, 0)]
    for index, (opcode, parent) in enumerate(pushes):
        case.set(f"push{index}.opcode", opcode)
        case.set(f"push{index}.parent", parent)
        accepted = vault.push_accepted(opcode, parent)
        case.set(f"push{index}.refused", not accepted)
        if accepted:
            command = {"opcode": opcode, "slot": 1, "parent": parent, "policy": EXPORTABLE}
            case.set(f"push{index}.status", case.vault.apply(command)["code"])
    case.set("pushes", len(pushes))


def case_fault(case, args):
    case.device(0, 131, 0.15)
    case.enroll("enroll")

    # Two slots and a sideload before each forced fault, then the fatal zeroize
    # and a reset
    for index in range(3):
        steps = f"fault{index}"
        case.reconstruct(listname=steps)
        case.derive(0, ROOT, EXPORTABLE, listname=steps)
        case.derive(4, ROOT, 0, listname=steps)
        case.sideload(0, 0, listname=steps)
        case.check_vault(listname=steps)
        case.vault.zeroize()
        case.vault.reset()

    # Reset in an enroll and in a reconstruct, each followed by a reconstruct
    record = case.record
    case.enroll("aborted_enroll")
    case.record = record
    case.vault.reset()
    case.reconstruct("after_enroll")
    case.reconstruct("aborted_recon")
    case.vault.reset()
    case.reconstruct("after_recon")
    case.derive(1, ROOT, EXPORTABLE | 1, name="after_recon.derive")
    case.sideload(1, 1, name="after_recon.sideload")


# Tests that draw more than the default entropy stream
ENTROPY_WORDS = {"zeroize_steps": 8192}

CASES = {
    "enroll": case_enroll,
    "reconstruct": case_reconstruct,
    "flip": case_flip,
    "health": case_health,
    "power": case_power,
    "bus": case_bus,
    "window": case_window,
    "zeroize": case_zeroize,
    "wipe": case_wipe,
    "zeroize_steps": case_zeroize_steps,
    "reset": case_reset,
    "policy": case_policy,
    "agree": case_agree,
    "backtoback": case_backtoback,
    "fault": case_fault,
}
CASES.update(gen_age.CASES)
CASES.update(gen_age_abort.CASES)
CASES.update(gen_ro.CASES)
CASES.update(gen_status_fault.CASES)
CASES.update(gen_pair.CASES)
CASES.update(gen_gc.CASES)
CASES.update(gen_ro_top.CASES)
CASES.update(gen_ro_cover.CASES)
CASES.update(gen_reset_mid.CASES)
CASES.update(gen_mask.CASES)
CASES.update(gen_keystream.CASES)
CASES.update(gen_attest.CASES)
CASES.update(gen_ack.CASES)
ENTROPY_WORDS.update(gen_ro_top.ENTROPY_WORDS)
ENTROPY_WORDS.update(gen_mask.ENTROPY_WORDS)


SPEC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc",
                    "interface.rst")


def spec_window():
    """Return the window length that the interface specification gives."""
    with open(SPEC) as handle:
        text = " ".join(handle.read().split())
    found = re.findall(r"The closing cycle is always ([\d,]+) cycles after the opening cycle", text)
    if len(found) != 1:
        raise ValueError(f"{SPEC}: {len(found)} window sentences found")
    return int(found[0].replace(",", ""))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True, choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--drift", type=int, default=0)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    words = max(ENTROPY_WORDS.get(args.test, 4096), 10 * (args.count + args.drift) + 1024)
    case = Case(args.out, args.seed, words)
    case.set("spec.window_cycles", spec_window())
    print(f"gen: test {args.test} seed {args.seed}, window of {spec_window()} cycles")
    CASES[args.test](case, args)
    case.write()


if __name__ == "__main__":
    main()
