# Reed-Muller model against brute-force correlation

import random

import pytest

from igp_model import rm


def brute_force(y_bits, classes, m=6, weights=(0, 1, 3, 7)):
    """Correlate with every linear word and apply the tie rules directly."""
    n = 1 << m
    scores = []
    for u in range(n):
        total = 0
        for k in range(n):
            v = weights[classes[k]] * (1 if y_bits[k] == 0 else -1)
            total += v * (-1 if bin(u & k).count("1") & 1 else 1)
        scores.append(total)
    magnitudes = [abs(f) for f in scores]
    best = magnitudes.index(max(magnitudes))
    others = magnitudes[:best] + magnitudes[best + 1:]
    return best, magnitudes[best] - max(others), scores


def test_encode_definition():
    for symbol in range(128):
        bits = rm.encode(symbol)
        assert len(bits) == 64
        for k in range(64):
            expected = (symbol & 1) ^ (bin((symbol >> 1) & k).count("1") & 1)
            assert bits[k] == expected


def test_encode_is_linear():
    for a in range(0, 128, 5):
        for b in range(0, 128, 7):
            joint = [x ^ y for x, y in zip(rm.encode(a), rm.encode(b))]
            assert rm.encode(a ^ b) == joint


def test_clean_blocks_decode():
    classes = [3] * 64
    for symbol in range(128):
        index, margin, spectrum = rm.decode(rm.encode(symbol), classes)
        assert index == symbol >> 1
        assert margin == 7 * 64
        assert spectrum[index] == (-7 if symbol & 1 else 7) * 64
        correlation = rm.correlate(rm.encode(symbol), classes, index)
        assert correlation == spectrum[index]
        assert rm.sign_bit(correlation) == symbol & 1


@pytest.mark.parametrize("m", [4, 6])
def test_noisy_against_brute_force(m):
    rng = random.Random(5 + m)
    n = 1 << m
    for _ in range(150):
        symbol = rng.randrange(2 * n)
        flips = rng.choice([0, n // 16, n // 8, n // 4, n // 2, 3 * n // 4])
        y = [b ^ (1 if rng.randrange(n) < flips else 0) for b in rm.encode(symbol, m)]
        classes = [rng.randrange(4) for _ in range(n)]
        expected = brute_force(y, classes, m)
        assert rm.decode(y, classes, m) == expected

        # The level-2 correlation is the spectrum value at any index
        for index in (symbol >> 1, rng.randrange(n)):
            assert rm.correlate(y, classes, index, m) == expected[2][index]


def test_ranges_fit_the_widths():
    # |F(u)| <= 7 x 64 = 448: 10 bits signed for F, 9 bits unsigned for margins
    y = [0] * 64
    index, margin, spectrum = rm.decode(y, [3] * 64)
    assert (index, margin) == (0, 448)
    assert max(abs(f) for f in spectrum) == 448 < 1 << 9
    assert rm.correlate([1] * 64, [3] * 64, 0) == -448 >= -(1 << 9)


def test_ties_pick_smallest_index():
    # All-zero weights give F = 0 everywhere: index 0, zero margin, received bit 0
    y = [random.Random(6).randrange(2) for _ in range(64)]
    assert rm.decode(y, [0] * 64)[:2] == (0, 0)
    assert rm.sign_bit(rm.correlate(y, [0] * 64, 17)) == 0

    # Two equally likely words tie on magnitude
    rng = random.Random(8)
    ties = 0
    for _ in range(300):
        y = [rng.randrange(2) for _ in range(64)]
        classes = [rng.choice([0, 1]) for _ in range(64)]
        result = rm.decode(y, classes)
        assert result == brute_force(y, classes)
        ties += result[1] == 0
    print(f"{ties} of 300 random blocks tie")
    assert ties > 0


def test_sign_bit_rule():
    assert [rm.sign_bit(v) for v in (-448, -1, 0, 1, 448)] == [1, 1, 0, 0, 0]
