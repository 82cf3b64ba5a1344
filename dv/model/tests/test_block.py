# Enroll and reconstruct round trips on the SRAM model

import random

import pytest

from igp_model import block, gc, gmd, hashing, record, rm, sram


def entropy(seed, count=200):
    rng = random.Random(seed)
    return [rng.getrandbits(32) for _ in range(count)]


def enrolled(seed, error=0.15):
    p = sram.make_device(seed, error=error)
    return p, block.enroll(sram.readouts(p, 16, seed), entropy(seed))


def constant_enroll(seed):
    """Enroll 16 equal readouts, so every bit has class 3."""
    rng = random.Random(seed)
    words = [rng.getrandbits(32) for _ in range(94)]
    return words, block.enroll([words] * 16, entropy(seed))


def test_round_trips_at_015():
    for seed in range(12):
        p, enrollment = enrolled(seed)
        assert enrollment["status"] == "OK"
        assert enrollment["entropy_used"] == 9 + 2 + 6 + 94
        for attempt in range(3):
            readout = sram.readouts(p, 1, 1000 * seed + attempt)[0]
            result = block.reconstruct(readout, enrollment["record"], entropy(-seed - attempt))
            print(f"device {seed} attempt {attempt}: {result['status']}, trials "
                  f"{result['trial1']} and {result['trial2']}")
            assert result["status"] == "OK"
            assert result["code"] == 0
            assert result["entropy_used"] == 17
            assert result["k_root"] == enrollment["k_root"]
            assert result["response"] == enrollment["response"]


