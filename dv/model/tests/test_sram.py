# SRAM model, health tests and the testbench generator

import numpy as np

from igp_model import sram
from igp_model.health import health, stuck_words


def test_spread_calibration():
    for error, expected in [(0.15, 1.9626), (0.22, 1.2088)]:
        spread = sram.spread_for_error(error)
        assert abs(spread - expected) < 1e-4
        assert abs(sram.mean_error(spread) - error) < 1e-5


def test_device_error_rate():
    p = np.concatenate([sram.make_device(seed) for seed in range(20)])
    assert abs(np.minimum(p, 1 - p).mean() - 0.15) < 0.005
    assert abs(p.mean() - 0.5) < 0.01


def test_devices_and_readouts_are_seeded():
    assert np.array_equal(sram.make_device(3), sram.make_device(3))
    assert not np.array_equal(sram.make_device(3), sram.make_device(4))
    p = sram.make_device(3)
    assert sram.readouts(p, 2, 9) == sram.readouts(p, 2, 9)
    first, second = sram.readouts(p, 2, 9)
    assert len(first) == 94 and first != second


def test_word_packing():
    bits = [0] * 3008
    bits[32 * 5 + 7] = 1
    bits[3007] = 1
    words = sram.bits_to_words(bits)
    assert words[5] == 1 << 7 and words[93] == 1 << 31
    assert sram.words_to_bits(words) == bits


def test_p16_file(tmp_path):
    p = np.array([0.0, 0.5, 1.0, 0.25, 1e-9])
    path = tmp_path / "p16.hex"
    sram.write_p16_hex(p, path)
    assert path.read_text().split() == ["0000", "8000", "ffff", "4000", "0000"]


def test_xorshift_definition():
    # Reference steps written out with explicit 64-bit masking
    x = 0x0123456789ABCDEF
    state = x
    for _ in range(5):
        x ^= x >> 12
        x = (x ^ (x << 25)) % (1 << 64)
        x ^= x >> 27
        state, out = sram.xorshift64star(state)
        assert state == x
        assert out == (x * 0x2545F4914F6CDD1D) % (1 << 64)


def test_prng_readouts():
    p16 = sram.to_p16(sram.make_device(7))
    runs = sram.prng_readouts(p16, 3, seed=0xDEADBEEF)
    assert sram.prng_readouts(p16, 2, seed=0xDEADBEEF) == runs[:2]
    assert runs[0] != runs[1]

    # The state runs on across power-ups, so readout 1 follows 3008 draws
    state = 0xDEADBEEF
    for _ in range(3008):
        state, _ = sram.xorshift64star(state)
    bits = []
    for threshold in p16:
        state, out = sram.xorshift64star(state)
        bits.append(int((out >> 48) < threshold))
    assert sram.bits_to_words(bits) == runs[1]

    # Constant cells read constant values
    assert sram.prng_readouts([0] * 64, 1, 5)[0] == [0, 0]
    assert sram.prng_readouts([65535] * 64, 1, 5)[0][0] != 0


def test_health_on_model_readouts():
    p = sram.make_device(11)
    for readout in sram.readouts(p, 16, 11):
        assert health(readout)[0]


def test_health_failures():
    assert health([0] * 94) == (False, 0, 94)
    assert not health([0x5A5AA5A5] * 94)[0]
    assert stuck_words([0x5A5AA5A5] * 94) == 93

    # Balanced words, one stuck word passes and two fail
    base = [(0x9E3779B9 * (w + 1)) & 0xFFFFFFFF for w in range(94)]
    assert stuck_words(base) == 0
    one = list(base)
    one[10] = one[9]
    assert stuck_words(one) == 1
    two = list(one)
    two[50] = 0xFFFFFFFF
    assert stuck_words(two) == 2
    assert not health(two, hw_min=0, hw_max=3008)[0]
    assert health(one, hw_min=0, hw_max=3008)[0]

    # Bias limits are inclusive
    ones = sum(bin(w).count("1") for w in base)
    assert health(base, hw_min=ones, hw_max=ones)[0]
    assert not health(base, hw_min=ones + 1, hw_max=3008)[0]
    assert not health(base, hw_min=0, hw_max=ones - 1)[0]
