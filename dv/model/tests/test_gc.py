# Generalized concatenated code: level-2 code, message order and two-level decoding

import random

import galois
import numpy as np
import pytest
import reedsolo

from igp_model import bch, gc, gmd, rm, rs

CODE = gc.CODE
FIELD = CODE.field
N = 47
NSYM = 8
GALOIS_FIELD = galois.GF(2**6, irreducible_poly=0x43)
GALOIS_RS = galois.ReedSolomon(63, 55, field=GALOIS_FIELD, c=1)
GALOIS_BCH = galois.BCH(63, 39)
CODEC = reedsolo.RSCodec(NSYM, nsize=63, fcr=1, prim=0x43, generator=2, c_exp=6)


def random_words(rng):
    return [rng.getrandbits(32) for _ in range(CODE.message_words)]


def clean(symbols):
    """Masked word and classes of a codeword received without error."""
    return CODE.to_bits(symbols), [3] * CODE.bits


def test_parameters():
    assert (CODE.n, CODE.k1, CODE.k2, CODE.nsym) == (47, 39, 23, 8)
    assert (CODE.message_bits, CODE.message_words, CODE.bits) == (257, 9, 3008)
    assert (CODE.trials, CODE.erase_step, CODE.block_bits) == (5, 2, 64)


def test_level2_generator_against_galois():
    g2 = bch.generator(FIELD, NSYM)
    assert len(g2) == 25
    assert bch.to_int(g2) == int(GALOIS_BCH.generator_poly) == 0x1DB2777
    product = [1]
    for exponent in (1, 3, 5, 7):
        minimal = bch.minimal_polynomial(FIELD, exponent)
        product = [int(c) for c in (galois.Poly(product) * galois.Poly(minimal)).coeffs]
    assert product == g2
    assert GALOIS_BCH.field.order == 2 and GALOIS_BCH.d >= 9


def test_level2_encode_against_galois():
    rng = random.Random(21)
    for _ in range(300):
        message = [rng.randrange(2) for _ in range(23)]
        word = bch.encode(message, FIELD, NSYM)
        assert len(word) == N and word[:23] == message
        assert word == [int(x) for x in GALOIS_BCH.encode(galois.GF2(message))]
        assert not GALOIS_BCH.detect(galois.GF2(word))


def test_level2_words_are_level1_words():
    rng = random.Random(22)
    basis = [[int(i == j) for j in range(23)] for i in range(23)]
    messages = basis + [[rng.randrange(2) for _ in range(23)] for _ in range(200)]
    for message in messages:
        word = bch.encode(message, FIELD, NSYM)
        assert rs.syndromes(word, FIELD, NSYM) == [0] * NSYM
        assert not GALOIS_RS.detect(GALOIS_FIELD(word))
        assert list(CODEC.encode(word[:39])) == word