def test_enroll_values():
    p, enrollment = enrolled(40)
    words = enrollment["record"]
    fields = record.parse(words)
    msg = entropy(40)[:9]
    codeword = gc.CODE.encode(msg)
    assert enrollment["codeword"] == codeword
    assert len(enrollment["response"]) == 376 and len(words) == 296

    # Offsets and classes follow from the counts and the majority
    response = [(enrollment["response"][i // 8] >> (i % 8)) & 1 for i in range(3008)]
    for b in (0, 46):
        bits = rm.encode(codeword[b])
        for k in range(64):
            assert fields["offsets"][64 * b + k] == response[64 * b + k] ^ bits[k]
    table = {0: 3, 1: 3, 2: 2, 4: 2, 5: 1, 6: 1, 7: 0, 8: 0, 9: 0, 10: 1, 11: 1, 12: 2,
             14: 2, 15: 3, 16: 3}
    for i, n in enumerate(enrollment["counts"]):
        if n in table:
            assert fields["classes"][i] == table[n]

    # Tag over the digest of the record with a zero tag field
    k_root, k_tag = hashing.kdf(enrollment["response"])
    assert k_root == enrollment["k_root"]
    assert fields["tag"] == hashing.tag(k_tag, hashing.digest(record.words_to_bytes(words)))
    assert fields["pad"] == [0, 0, 0]


def test_majority_ties_use_entropy():
    readouts = [[0xA5C3F00F ^ (w * 0x01010101) for w in range(94)]] * 8
    readouts += [[~w & 0xFFFFFFFF for w in readouts[0]]] * 8
    ties = entropy(5)
    result = block.enroll(readouts, ties, {"hw_min": 0, "hw_max": 3008, "stuck_max": 94})
    assert result["status"] == "OK"
    assert set(result["classes"]) == {0}
    expected = b"".join(w.to_bytes(4, "little") for w in ties[17:111])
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

    # Any header bit fails the header check, and so does a release 1.x header
    for bit in range(32):
        bad = list(words)
        bad[0] ^= 1 << bit
        result = block.reconstruct(readout, bad, entropy(bit))
        assert result["status"] == "ERR_HEADER" and result["k_root"] is None
    old = [0x02180101] + words[1:]
    assert block.reconstruct(readout, old, entropy(1))["status"] == "ERR_HEADER"

    # Any other bit fails the tag: tag, offsets, classes and pad rows
    picks = [32 + b for b in range(0, 224, 37)] + [rng.randrange(32, 9472) for _ in range(30)]
    picks += [64 * row + rng.randrange(64) for row in record.PAD_ROWS]
    for bit in picks:
        bad = list(words)
        bad[bit // 32] ^= 1 << (bit % 32)
        result = block.reconstruct(readout, bad, entropy(bit))
        assert result["status"] == "ERR_TAG", f"record bit {bit}"
        assert result["k_root"] is None


def test_health_errors():
    p, enrollment = enrolled(22)
    result = block.reconstruct([0] * 94, enrollment["record"], entropy(1))
    assert result["status"] == "ERR_HEALTH" and result["entropy_used"] == 17
    stuck = [0x12345678] * 94
    result = block.reconstruct(stuck, enrollment["record"], entropy(1))
    assert result["status"] == "ERR_HEALTH"

    readouts = sram.readouts(p, 16, 3)
    readouts[7] = [0] * 94
    result = block.enroll(readouts, entropy(3))
    assert result["status"] == "ERR_HEALTH" and result["entropy_used"] == 17


def test_masked_decoding():
    p, enrollment = enrolled(23)
    readout = sram.readouts(p, 1, 5)[0]
    result = block.reconstruct(readout, enrollment["record"], entropy(8))
    mask = result["mask"]
    expected = [c ^ m for c, m in zip(enrollment["codeword"], mask)]
    a, s = gc.unpack(expected)
    assert result["level1"]["decoded"] == a
    assert result["level2"]["decoded"] == s
    assert (result["trial1"], result["trial2"]) == (0, 0)

    # Indices, margins and correlations come from the masked word through the RM decoder
    classes = record.parse(enrollment["record"])["classes"]
    for b in (0, 31, 46):
        part = slice(64 * b, 64 * b + 64)
        assert result["blocks"][b] == rm.decode(result["masked"][part], classes[part])[:2]
        assert result["correlations"][b] == rm.correlate(result["masked"][part],
                                                         classes[part], a[b])
    assert result["level1"]["ranking"] == gmd.rank([m for _, m in result["blocks"]])
    assert result["level2"]["ranking"] == gmd.rank([abs(v) for v in result["correlations"]])


def test_wrong_device_fails():
    _, enrollment = enrolled(24)
    other = sram.make_device(25)
    result = block.reconstruct(sram.readouts(other, 1, 1)[0], enrollment["record"], entropy(2))
    print(f"wrong device: {result['status']}, level-1 trial {result['trial1']}")
    assert result["status"] in ("ERR_TAG", "ERR_DECODE")
    assert result["k_root"] is None


def test_level2_failure_in_a_reconstruct():
    # Complemented words flip the level-2 bits of five strong blocks, beyond every trial
    words, enrollment = constant_enroll(60)
    assert enrollment["status"] == "OK" and set(enrollment["classes"]) == {3}
    rng = random.Random(60)
    outcomes = set()
    for _ in range(40):
        flipped = rng.sample(range(8, 47), 5)
        readout = list(words)
        for b in flipped:
            for w in (2 * b, 2 * b + 1):
                readout[w] ^= 0xFFFFFFFF
        result = block.reconstruct(readout, enrollment["record"], entropy(rng.getrandbits(16)))
        assert result["trial1"] == 0
        assert result["level1"]["decoded"] == gc.unpack(
            [c ^ m for c, m in zip(enrollment["codeword"], result["mask"])])[0]
        outcomes.add(result["status"])
        if result["status"] == "ERR_DECODE":
            assert result["trial2"] is None and result["k_root"] is None
            assert result["code"] == 0x05
            assert "response" not in result
        else:
            assert result["status"] == "ERR_TAG"
    print(f"outcomes {sorted(outcomes)}")
    assert "ERR_DECODE" in outcomes


def test_first_passing_trial():
    p, enrollment = enrolled(50, error=0.22)
    drifted = sram.make_device(50, error=0.30)
    seen = set()
    for attempt in range(40):
        result = block.reconstruct(sram.readouts(drifted, 1, attempt)[0], enrollment["record"],
                                   entropy(attempt))
        passed = result["level1"]["passed"]
        assert result["trial1"] == passed.index(True)
        assert passed[4]
        if result["level2"] is not None and any(result["level2"]["passed"]):
            assert result["trial2"] == result["level2"]["passed"].index(True)
        if result["status"] == "OK":
            assert result["k_root"] == enrollment["k_root"]
        seen.add((result["status"], result["trial1"], result["trial2"]))
    print(f"outcomes {sorted(seen, key=str)}")

    # This device and these seeds give level-1 trials 0 to 3 and both failures
    assert {("OK", trial) for trial in range(4)} <= {(status, t) for status, t, _ in seen}
    assert {"ERR_DECODE", "ERR_TAG"} <= {status for status, _, _ in seen}


def test_derive_message():
    parent = bytes(range(32))
    label = [0x03020100 + 0x04040404 * i for i in range(8)]
    assert block.label_bytes(label) == bytes(range(32))
    expected = hashing.shake256(parent + bytes(range(32)) + bytes([0x6, 3]) + bytes(6), 32)
    assert block.derive(parent, label, 0x6, 3) == expected


def test_keystream_seed_changes_no_key():
    # Words 11 to 16 seed the keystream: other values give the same record and key
    p = sram.make_device(24)
    readouts = sram.readouts(p, 16, 24)
    words = entropy(24)
    other = list(words)
    other[11:17] = [w ^ 0xFFFFFFFF for w in other[11:17]]
    first = block.enroll(readouts, words)
    second = block.enroll(readouts, other)
    assert first["record"] == second["record"] and first["k_root"] == second["k_root"]

    # Moving a tie word into the seed draw changes the response
    shifted = words[:11] + [0] * 6 + words[11:]
    ties = [[0xA5C3F00F ^ (w * 0x01010101) for w in range(94)]] * 8
    ties += [[~w & 0xFFFFFFFF for w in ties[0]]] * 8
    relaxed = {"hw_min": 0, "hw_max": 3008, "stuck_max": 94}
    assert (block.enroll(ties, words, relaxed)["response"]
            != block.enroll(ties, shifted, relaxed)["response"])

    readout = sram.readouts(p, 1, 7)[0]
    mask_words = entropy(25)
    other = list(mask_words)
    other[11:17] = [0] * 6
    first = block.reconstruct(readout, first["record"], mask_words)
    second = block.reconstruct(readout, second["record"], other)
    assert first["status"] == second["status"] == "OK"
    assert first["k_root"] == second["k_root"] and first["mask"] == second["mask"]


def test_mask_words_come_first():
    p, enrollment = enrolled(26)
    readout = sram.readouts(p, 1, 3)[0]
    words = entropy(27)
    result = block.reconstruct(readout, enrollment["record"], words)
    assert result["mask"] == gc.CODE.encode(words[:9])
    assert block.encode(words[:9]) == result["mask"]
    with pytest.raises(ValueError):
        block.reconstruct(readout, enrollment["record"], words[:16])
