# Reed-Solomon model against galois and reedsolo

import random

import galois
import numpy as np
import pytest
import reedsolo

from igp_model import gmd, rs
from igp_model.gf import GF

N = 47
K = 39
NSYM = 8

FIELD = GF()
GALOIS_FIELD = galois.GF(2**6, irreducible_poly=0x43)
GALOIS_CODE = galois.ReedSolomon(63, 55, field=GALOIS_FIELD, c=1)
CODEC = reedsolo.RSCodec(NSYM, nsize=63, fcr=1, prim=0x43, generator=2, c_exp=6)

# Every (errors, erasures) pair inside the radius 2 tau + delta <= 8
INSIDE = [(tau, delta) for delta in range(NSYM + 1) for tau in range((NSYM - delta) // 2 + 1)]


def random_message(rng):
    return [rng.randrange(64) for _ in range(K)]


def corrupt(rng, word, errors, erasures):
    """Return (received, error positions, erasure positions in random order)."""
    positions = rng.sample(range(N), errors + erasures)
    received = list(word)
    for p in positions[:errors]:
        received[p] ^= rng.randrange(1, 64)
    for p in positions[errors:]:
        received[p] ^= rng.randrange(64)
    return received, positions[:errors], positions[errors:]


def test_field_against_galois():
    rng = random.Random(1)
    for a in range(64):
        for b in range(64):
            assert FIELD.mul(a, b) == int(GALOIS_FIELD(a) * GALOIS_FIELD(b))
        if a:
            assert FIELD.inv(a) == int(GALOIS_FIELD(a) ** -1)
            x = rng.randrange(64)
            assert FIELD.div(FIELD.mul(x, a), a) == x
        e = rng.randrange(200)
        assert FIELD.pow(a, e) == int(GALOIS_FIELD(a) ** e)
    assert FIELD.inv(0) == 0
    assert FIELD.alpha_pow(1) == 2 == int(GALOIS_FIELD.primitive_element)
    assert FIELD.order == 63


def test_generator_against_galois():
    expected = [int(c) for c in GALOIS_CODE.generator_poly.coeffs]
    assert rs.generator(FIELD, NSYM) == expected
    print(f"g(x) coefficients, highest power first: {expected}")


def test_encode_against_references():
    rng = random.Random(2)
    for _ in range(300):
        msg = random_message(rng)
        word = rs.encode(msg, FIELD, NSYM)
        assert len(word) == N
        assert word[:K] == msg
        assert word == list(CODEC.encode(msg))
        assert word == [int(x) for x in GALOIS_CODE.encode(GALOIS_FIELD(msg))]
        assert rs.syndromes(word, FIELD, NSYM) == [0] * NSYM


def test_syndromes_against_galois():
    rng = random.Random(3)
    for _ in range(200):
        word = [rng.randrange(64) for _ in range(N)]
        poly = galois.Poly(GALOIS_FIELD(word))
        expected = [int(poly(GALOIS_FIELD.primitive_element ** k)) for k in range(1, NSYM + 1)]
        assert rs.syndromes(word, FIELD, NSYM) == expected


@pytest.mark.parametrize("errors,erasures", INSIDE)
def test_decode_trial_corrects(errors, erasures):
    rng = random.Random(100 * errors + erasures)
    for _ in range(20):
        msg = random_message(rng)
        word = rs.encode(msg, FIELD, NSYM)
        received, error_pos, erasure_pos = corrupt(rng, word, errors, erasures)
        candidate, passed, detail = rs.decode_trial(received, erasure_pos, FIELD, NSYM)
        assert passed
        assert candidate == word
        assert len(detail["lambda"]) == NSYM + 1

        # Lambda is a scaled errata locator
        locator = [1] + [0] * NSYM
        for p in error_pos + erasure_pos:
            x = FIELD.alpha_pow(N - 1 - p)
            locator = [c ^ FIELD.mul(x, q) for c, q in zip(locator, [0] + locator[:-1])]
        scale = detail["lambda"][0]
        assert scale != 0
        assert detail["lambda"] == [FIELD.mul(scale, c) for c in locator]
        assert sorted(p for p, _ in detail["errors"]) == sorted(error_pos + erasure_pos)

        # Same received word through both references
        decoded, _, _ = CODEC.decode(received, erase_pos=erasure_pos or None)
        assert list(decoded) == msg
        mask = np.zeros(N, dtype=bool)
        mask[erasure_pos] = True
        reference = GALOIS_CODE.decode(GALOIS_FIELD(received), erasures=mask)
        assert [int(x) for x in reference] == msg


def test_decode_trial_beyond_capacity_never_lies():
    rng = random.Random(7)
    failures = 0
    for _ in range(300):
        word = rs.encode(random_message(rng), FIELD, NSYM)
        received, _, erasure_pos = corrupt(rng, word, 5, 0)
        candidate, passed, _ = rs.decode_trial(received, erasure_pos, FIELD, NSYM)
        if passed:
            assert rs.syndromes(candidate, FIELD, NSYM) == [0] * NSYM
        else:
            failures += 1
    print(f"5 errors: {failures} of 300 trials fail their recheck")
    assert failures > 200


def test_binary_pass_test():
    rng = random.Random(8)
    word = rs.encode(random_message(rng), FIELD, NSYM)
    assert any(s > 1 for s in word)
    plain = rs.decode_trial(word, [], FIELD, NSYM)
    binary = rs.decode_trial(word, [], FIELD, NSYM, binary=True)
    assert plain[1] and not binary[1]
    assert binary[2]["codeword"] and not binary[2]["binary"]
    zero = rs.decode_trial([0] * N, [], FIELD, NSYM, binary=True)
    assert zero[1] and zero[2]["binary"]


@pytest.mark.parametrize("trial", range(5))
def test_gmd_trial_boundary(trial):
    # Trial i erases 2i symbols and corrects 4 - i errors outside them, 2 tau + delta = 8
    rng = random.Random(11 + trial)
    delta = 2 * trial
    tau = (NSYM - delta) // 2
    for _ in range(60):
        word = rs.encode(random_message(rng), FIELD, NSYM)
        low = rng.sample(range(N), delta)
        rest = [p for p in range(N) if p not in low]
        errors = rng.sample(rest, tau)
        inside = rng.sample(low, rng.randrange(delta + 1))
        received = list(word)
        margins = [rng.randrange(40, 200) for _ in range(N)]
        for rank, p in enumerate(low):
            margins[p] = 2 * rank
        for p in errors + inside:
            received[p] ^= rng.randrange(1, 64)
        result = gmd.decode(received, margins, FIELD, NSYM)
        assert result["ranking"][:delta] == low
        assert result["passed"][trial]
        assert result["candidates"][trial] == word
        assert result["chosen"] == result["passed"].index(True)
        if tau + len(inside) > 4:
            assert not result["passed"][0] or result["candidates"][0] != word
        if result["chosen"] == trial:
            assert result["decoded"] == word


def test_gmd_last_trial_always_passes():
    # Erasing nsym symbols always leaves exactly one codeword, so trial 4 never fails
    rng = random.Random(13)
    for _ in range(50):
        received = [rng.randrange(64) for _ in range(N)]
        margins = [rng.randrange(0, 50) for _ in range(N)]
        result = gmd.decode(received, margins, FIELD, NSYM)
        assert result["passed"][4]
        assert result["decoded"] is not None
        assert len(result["candidates"]) == 5


def test_gmd_rank_ties():
    assert gmd.rank([3, 1, 1, 0, 3]) == [3, 1, 2, 0, 4]