def test_message_bit_order():
    # Message bit i is word i div 32 bit i mod 32
    for i in range(CODE.message_bits):
        words = [0] * 9
        words[i // 32] = 1 << (i % 32)
        symbols, bits = CODE.split_message(words)
        if i < 234:
            assert symbols[i // 6] == 1 << (i % 6) and sum(symbols) == 1 << (i % 6)
            assert not any(bits)
        else:
            assert not any(symbols) and bits == [int(j == i - 234) for j in range(23)]

    # Bits 1 to 31 of word 8 are not used
    words = [0] * 8 + [0xFFFFFFFE]
    assert CODE.encode(words) == [0] * N
    with pytest.raises(ValueError):
        CODE.split_message([0] * 8)


def test_encode_against_references():
    rng = random.Random(23)
    for _ in range(100):
        words = random_words(rng)
        symbols, bits = CODE.split_message(words)
        value = sum(w << (32 * i) for i, w in enumerate(words))
        assert symbols == [(value >> (6 * j)) & 63 for j in range(39)]
        assert bits == [(value >> (234 + j)) & 1 for j in range(23)]

        blocks = CODE.encode(words)
        a, s = gc.unpack(blocks)
        assert a == list(CODEC.encode(symbols))
        assert s == [int(x) for x in GALOIS_BCH.encode(galois.GF2(bits))]
        assert gc.pack(a, s) == blocks

        # Block b carries parity(a_b AND k) XOR s_b in response bits 64b to 64b + 63
        stream = CODE.to_bits(blocks)
        for b in rng.sample(range(N), 4):
            for k in range(64):
                assert stream[64 * b + k] == rm.parity(a[b] & k) ^ s[b]


def test_clean_and_masked_decode():
    rng = random.Random(24)
    for _ in range(10):
        c = CODE.encode(random_words(rng))
        c_m = CODE.encode(random_words(rng))
        y = [x ^ z for x, z in zip(CODE.to_bits(c), CODE.to_bits(c_m))]
        result = CODE.decode(y, [rng.randrange(1, 4) for _ in range(CODE.bits)])
        assert result["status"] == "OK"
        assert result["decoded"] == [x ^ z for x, z in zip(c, c_m)]
        assert result["level1"]["chosen"] == 0 and result["level2"]["chosen"] == 0


def flip_blocks(y, blocks):
    """Complement whole blocks: the index stays, the level-2 bit flips."""
    out = list(y)
    for b in blocks:
        for k in range(64 * b, 64 * b + 64):
            out[k] ^= 1
    return out


@pytest.mark.parametrize("trial", range(5))
def test_level2_trial_boundary(trial):
    # 2 tau + delta = 8 at level 2: 4 - i flipped signs beside 2i low-reliability blocks
    rng = random.Random(30 + trial)
    delta = 2 * trial
    tau = (NSYM - delta) // 2
    for _ in range(6):
        c = CODE.encode(random_words(rng))
        y, classes = clean(c)
        low = rng.sample(range(N), delta)
        rest = [b for b in range(N) if b not in low]
        errors = rng.sample(rest, tau)
        wrong_low = rng.sample(low, rng.randrange(delta + 1))
        y = flip_blocks(y, errors + wrong_low)

        # Weaken the erased blocks so they rank first, in this order
        for rank, b in enumerate(low):
            for k in range(64 * b, 64 * b + delta - rank):
                classes[k] = 1
        result = CODE.decode(y, classes)
        level2 = result["level2"]
        assert result["level1"]["chosen"] == 0
        assert level2["ranking"][:delta] == low
        assert level2["passed"][trial]
        assert gc.pack(gc.unpack(c)[0], level2["candidates"][trial]) == c
        assert result["status"] == "OK"
        if level2["chosen"] == trial:
            assert result["decoded"] == c


def test_level2_failure_gives_err_decode():
    # Five flipped signs on strong blocks: no level-2 trial gives a binary codeword
    rng = random.Random(50)
    found = None
    for attempt in range(200):
        c = CODE.encode(random_words(rng))
        y, classes = clean(c)
        errors = rng.sample(range(2 * (CODE.trials - 1), N), 5)
        result = CODE.decode(flip_blocks(y, errors), classes)
        details = result["level2"]["details"]
        if not any(detail["binary"] for detail in details[1:]):
            found = (attempt, c, errors, result)
            break
    assert found is not None
    attempt, c, errors, result = found
    print(f"attempt {attempt}: flipped blocks {sorted(errors)}")
    level2 = result["level2"]
    assert result["level1"]["chosen"] == 0
    assert result["level1"]["decoded"] == gc.unpack(c)[0]

    # Trial 0 fails its recheck, trials 1 to 4 give words with symbols other than 0 and 1
    assert not level2["details"][0]["codeword"]
    for trial in range(1, 5):
        assert any(symbol > 1 for symbol in level2["candidates"][trial])
    assert level2["details"][4]["codeword"]
    assert level2["passed"] == [False] * 5 and level2["chosen"] is None
    assert result["status"] == "ERR_DECODE" and result["decoded"] is None

    # Without the binary test trial 4 would pass on an RS codeword
    reliabilities = [abs(v) for v in result["correlations"]]
    plain = gmd.decode(result["received2"], reliabilities, FIELD, NSYM, CODE.trials,
                       CODE.erase_step)
    assert plain["passed"][4]


def wrong_index_block(rng, a_b, s_b):
    """A block whose largest |F| sits at another index with the other sign."""
    other = a_b ^ rng.randrange(1, 64)
    right = rm.encode((a_b << 1) | s_b)
    wrong = rm.encode((other << 1) | (s_b ^ 1))
    differ = [k for k in range(64) if right[k] != wrong[k]]
    assert len(differ) == 32
    keep = set(rng.sample(differ, 12))
    y = [right[k] if k in keep else wrong[k] for k in range(64)]
    return other, y


def test_wrong_index_corrected_by_level1():
    rng = random.Random(60)
    for _ in range(20):
        c = CODE.encode(random_words(rng))
        a, s = gc.unpack(c)
        y, classes = clean(c)
        b = rng.randrange(N)
        other, block = wrong_index_block(rng, a[b], s[b])
        y[64 * b:64 * b + 64] = block

        # The block alone decides the wrong index, with the other sign there
        index, margin, spectrum = rm.decode(block, [3] * 64)
        assert index == other and margin > 0
        assert spectrum[other] == (7 if s[b] else -7) * 40
        assert spectrum[a[b]] == (-7 if s[b] else 7) * 24
        assert rm.sign_bit(spectrum[other]) != rm.sign_bit(spectrum[a[b]]) == s[b]

        # Level 1 corrects the index and level 2 reads the sign at the right one
        result = CODE.decode(y, classes)
        assert result["blocks"][b][0] == other
        assert result["level1"]["decoded"][b] == a[b]
        assert result["level1"]["chosen"] == 0
        assert result["correlations"][b] == spectrum[a[b]]
        assert result["received2"][b] == s[b]
        assert result["status"] == "OK" and result["decoded"] == c


@pytest.mark.parametrize("trial", range(5))
def test_level1_trial_boundary(trial):
    # 2 tau + delta = 8 at level 1: 4 - i wrong indices beside 2i blocks of weight 0
    rng = random.Random(40 + trial)
    delta = 2 * trial
    tau = (NSYM - delta) // 2
    for _ in range(6):
        c = CODE.encode(random_words(rng))
        a, _ = gc.unpack(c)
        y, classes = clean(c)
        low = sorted(rng.sample(range(N), delta))
        for b in low:
            classes[64 * b:64 * b + 64] = [0] * 64
        rest = [b for b in range(N) if b not in low]
        errors = rng.sample(rest, tau)
        for b in errors:
            y[64 * b:64 * b + 64] = wrong_index_block(rng, a[b], rng.randrange(2))[1]
        y = [bit ^ (rng.randrange(2) if classes[k] == 0 else 0) for k, bit in enumerate(y)]

        result = CODE.decode(y, classes)
        level1 = result["level1"]
        assert all(result["blocks"][b][0] != a[b] for b in errors)
        assert level1["ranking"][:delta] == low
        assert level1["passed"][trial] and level1["candidates"][trial] == a

        # An earlier trial may pass on a wrong codeword, which the tag then catches
        if level1["chosen"] == trial:
            assert result["status"] == "OK" and result["decoded"] == c


def test_decoder_uses_first_passing_level1_word():
    # Level 2 correlates at the level-1 word of the first passing trial
    rng = random.Random(70)
    c = CODE.encode(random_words(rng))
    a, _ = gc.unpack(c)
    y, classes = clean(c)
    for b in rng.sample(range(N), 3):
        y[64 * b:64 * b + 64] = wrong_index_block(rng, a[b], 0)[1]
    result = CODE.decode(y, classes)
    chosen = result["level1"]["chosen"]
    word = result["level1"]["candidates"][chosen]
    for b in range(N):
        expected = rm.correlate(y[64 * b:64 * b + 64], classes[64 * b:64 * b + 64], word[b])
        assert result["correlations"][b] == expected
    assert np.array_equal(result["received2"], [rm.sign_bit(v) for v in result["correlations"]])
