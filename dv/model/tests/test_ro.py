# Ring-oscillator array model and RO commands

import math
import os
import random
import re
import time
from fractions import Fraction
from statistics import NormalDist

import numpy as np
import pytest

from igp_model import block, gc, hashing, record, rm, ro, sram
from igp_model.health import count_in_window, window_failures
from igp_model.vault import OP_ENROLL, PARENT_ROOT, Vault

PACKAGE = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "pkg", "igp_pkg.sv")
SIGMA = ro.sigma_fixed()
RELAXED = {"hw_min": 0, "hw_max": 3008, "stuck_max": 94}


def entropy(seed, count=400):
    rng = random.Random(seed)
    return [rng.getrandbits(32) for _ in range(count)]


def reference_step(x):
    x ^= x >> 12
    x = (x ^ (x << 25)) % 2**64
    x ^= x >> 27
    return x, (x * 0x2545F4914F6CDD1D) % 2**64


def reference_measure(f, group, length, sigma, state):
    """The array model step by step, with plain integers and floor division."""
    counts = []
    for k in range(64):
        total = 0
        for _ in range(12):
            state, out = reference_step(state)
            total += out // 2**48
        state, out = reference_step(state)
        gsum = 2 * total - 12 * 65535
        noise = (gsum * sigma) // 2**17
        count = ((int(f[64 * group + k]) + noise) * length + out // 2**32) // 2**32
        counts.append(0 if f[64 * group + k] == 0 else min(max(count, 0), 65535))
    return counts, state


def reference_class(s, gate, thresholds):
    if s == 0:
        return 0
    return sum(Fraction(abs(s), 2**gate) >= Fraction(t, 2**16) for t in thresholds)


def package_value(name):
    text = open(PACKAGE).read()
    match = re.search(rf"localparam\s.*\b{name}\s*=\s*(\d+)'([dh])([0-9a-fA-F_]+)\s*;", text)
    assert match, f"{name} not found in the package"
    return int(match.group(3).replace("_", ""), 10 if match.group(2) == "d" else 16)


@pytest.fixture(scope="module")
def device():
    return ro.make_device(3)


@pytest.fixture(scope="module")
def enrolled(device):
    counts, _ = ro.enroll_counts(device, SIGMA, 0x5EED0001)
    return counts, block.enroll_ro(counts, entropy(3))


# Thresholds, fixed point and registers

def test_threshold_reset_values():
    # Noise from lambda and sigma_PV, boundaries at d = 1.5, 3.5 and 6.5 of 16 readouts
    lam = 0.028 / 0.74
    assert round(lam, 4) == 0.0378
    sigma_noise = lam * 0.74
    expected = []
    for d in (1.5, 3.5, 6.5):
        p_e = (8 - d) / 16
        difference = math.sqrt(2) * sigma_noise * NormalDist().inv_cdf(1 - p_e)
        expected.append(round(16 * difference / 80 * 2**16))
    print(f"thresholds from the formula: {expected}")
    assert expected == [123, 301, 684]
    assert list(ro.thresholds_for(0.028)) == expected
    assert [ro.DEFAULTS[k] for k in ("t1", "t2", "t3")] == expected
    assert [package_value(f"RO_T{k}_RESET") for k in (1, 2, 3)] == expected

    # The stressed array needs its own thresholds, which still fit 16 bits
    stressed = ro.thresholds_for(ro.STRESSED_SIGMA_NOISE_MHZ)
    print(f"thresholds at lambda {ro.STRESSED_LAMBDA:.4f}: {stressed}")
    assert all(t < 1 << 16 for t in stressed)
    assert abs(ro.STRESSED_SIGMA_NOISE_MHZ / 0.74 - ro.STRESSED_LAMBDA) < 1e-4


def test_register_reset_values():
    assert ro.config_from_registers() == ro.DEFAULTS
    assert ro.registers(ro.DEFAULTS) == (0x012C0C00, 0x012D007B, 0x000002AC, 0x10000, 0x80000)
    assert package_value("RO_GATE_RESET") == ro.DEFAULTS["gate"]
    assert package_value("RO_CLASS0_MAX_RESET") == ro.DEFAULTS["class0_max"]
    assert package_value("RO_WINDOW_MIN_RESET") == 1 << 16
    assert package_value("RO_WINDOW_MAX_RESET") == 8 << 16


def test_gate_bounds():
    reset = ro.RO_CTRL_RESET
    for gate in range(16):
        accepted, value = ro.written_ro_ctrl(reset, gate << 8)
        assert accepted == (10 <= gate <= 12), gate
        assert value == ((gate << 8) if accepted else reset)

    # Byte strobes: the gate byte is left alone or checked after the merge
    assert ro.written_ro_ctrl(reset, 0x1, strobes=0x1) == (True, reset | 1)
    assert ro.written_ro_ctrl(reset, 0x0900, strobes=0x1) == (True, reset)
    assert ro.written_ro_ctrl(reset, 0x0900, strobes=0x2) == (False, reset)
    assert ro.written_ro_ctrl(reset, 0x00FF0000, strobes=0x4) == (True, 0x01FF0C00)
    assert ro.written_ro_ctrl(reset, 0xFFFFFFFF) == (False, reset)
    assert ro.written_ro_ctrl(reset, 0xFFFFFAFF) == (True, 0x1FFF0A01)

    # At the largest gate a 1,000 MHz oscillator stays below the clamp, at 2^13 it does not
    fast = np.full(ro.OSCILLATORS, int(ro.to_fixed(1000.0)), dtype=np.int64)
    counts, _ = ro.measure_groups(fast, [0], 1 << 12, SIGMA, 99)
    assert counts.max() < 65535 and abs(counts.mean() - 51200) < 4
    counts, _ = ro.measure_groups(fast, [0], 1 << 13, SIGMA, 99)
    assert (counts == 65535).all()


def test_fixed_point():
    assert int(ro.to_fixed(200.0)) == 10 * 2**30
    assert ro.sigma_fixed(0.028) == round(Fraction("0.028") / 80 * 2**32)
    assert ro.sigma_fixed(0.6122) == round(Fraction("0.6122") / 80 * 2**32)
    f = ro.make_device(1)
    assert len(f) == 6016
    mhz = f / 2**32 * 80
    print(f"device 1: mean {mhz.mean():.3f} MHz, spread {mhz.std():.4f} MHz")
    assert abs(mhz.mean() - 200) < 0.05 and abs(mhz.std() - 0.74) < 0.02
    assert np.array_equal(f, ro.make_device(1)) and not np.array_equal(f, ro.make_device(2))
    assert ro.oscillator(5, 7, 1) == 64 * 5 + 15


def test_hex_files(tmp_path):
    f = ro.with_saturated(ro.with_dead(ro.make_device(4), [1]), [2])
    path = tmp_path / "freq.hex"
    ro.write_hex(f, path)
    lines = path.read_text().split("\n")
    assert lines[-1] == "" and len(lines) == 6017
    assert all(re.fullmatch(r"[0-9a-f]{12}", line) for line in lines[:-1])
    assert lines[1] == "000000000000" and lines[2] == "ffffffffffff"
    assert int(lines[0], 16) == f[0] and int(lines[6015], 16) == f[6015]
    assert np.array_equal(ro.read_hex(path), f)
    ro.write_sigma(SIGMA, tmp_path / "sigma.hex")
    assert (tmp_path / "sigma.hex").read_text() == f"{SIGMA:012x}\n"


# Array model

def test_draws_follow_the_sram_generator():
    for count in (1, 63, 64, 1000, 4097, 54913):
        out, state = ro.draws(0xC0FFEE, count)
        x = 0xC0FFEE
        expected = []
        for _ in range(count):
            x, value = sram.xorshift64star(x)
            expected.append(value)
        assert [int(v) for v in out] == expected and state == x, count
    with pytest.raises(ValueError):
        ro.draws(0, 10)


def test_measure_matches_reference():
    f = ro.with_saturated(ro.with_dead(ro.make_device(5), [64 * 3 + 4]), [64 * 3 + 9])
    state = 0x0123456789ABCDEF
    for group, length, sigma in [(0, 4096, SIGMA), (3, 1024, SIGMA), (93, 2048, 40 << 20),
                                 (3, 4096, 0), (9, 3000, ro.sigma_fixed(0.6122))]:
        expected, end = reference_measure(f, group, length, sigma, state)
        counts, after = ro.measure(f, group, length, sigma, state)
        fast, fast_after = ro.measure_groups(f, [group], length, sigma, state)
        assert counts == expected and after == end
        assert list(fast[0]) == expected and fast_after == end
        if group == 3:
            assert expected[4] == 0 and expected[9] == 65535
        state = end


def test_dead_and_saturated_counts():
    f = ro.with_saturated(ro.with_dead(ro.make_device(6), [64 * 3 + 4]), [64 * 3 + 9])
    counts, _ = ro.measure_groups(f, [3] * 50, 4096, ro.sigma_fixed(0.6122), 77)
    assert (counts[:, 4] == 0).all() and (counts[:, 9] == 65535).all()
    assert 9000 < counts[:, 0].min()


def test_readouts_run_the_state_on(device):
    state = 0xFEEDFACE
    start = time.perf_counter()
    counts, end = ro.reconstruct_counts(device, SIGMA, state)
    print(f"reconstruct readout in {time.perf_counter() - start:.3f} s")
    assert counts.shape == (94, 64)
    x = state
    for group in range(94):
        row, x = reference_measure(device, group, 4096, SIGMA, x)
        assert list(counts[group]) == row, group
    assert end == x

    # Enroll: group-major, 16 measurements per group, state carried to the end
    start = time.perf_counter()
    counts, end = ro.enroll_counts(device, SIGMA, state, gate=10)
    print(f"enroll readout in {time.perf_counter() - start:.3f} s")
    assert counts.shape == (94, 16, 64)
    x = state
    for group in range(2):
        for m in range(16):
            row, x = ro.measure(device, group, 1024, SIGMA, x)
            assert list(counts[group][m]) == row, (group, m)
    assert ro.draws(x, (1504 - 32) * 64 * 13)[1] == end


def test_noise_and_dither_statistics():
    # One oscillator measured many times: mean f L / 2^32, spread from sigma and dither
    f = ro.all_equal_device(200.3)
    sigma = ro.sigma_fixed(0.5)
    counts, _ = ro.measure_groups(f, [0] * 400, 1024, sigma, 12345)
    values = counts.reshape(-1).astype(float)
    mean = int(f[0]) * 1024 / 2**32
    spread = 0.5 / 80 * 1024
    print(f"count mean {values.mean():.3f} (expected {mean:.3f}), "
          f"spread {values.std():.3f} (noise alone {spread:.3f})")
    assert abs(values.mean() - mean) < 0.05
    assert spread < values.std() < math.sqrt(spread**2 + 0.25) * 1.03


# Front-end rules

def test_compare_word_and_ties():
    counts = [0] * 64
    counts[0], counts[1] = 100, 99      # a > b
    counts[2], counts[3] = 99, 100      # a < b
    counts[4], counts[5] = 100, 100     # equal
    assert ro.compare_word(counts) & 0b111 == 0b001
    assert ro.compare_word([5, 4] * 32) == 0xFFFFFFFF
    assert ro.compare_word([4, 4] * 32) == 0


def test_exact_class_rule():
    rng = random.Random(7)
    for gate in (10, 11, 12):
        for thresholds in ((123, 301, 684), (16, 32, 48), (0, 1, 65535), (684, 301, 123)):
            # Each threshold's boundary |S| = ceil(T 2^e / 2^16), one below and one above
            values = {0, 1, -1, 2**20 - 1, -(2**20)}
            for t in thresholds:
                edge = -(-t * 2**gate // 2**16)
                values.update({edge - 1, edge, edge + 1, -edge, -edge + 1})
            values.update(rng.randrange(-3000, 3000) for _ in range(200))
            for s in values:
                assert ro.bit_class(s, gate, thresholds) == reference_class(s, gate, thresholds)

    # T3 = 684 at e = 12 sits between |S| = 42 and 43
    assert ro.bit_class(42, 12, (123, 301, 684)) == 2
    assert ro.bit_class(43, 12, (123, 301, 684)) == 3
    assert ro.bit_class(-43, 12, (123, 301, 684)) == 3
    assert ro.bit_class(0, 12, (0, 0, 0)) == 0


def test_majority_and_tie_words():
    # Pair p has difference p - 16 in every measurement, so S = 16 (p - 16)
    counts16 = np.zeros((16, 64), dtype=np.int64)
    for p in range(32):
        counts16[:, 2 * p] = 5000 + p
        counts16[:, 2 * p + 1] = 5016
    tie = 0xA5A5A5A5
    word, classes, sums = ro.enroll_group(counts16, tie, 12, (123, 301, 684))
    assert sums == [16 * (p - 16) for p in range(32)]
    expected = sum(1 << p for p in range(17, 32)) | (((tie >> 16) & 1) << 16)
    assert word == expected
    assert classes[16] == 0
    assert classes == [reference_class(s, 12, (123, 301, 684)) for s in sums]
    assert ro.majority_word([0] * 32, tie) == tie
    assert ro.majority_word([-1] * 32, tie) == 0


def test_count_window():
    for gate in (10, 11, 12):
        for low, high in ((1 << 16, 8 << 16), (0, 0xFFFFF), (12345, 54321)):
            for c in {0, 1, 4095, 4096, 32768, 32769, 65534, 65535, 1023, 1024, 8192,
                      low * 2**gate // 2**16, high * 2**gate // 2**16 + 1}:
                inside = (c != 65535 and Fraction(low, 2**16) <= Fraction(c, 2**gate)
                          <= Fraction(high, 2**16))
                assert count_in_window(c, gate, low, high) == inside, (gate, low, high, c)

    # Reset window at e = 12: 4,096 to 32,768 counts
    counts = np.array([4095, 4096, 32768, 32769, 65535])
    assert window_failures(counts, 12, 1 << 16, 8 << 16) == 3
    assert window_failures([65535], 12, 0, 0xFFFFF) == 1


def test_tie_fraction_at_the_shortest_gate():
    counts, _ = ro.reconstruct_counts(ro.make_device(8), SIGMA, 31, gate=10)
    a, b = ro.pairs(counts)
    ties = int(np.count_nonzero(a == b))
    weight = sum(bin(w).count("1") for w in ro.reconstruct_words(counts))
    print(f"e = 10: {ties} tied bits of 3008, weight {weight}")
    assert 50 < ties < 140
    assert weight > 1284 + 4 * 27.4


# Commands

def test_round_trips(enrolled, device):
    counts, enrollment = enrolled
    assert enrollment["status"] == "OK" and enrollment["entropy_used"] == 111
    assert enrollment["record"][0] == 0x01281201
    print(f"enroll: {enrollment['class0']} class-0 bits, {enrollment['ones']} ones")
    for attempt in range(4):
        readout, _ = ro.reconstruct_counts(device, SIGMA, 1000 + attempt)
        result = block.reconstruct_ro(readout, enrollment["record"], entropy(50 + attempt))
        print(f"attempt {attempt}: {result['status']}, trials {result.get('trial1')} and "
              f"{result.get('trial2')}")
        assert result["status"] == "OK" and result["entropy_used"] == 17
        assert result["k_root"] == enrollment["k_root"]
        assert result["response"] == enrollment["response"]


def test_enroll_values(enrolled):
    counts, enrollment = enrolled
    fields = record.parse(enrollment["record"])
    ties = entropy(3)[17:111]
    msg = entropy(3)[:9]

    # Response, classes and offsets from the counts, recomputed group by group
    response = []
    classes = []
    for g in range(94):
        for p in range(32):
            s = int(sum(counts[g][m][2 * p] - counts[g][m][2 * p + 1] for m in range(16)))
            response.append(1 if s > 0 else 0 if s < 0 else (ties[g] >> p) & 1)
            classes.append(reference_class(s, 12, (123, 301, 684)))
    assert fields["classes"] == classes
    assert enrollment["class0"] == classes.count(0)
    codeword = gc.CODE.encode(msg)
    assert enrollment["codeword"] == codeword
    rm_bits = [b for s in codeword for b in rm.encode(s)]
    assert fields["offsets"] == [r ^ c for r, c in zip(response, rm_bits)]
    k_root, k_tag = hashing.kdf(block.bits_to_bytes(response))
    assert enrollment["k_root"] == k_root
    assert fields["tag"] == hashing.tag(k_tag, hashing.digest(
        record.words_to_bytes(enrollment["record"])))


def test_headers_name_the_source(enrolled, device):
    _, enrollment = enrolled
    readout, _ = ro.reconstruct_counts(device, SIGMA, 2000)
    words = enrollment["record"]
    assert record.source_of(words[0]) == record.SOURCE_RO
    for bit in range(32):
        bad = list(words)
        bad[0] ^= 1 << bit
        result = block.reconstruct_ro(readout, bad, entropy(bit))
        assert result["status"] == "ERR_HEADER" and result["entropy_used"] == 17

    # A record of the other source
    sram_words = list(words)
    sram_words[0] = 0x01280201
    assert block.reconstruct_ro(readout, sram_words, entropy(1))["status"] == "ERR_HEADER"
    p = sram.make_device(9)
    sram_enroll = block.enroll(sram.readouts(p, 16, 9), entropy(9))
    assert sram_enroll["record"][0] == 0x01280201
    result = block.reconstruct(sram.readouts(p, 1, 10)[0], words, entropy(2))
    assert result["status"] == "ERR_HEADER"
    result = block.reconstruct_ro(readout, sram_enroll["record"], entropy(2))
    assert result["status"] == "ERR_HEADER"

    # The readout is tested before the header
    dead = ro.with_dead(device, [100])
    broken, _ = ro.reconstruct_counts(dead, SIGMA, 2000)
    result = block.reconstruct_ro(broken, sram_enroll["record"], entropy(3))
    assert result["status"] == "ERR_HEALTH" and result["window"] == 1


def test_window_failures_end_commands(device):
    for name, f in (("dead", ro.with_dead(device, [4000])),
                    ("saturated", ro.with_saturated(device, [64 * 93 + 63]))):
        counts, _ = ro.enroll_counts(f, SIGMA, 5)
        result = block.enroll_ro(counts, entropy(5))
        print(f"{name} oscillator: enroll {result['status']}, window {result['window']}")
        assert result["status"] == "ERR_HEALTH" and result["entropy_used"] == 111
        assert result["window"] == 16
        counts, _ = ro.reconstruct_counts(f, SIGMA, 6)
        result = block.reconstruct_ro(counts, [0] * 296, entropy(6))
        assert result["status"] == "ERR_HEALTH" and result["entropy_used"] == 17

    # A slow array leaves the window at its lower edge
    slow = ro.all_equal_device(79.0)
    counts, _ = ro.reconstruct_counts(slow, SIGMA, 7)
    assert block.reconstruct_ro(counts, [0] * 296, entropy(7))["window"] > 0


def test_all_equal_array_fails_the_class0_limit():
    counts, _ = ro.enroll_counts(ro.all_equal_device(), SIGMA, 11)
    result = block.enroll_ro(counts, entropy(11))
    print(f"all-equal array: {result['class0']} class-0 bits, {result['ones']} ones, "
          f"{result['stuck']} stuck words")
    assert result["status"] == "ERR_HEALTH" and result["entropy_used"] == 111
    assert result["window"] == 0 and 1284 <= result["ones"] <= 1724 and result["stuck"] <= 1
    assert result["class0"] > 300

    # Every S is zero when the counts are equal, so the response is the tie words
    equal = np.full((94, 16, 64), 10240, dtype=np.int64)
    config = dict(ro.DEFAULTS, class0_max=3008)
    ties = entropy(12)
    result = block.enroll_ro(equal, ties, RELAXED, config)
    assert result["status"] == "OK" and result["class0"] == 3008
    assert result["response"] == b"".join(w.to_bytes(4, "little") for w in ties[17:111])


def test_class0_limit_is_inclusive(enrolled):
    counts, enrollment = enrolled
    limit = enrollment["class0"]
    config = dict(ro.DEFAULTS, class0_max=limit)
    assert block.enroll_ro(counts, entropy(3), config=config)["status"] == "OK"
    config["class0_max"] = limit - 1
    assert block.enroll_ro(counts, entropy(3), config=config)["status"] == "ERR_HEALTH"


def test_word_tests_on_majority_words(device):
    # Oscillator a of every pair much faster: every word is all ones
    fast_a = np.array(device)
    fast_a[0::2] += int(ro.to_fixed(5.0))
    counts, _ = ro.enroll_counts(fast_a, SIGMA, 13)
    result = block.enroll_ro(counts, entropy(13))
    assert result["status"] == "ERR_HEALTH" and result["window"] == 0
    assert result["ones"] == 3008 and result["stuck"] == 94
    assert result["class0"] == 0
    assert block.enroll_ro(counts, entropy(13), RELAXED)["status"] == "OK"


def test_other_gate_lengths(device):
    for gate in (10, 11):
        config = dict(ro.DEFAULTS, gate=gate)
        counts, _ = ro.enroll_counts(device, SIGMA, 20 + gate, gate=gate)
        enrollment = block.enroll_ro(counts, entropy(gate), config=config)
        readout, _ = ro.reconstruct_counts(device, SIGMA, 40 + gate, gate=gate)
        result = block.reconstruct_ro(readout, enrollment["record"], entropy(gate + 1),
                                      config=config)
        print(f"e = {gate}: enroll {enrollment['status']} ({enrollment['class0']} class 0), "
              f"reconstruct {result['status']}")
        assert enrollment["status"] == "OK" and result["status"] == "OK"
        assert result["k_root"] == enrollment["k_root"]


def test_vault_ro_and_fatal_fault(enrolled, device):
    _, enrollment = enrolled
    vault = Vault()
    readout, _ = ro.reconstruct_counts(device, SIGMA, 3000)
    assert vault.apply({"opcode": 2}, counts=readout, record=enrollment["record"],
                       entropy=entropy(4))["status"] == "OK"
    assert vault.root == enrollment["k_root"]
    assert vault.derive(0, PARENT_ROOT, 0x4, [0] * 8)["status"] == "OK"

    # ERR_FAULT posts, then zeroizes and refuses every push until reset
    result = vault.reconstruct_ro(readout, enrollment["record"], entropy(5), fault="ERR_FAULT")
    assert result["status"] == "ERR_FAULT" and result["code"] == 0x0B
    assert vault.vault_status() == 0 and vault.fatal
    assert not vault.accepts(OP_ENROLL)
    with pytest.raises(ValueError):
        vault.lock()
    vault.zeroize()
    assert vault.fatal
    vault.reset()
    assert vault.accepts(OP_ENROLL)
    assert vault.reconstruct_ro(readout, enrollment["record"], entropy(6))["status"] == "OK"

    # An ERR_FAULT in an enroll is fatal as well
    vault.enroll_ro(None, entropy(7), fault="ERR_FAULT")
    assert vault.fatal and vault.root is None
