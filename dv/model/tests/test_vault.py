# Command-level vault model

import random

from igp_model import block, sram
from igp_model.vault import PARENT_ROOT, Vault, key_to_int, push_accepted, result_word

LABEL = [0x11111111 * i for i in range(8)]


def entropy(seed):
    rng = random.Random(seed)
    return [rng.getrandbits(32) for _ in range(400)]


def vault_with_root(seed=1):
    p = sram.make_device(seed)
    vault = Vault()
    enrollment = vault.enroll(sram.readouts(p, 16, seed), entropy(seed))
    result = vault.reconstruct(sram.readouts(p, 1, 99)[0], enrollment["record"], entropy(2))
    assert result["status"] == "OK"
    return vault, p, enrollment


def test_enroll_loads_no_key():
    p = sram.make_device(2)
    vault = Vault()
    result = vault.enroll(sram.readouts(p, 16, 2), entropy(2))
    assert result["status"] == "OK"
    assert vault.root is None
    assert vault.vault_status() == 0


def test_reconstruct_clears_root_first():
    vault, p, enrollment = vault_with_root()
    assert vault.vault_status() == 1 << 16
    bad = list(enrollment["record"])
    bad[100] ^= 4
    assert vault.reconstruct(sram.readouts(p, 1, 5)[0], bad, entropy(3))["status"] == "ERR_TAG"
    assert vault.root is None
    assert vault.derive(0, PARENT_ROOT, 0x4, LABEL)["status"] == "ERR_NO_ROOT"


def test_derive_and_sideload():
    vault, _, enrollment = vault_with_root()
    result = vault.derive(2, PARENT_ROOT, 0x4 | 1, LABEL)
    assert result["status"] == "OK"
    assert result["key"] == block.derive(enrollment["k_root"], LABEL, 0x5, 2)

    assert vault.sideload(1, 2) == (0, key_to_int(result["key"]))
    assert vault.sideload(0, 2) == (1, 0)
    assert vault.sideload(1, 3) == (1, 0)
    assert vault.sideload(1, 2, zeroizing=True) == (1, 0)

    # Non-exportable slot: parent only
    assert vault.derive(4, PARENT_ROOT, 0x0, LABEL)["status"] == "OK"
    assert vault.sideload(0, 4) == (1, 0)
    child = vault.derive(5, 4, 0x6, LABEL)
    assert child["status"] == "OK"
    assert child["key"] == block.derive(vault.slots[4]["key"], LABEL, 0x6, 5)
    assert vault.sideload(2, 5)[0] == 0
    assert vault.vault_status() == (1 << 16) | 0b110100
    assert vault.slot_policy() == (0x5 << 8) | (0x0 << 16) | (0x6 << 20)


def test_derive_check_order():
    vault, _, _ = vault_with_root()
    assert vault.derive(0, PARENT_ROOT, 0x8, LABEL)["status"] == "OK"
    assert vault.derive(1, PARENT_ROOT, 0x4, LABEL)["status"] == "OK"

    # Locked slot wins over a bad parent
    assert vault.derive(0, 1, 0x0, LABEL)["status"] == "ERR_SLOT_LOCKED"
    assert vault.derive(2, 1, 0x0, LABEL)["status"] == "ERR_PARENT"
    assert vault.derive(2, 3, 0x0, LABEL)["status"] == "ERR_PARENT"
    assert vault.derive(0, 0, 0x0, LABEL)["status"] == "ERR_SLOT_LOCKED"
    assert vault.derive(3, 3, 0x0, LABEL)["status"] == "ERR_PARENT"
    before = list(vault.slots)
    vault.root = None
    assert vault.derive(2, PARENT_ROOT, 0x0, LABEL)["status"] == "ERR_NO_ROOT"
    assert vault.slots == before

    # The lock bit of an occupied slot keeps it across derives
    assert vault.derive(0, PARENT_ROOT, 0x0, LABEL)["status"] == "ERR_SLOT_LOCKED"

    # LOCK refuses everything after it, first in the order
    assert vault.lock()["status"] == "OK"
    assert vault.derive(0, 1, 0x0, LABEL)["status"] == "ERR_LOCKED"
    assert vault.enroll([], [])["status"] == "ERR_LOCKED"
    assert vault.reconstruct([], [], [])["status"] == "ERR_LOCKED"
    assert vault.lock()["status"] == "OK"


def test_zeroize_and_reset():
    vault, _, _ = vault_with_root()
    vault.derive(1, PARENT_ROOT, 0xC, LABEL)
    vault.lock()
    vault.zeroize()
    assert vault.vault_status() == 0 and vault.locked
    vault.reset()
    assert not vault.locked


def test_push_and_result_words():
    assert push_accepted(1) and push_accepted(4) and push_accepted(5) and push_accepted(7)
    assert not push_accepted(0) and not push_accepted(8) and not push_accepted(15)
    assert push_accepted(3, 8) and not push_accepted(3, 9)
    assert result_word(3, "ERR_PARENT") == 0x80000309


def test_derive_draws_the_keystream_seed():
    vault, _, enrollment = vault_with_root()
    words = entropy(7)
    result = vault.derive(2, PARENT_ROOT, 0x4, LABEL, words)
    assert result["status"] == "OK" and result["entropy_used"] == 6
    assert result["key"] == block.derive(enrollment["k_root"], LABEL, 0x4, 2)

    # Other seed words give the same key
    again = vault.derive(3, PARENT_ROOT, 0x4, LABEL, [0] * 6)
    assert again["key"] == block.derive(enrollment["k_root"], LABEL, 0x4, 3)
    assert vault.derive(2, PARENT_ROOT, 0x4, LABEL, [0xFFFFFFFF] * 6)["key"] == result["key"]

    # A refused derive draws nothing, an accepted one needs six words
    refused = vault.derive(2, 3, 0x0, LABEL, [])
    assert refused["status"] == "ERR_PARENT" and refused["entropy_used"] == 0
    try:
        vault.derive(4, PARENT_ROOT, 0x0, LABEL, words[:5])
    except ValueError:
        pass
    else:
        raise AssertionError("a derive with five seed words passed")
    vault.lock()
    assert vault.derive(5, PARENT_ROOT, 0x0, LABEL, [])["entropy_used"] == 0
