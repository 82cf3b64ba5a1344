# P-256 arithmetic against affine arithmetic and cryptography

import os
import random
import re

import pytest
from cryptography.hazmat.primitives.asymmetric import ec

from igp_model import p256
from igp_model.p256 import INFINITY, N, P

EDGE_SCALARS = [1, 2, 3, N - 2, N - 1, 1 << 128, 1 << 255]


def reference_point(k):
    numbers = ec.derive_private_key(k, ec.SECP256R1()).public_key().public_numbers()
    return (numbers.x, numbers.y)


def probably_prime(value):
    return all(pow(base, value - 1, value) == 1 for base in [2, 3, 5, 7, 11, 13, 17, 19, 23])


def random_point(rng):
    return p256.affine_mul(rng.randrange(1, N), p256.G)


def test_constants():
    print("checking the curve constants")
    assert probably_prime(P) and probably_prime(N)
    assert P == 2**256 - 2**224 + 2**192 + 2**96 - 1
    assert p256.G == reference_point(1)
    assert p256.on_curve(p256.G)
    assert p256.affine_mul(N - 1, p256.G) == p256.negate(p256.G)
    assert p256.affine_add(p256.affine_mul(N - 1, p256.G), p256.G) is INFINITY
    assert p256.B3 == 3 * p256.B % P


def test_affine_reference_against_cryptography():
    rng = random.Random(11)
    for k in EDGE_SCALARS + [rng.randrange(1, N) for _ in range(6)]:
        assert p256.affine_mul(k, p256.G) == reference_point(k)


def test_inversion_and_montgomery():
    rng = random.Random(12)
    for modulus, invert in [(P, p256.inv_p), (N, p256.inv_n)]:
        for value in [1, 2, modulus - 1, modulus - 2] + [rng.randrange(1, modulus) for _ in range(8)]:
            assert value * invert(value) % modulus == 1
        assert invert(0) == 0
        a, b = rng.randrange(modulus), rng.randrange(modulus)
        product = p256.montgomery_mul(p256.to_montgomery(a, modulus), p256.to_montgomery(b, modulus),
                                      modulus)
        assert p256.from_montgomery(product, modulus) == a * b % modulus


def test_reduce_plus_one_edges():
    for modulus in [P, N]:
        assert p256.reduce_plus_one(0, modulus) == 1
        assert p256.reduce_plus_one(modulus - 2, modulus) == modulus - 1
        assert p256.reduce_plus_one(modulus - 1, modulus) == 1
        top = (1 << 448) - 1
        assert p256.reduce_plus_one(top, modulus) == top % (modulus - 1) + 1


def test_complete_addition_against_affine():
    rng = random.Random(13)
    print("checking complete addition and doubling on random points")
    for _ in range(20):
        p1 = random_point(rng)
        p2 = random_point(rng)
        a = p256.to_projective(p1, rng.randrange(1, P))
        b = p256.to_projective(p2, rng.randrange(1, P))
        total = p256.add(a, b)
        assert p256.projective_on_curve(total)
        assert p256.to_affine(total) == p256.affine_add(p1, p2)
        assert p256.add(b, a) == total

        twice = p256.double(a)
        assert p256.to_affine(twice) == p256.affine_add(p1, p1)
        assert p256.add(a, a) == twice


@pytest.mark.parametrize("scale", [1, 2, P - 1])
def test_complete_formulas_exceptional_cases(scale):
    rng = random.Random(14)
    point = random_point(rng)
    a = p256.to_projective(point, scale)
    minus = p256.to_projective(p256.negate(point), 7)
    infinity = p256.to_projective(INFINITY, scale)

    assert p256.to_affine(p256.add(a, minus)) is INFINITY
    assert p256.to_affine(p256.add(a, infinity)) == point
    assert p256.to_affine(p256.add(infinity, a)) == point
    assert p256.to_affine(p256.add(infinity, infinity)) is INFINITY
    assert p256.to_affine(p256.double(infinity)) is INFINITY
    assert p256.to_affine(p256.add(a, p256.to_projective(point, 5))) == p256.affine_add(point, point)
    for value in [p256.add(a, minus), p256.add(a, infinity), p256.double(infinity)]:
        assert p256.projective_on_curve(value)


@pytest.mark.parametrize("m", [0, 1, (1 << 64) - 1])
@pytest.mark.parametrize("lam", [1, P - 1, 0x1234567890ABCDEF])
def test_ladder_chosen_scalars(m, lam):
    print(f"ladder with m = {m:#x}, lambda = {lam:#x}")
    for k in EDGE_SCALARS:
        run = p256.scalar_mult(k, m, lam)
        assert run["point"] == reference_point(k)
        assert run["executed"] == k + m * N
        assert len(run["bits"]) == p256.LADDER_BITS
        assert p256.projective_on_curve(run["r0"])
        assert run["r0"][2] != 0
        assert p256.projective_equal(run["r1"], p256.add(run["r0"], p256.to_projective(p256.G)))


def test_ladder_random_scalars():
    rng = random.Random(15)
    for _ in range(8):
        k = rng.randrange(1, N)
        m = rng.getrandbits(64)
        lam = rng.randrange(1, P)
        run = p256.scalar_mult(k, m, lam)
        assert run["point"] == reference_point(k)
        assert run["executed"] == k + m * N


def test_ladder_steps_keep_the_invariant():
    rng = random.Random(16)
    k = rng.randrange(1, N)
    m = rng.getrandbits(64)
    lam = rng.randrange(1, P)
    run = p256.ladder(p256.blinded_scalar(k, m), lam, trace=True)
    assert len(run["steps"]) == p256.LADDER_BITS
    base = p256.to_projective(p256.G)
    prefix = 0
    for step, (r0, r1) in enumerate(run["steps"]):
        prefix = (prefix << 1) | run["bits"][step]
        if step % 40 == 0 or step == p256.LADDER_BITS - 1:
            assert p256.to_affine(r0) == p256.affine_mul(prefix % N, p256.G)
            assert p256.projective_equal(r1, p256.add(r0, base))
    assert run["steps"][-1] == (run["r0"], run["r1"])


def test_ladder_start_points():
    r0, r1 = p256.ladder_start(5)
    assert r0 == (0, 5, 0)
    assert r1 == (5 * p256.GX % P, 5 * p256.GY % P, 5)
    assert p256.scalar_mult(0)["point"] is INFINITY


def test_scalar_too_wide_is_refused():
    with pytest.raises(ValueError):
        p256.scalar_bits(1 << 320)


def test_constants_of_the_specification():
    path = os.path.join(os.path.dirname(__file__), "..", "..", "..", "doc", "interface.rst")
    text = open(path).read()
    section = text[text.index("\nCurve\n~~~~~"):text.index("\nKey derivation\n")]
    rows = dict(re.findall(r"\* - (\w+)\n\s+- ([0-9A-F ]{71})\n", section))
    expected = {"p": P, "n": N, "b": p256.B, "x_G": p256.GX, "y_G": p256.GY}
    assert set(rows) == set(expected)
    for name, value in expected.items():
        assert int(rows[name].replace(" ", ""), 16) == value, name
