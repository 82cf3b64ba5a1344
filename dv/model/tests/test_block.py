# Enroll and reconstruct round trips on the SRAM model

import random

import pytest

from igp_model import block, gmd, hashing, record, rm, rs, sram


def entropy(seed, count=400):
    rng = random.Random(seed)
    return [rng.getrandbits(32) for _ in range(count)]


def enrolled(seed, error=0.15):
    p = sram.make_device(seed, error=error)
    return p, block.enroll(sram.readouts(p, 16, seed), entropy(seed))


def test_round_trips_at_015():
    for seed in range(12):
        p, enrollment = enrolled(seed)
        assert enrollment["status"] == "OK"
        assert enrollment["entropy_used"] == 8 + 2 + 6 + 176
        for attempt in range(3):
            readout = sram.readouts(p, 1, 1000 * seed + attempt)[0]
            result = block.reconstruct(readout, enrollment["record"], entropy(-seed - attempt))
            print(f"device {seed} attempt {attempt}: {result['status']}")
            assert result["status"] == "OK"
            assert result["code"] == 0
            assert result["entropy_used"] == 16
            assert result["k_root"] == enrollment["k_root"]
            assert result["response"] == enrollment["response"]


def test_enroll_values():
    p, enrollment = enrolled(40)
    words = enrollment["record"]
    fields = record.parse(words)
    msg = entropy(40)[:8]
    codeword = rs.encode(block.message_symbols(msg), block.FIELD, 12)
    assert enrollment["codeword"] == codeword
    assert codeword[:4] == [msg[0] & 0xFF, (msg[0] >> 8) & 0xFF, (msg[0] >> 16) & 0xFF,
                            msg[0] >> 24]

    # Offsets and classes follow from the counts and the majority
    response = [(enrollment["response"][i // 8] >> (i % 8)) & 1 for i in range(5632)]
    for j in (0, 43):
        bits = rm.encode(codeword[j])
        for k in range(128):
            assert fields["offsets"][128 * j + k] == response[128 * j + k] ^ bits[k]
    table = {0: 3, 1: 3, 2: 2, 4: 2, 5: 1, 6: 1, 7: 0, 8: 0, 9: 0, 10: 1, 11: 1, 12: 2,
             14: 2, 15: 3, 16: 3}
    for i, n in enumerate(enrollment["counts"]):
        if n in table:
            assert fields["classes"][i] == table[n]

    # Tag over the digest of the record with a zero tag field
    k_root, k_tag = hashing.kdf(enrollment["response"])
    assert k_root == enrollment["k_root"]
    assert fields["tag"] == hashing.tag(k_tag, hashing.digest(record.words_to_bytes(words)))


def test_majority_ties_use_entropy():
    readouts = [[0xA5C3F00F ^ (w * 0x01010101) for w in range(176)]] * 8
    readouts += [[~w & 0xFFFFFFFF for w in readouts[0]]] * 8
    ties = entropy(5)
    result = block.enroll(readouts, ties, {"hw_min": 0, "hw_max": 5632, "stuck_max": 176})
    assert result["status"] == "OK"
    assert set(result["classes"]) == {0}
    expected = b"".join(w.to_bytes(4, "little") for w in ties[16:192])
    assert result["response"] == expected


def test_classes_symmetric_about_the_tie():
    # The class table of the specification, counts 0 to 16
    table = [3, 3, 2, 2, 2, 1, 1, 0, 0, 0, 1, 1, 2, 2, 2, 3, 3]
    assert [block.reliability_class(n) for n in range(17)] == table
    for count in range(17):
        assert block.reliability_class(count) == block.reliability_class(16 - count)


def test_header_and_tag_errors():
    p, enrollment = enrolled(21)
    words = enrollment["record"]
    readout = sram.readouts(p, 1, 77)[0]
    rng = random.Random(21)

    # Any header bit fails the header check
    for bit in range(32):
        bad = list(words)
        bad[0] ^= 1 << bit
        result = block.reconstruct(readout, bad, entropy(bit))
        assert result["status"] == "ERR_HEADER" and result["k_root"] is None

    # Any other bit fails the tag: tag, offsets and classes of several symbols
    picks = [32 + b for b in range(0, 224, 37)] + [rng.randrange(32, 17152) for _ in range(40)]
    for bit in picks:
        bad = list(words)
        bad[bit // 32] ^= 1 << (bit % 32)
        result = block.reconstruct(readout, bad, entropy(bit))
        assert result["status"] == "ERR_TAG", f"record bit {bit}"
        assert result["k_root"] is None


def test_health_errors():
    p, enrollment = enrolled(22)
    result = block.reconstruct([0] * 176, enrollment["record"], entropy(1))
    assert result["status"] == "ERR_HEALTH" and result["entropy_used"] == 16
    stuck = [0x12345678] * 176
    result = block.reconstruct(stuck, enrollment["record"], entropy(1))
    assert result["status"] == "ERR_HEALTH"

    readouts = sram.readouts(p, 16, 3)
    readouts[7] = [0] * 176
    result = block.enroll(readouts, entropy(3))
    assert result["status"] == "ERR_HEALTH" and result["entropy_used"] == 16


def test_masked_decoding():
    p, enrollment = enrolled(23)
    readout = sram.readouts(p, 1, 5)[0]
    result = block.reconstruct(readout, enrollment["record"], entropy(8))
    mask = result["mask"]
    expected = [c ^ m for c, m in zip(enrollment["codeword"], mask)]
    assert result["gmd"]["decoded"] == expected
    assert result["gmd"]["chosen"] == 0

    # Margins and symbols come from the masked word through the RM decoder
    classes = record.parse(enrollment["record"])["classes"]
    for j in (0, 31, 43):
        part = slice(128 * j, 128 * j + 128)
        assert result["symbols"][j] == rm.decode(result["masked"][part], classes[part])[:2]
    assert result["gmd"]["ranking"] == gmd.rank([m for _, m in result["symbols"]])


def test_wrong_device_fails_tag():
    _, enrollment = enrolled(24)
    other = sram.make_device(25)
    result = block.reconstruct(sram.readouts(other, 1, 1)[0], enrollment["record"], entropy(2))
    assert result["status"] in ("ERR_TAG", "ERR_DECODE")
    assert result["k_root"] is None


def test_derive_message():
    parent = bytes(range(32))
    label = [0x03020100 + 0x04040404 * i for i in range(8)]
    assert block.label_bytes(label) == bytes(range(32))
    expected = hashing.shake256(parent + bytes(range(32)) + bytes([0x6, 3]) + bytes(6), 32)
    assert block.derive(parent, label, 0x6, 3) == expected


def test_first_passing_trial():
    p, enrollment = enrolled(50, error=0.22)
    drifted = sram.make_device(50, error=0.35)
    seen = set()
    for attempt in range(40):
        result = block.reconstruct(sram.readouts(drifted, 1, attempt)[0], enrollment["record"],
                                   entropy(attempt))
        passed = result["gmd"]["passed"]
        assert result["trial"] == passed.index(True)
        assert passed[3]
        if result["status"] == "OK":
            assert result["k_root"] == enrollment["k_root"]
        seen.add((result["status"], result["trial"]))

    # This device and these seeds give every trial and a wrong decode
    assert {("OK", t) for t in range(4)} | {("ERR_TAG", 3)} == seen


def test_keystream_seed_changes_no_key():
    # Words 10 to 15 seed the keystream: other values give the same record and key
    p = sram.make_device(24)
    readouts = sram.readouts(p, 16, 24)
    words = entropy(24)
    other = list(words)
    other[10:16] = [w ^ 0xFFFFFFFF for w in other[10:16]]
    first = block.enroll(readouts, words)
    second = block.enroll(readouts, other)
    assert first["record"] == second["record"] and first["k_root"] == second["k_root"]

    # Moving a tie word into the seed draw changes the response
    shifted = words[:10] + [0] * 6 + words[10:]
    ties = [[0xA5C3F00F ^ (w * 0x01010101) for w in range(176)]] * 8
    ties += [[~w & 0xFFFFFFFF for w in ties[0]]] * 8
    relaxed = {"hw_min": 0, "hw_max": 5632, "stuck_max": 176}
    assert (block.enroll(ties, words, relaxed)["response"]
            != block.enroll(ties, shifted, relaxed)["response"])

    readout = sram.readouts(p, 1, 7)[0]
    mask_words = entropy(25)
    other = list(mask_words)
    other[10:16] = [0] * 6
    first = block.reconstruct(readout, first["record"], mask_words)
    second = block.reconstruct(readout, second["record"], other)
    assert first["status"] == second["status"] == "OK"
    assert first["k_root"] == second["k_root"] and first["mask"] == second["mask"]


def test_mask_words_come_first():
    p, enrollment = enrolled(26)
    readout = sram.readouts(p, 1, 3)[0]
    words = entropy(27)
    result = block.reconstruct(readout, enrollment["record"], words)
    assert result["mask"] == rs.encode(block.message_symbols(words[:8]), block.FIELD, 12)
    with pytest.raises(ValueError):
        block.reconstruct(readout, enrollment["record"], words[:15])
