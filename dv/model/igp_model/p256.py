# NIST P-256 arithmetic

P = 0xFFFFFFFF00000001000000000000000000000000FFFFFFFFFFFFFFFFFFFFFFFF
N = 0xFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551
A = P - 3
B = 0x5AC635D8AA3A93E7B3EBBD55769886BC651D06B0CC53B0F63BCE3C3E27D2604B
GX = 0x6B17D1F2E12C4247F8BCE6E563A440F277037D812DEB33A0F4A13945D898C296
GY = 0x4FE342E2FE1A7F9B8EE7EB4A7C0F9E162BCE33576B315ECECBB6406837BF51F5
G = (GX, GY)
B3 = 3 * B % P

WIDTH = 256
LADDER_BITS = 320
MONTGOMERY_R = 1 << WIDTH

# Affine points are (x, y) tuples, and INFINITY is None
INFINITY = None


# Field and scalar arithmetic

def fp(value):
    return value % P


def fn(value):
    return value % N


def inv_p(value):
    """Inverse mod p by Fermat, x^(p-2). The inverse of 0 is 0."""
    return pow(value % P, P - 2, P)


def inv_n(value):
    """Inverse mod n by Fermat, x^(n-2). The inverse of 0 is 0."""
    return pow(value % N, N - 2, N)


def to_montgomery(value, modulus):
    return value * MONTGOMERY_R % modulus


def from_montgomery(value, modulus):
    return value * pow(MONTGOMERY_R, -1, modulus) % modulus


def montgomery_mul(a, b, modulus):
    """a b R^-1 mod modulus, the engine's multiply."""
    return a * b * pow(MONTGOMERY_R, -1, modulus) % modulus


def reduce_plus_one(value, modulus):
    """(value mod (modulus - 1)) + 1, a value from 1 to modulus - 1."""
    return value % (modulus - 1) + 1


# Affine points

def on_curve(point):
    if point is INFINITY:
        return True
    x, y = point
    return 0 <= x < P and 0 <= y < P and (y * y - (x * x * x + A * x + B)) % P == 0


def negate(point):
    if point is INFINITY:
        return INFINITY
    x, y = point
    return (x, (-y) % P)


def affine_add(p1, p2):
    if p1 is INFINITY:
        return p2
    if p2 is INFINITY:
        return p1
    x1, y1 = p1
    x2, y2 = p2
    if x1 == x2:
        if (y1 + y2) % P == 0:
            return INFINITY
        slope = (3 * x1 * x1 + A) * inv_p(2 * y1) % P
    else:
        slope = (y2 - y1) * inv_p(x2 - x1) % P
    x3 = (slope * slope - x1 - x2) % P
    y3 = (slope * (x1 - x3) - y1) % P
    return (x3, y3)


def affine_mul(k, point):
    """k P by double-and-add on affine points, the reference for the ladder."""
    result = INFINITY
    addend = point
    k = k % N if point is not INFINITY else 0
    while k:
        if k & 1:
            result = affine_add(result, addend)
        addend = affine_add(addend, addend)
        k >>= 1
    return result


# Projective points (X : Y : Z) on Y^2 Z = X^3 - 3 X Z^2 + b Z^3

def to_projective(point, scale=1):
    if point is INFINITY:
        return (0, scale % P, 0)
    x, y = point
    return (x * scale % P, y * scale % P, scale % P)


def to_affine(point):
    """Affine point of (X : Y : Z) with Z^-1 by Fermat; Z = 0 gives INFINITY."""
    x, y, z = point
    if z % P == 0:
        return INFINITY
    z_inv = inv_p(z)
    return (x * z_inv % P, y * z_inv % P)


def projective_on_curve(point):
    x, y, z = point
    return (y * y * z - (x * x * x - 3 * x * z * z + B * z * z * z)) % P == 0


def projective_equal(p1, p2):
    """Same point in projective form, by cross products with the Z coordinates."""
    x1, y1, z1 = p1
    x2, y2, z2 = p2
    return (x1 * z2 - x2 * z1) % P == 0 and (y1 * z2 - y2 * z1) % P == 0


def add(p1, p2):
    """Complete addition for a = -3, Renes, Costello and Batina, Algorithm 4."""
    x1, y1, z1 = p1
    x2, y2, z2 = p2
    t0 = x1 * x2 % P
    t1 = y1 * y2 % P
    t2 = z1 * z2 % P
    t3 = (x1 + y1) % P
    t4 = (x2 + y2) % P
    t3 = t3 * t4 % P
    t4 = (t0 + t1) % P
    t3 = (t3 - t4) % P
    t4 = (y1 + z1) % P
    x3 = (y2 + z2) % P
    t4 = t4 * x3 % P
    x3 = (t1 + t2) % P
    t4 = (t4 - x3) % P
    x3 = (x1 + z1) % P
    y3 = (x2 + z2) % P
    x3 = x3 * y3 % P
    y3 = (t0 + t2) % P
    y3 = (x3 - y3) % P
    z3 = B * t2 % P
    x3 = (y3 - z3) % P
    z3 = (x3 + x3) % P
    x3 = (x3 + z3) % P
    z3 = (t1 - x3) % P
    x3 = (t1 + x3) % P
    y3 = B * y3 % P
    t1 = (t2 + t2) % P
    t2 = (t1 + t2) % P
    y3 = (y3 - t2) % P
    y3 = (y3 - t0) % P
    t1 = (y3 + y3) % P
    y3 = (t1 + y3) % P
    t1 = (t0 + t0) % P
    t0 = (t1 + t0) % P
    t0 = (t0 - t2) % P
    t1 = t4 * y3 % P
    t2 = t0 * y3 % P
    y3 = x3 * z3 % P
    y3 = (y3 + t2) % P
    x3 = t3 * x3 % P
    x3 = (x3 - t1) % P
    z3 = t4 * z3 % P
    t1 = t3 * t0 % P
    z3 = (z3 + t1) % P
    return (x3, y3, z3)


def double(point):
    """Doubling for a = -3, Renes, Costello and Batina, Algorithm 6."""
    x, y, z = point
    t0 = x * x % P
    t1 = y * y % P
    t2 = z * z % P
    t3 = x * y % P
    t3 = (t3 + t3) % P
    z3 = x * z % P
    z3 = (z3 + z3) % P
    y3 = B * t2 % P
    y3 = (y3 - z3) % P
    x3 = (y3 + y3) % P
    y3 = (x3 + y3) % P
    x3 = (t1 - y3) % P
    y3 = (t1 + y3) % P
    y3 = x3 * y3 % P
    x3 = x3 * t3 % P
    t3 = (t2 + t2) % P
    t2 = (t2 + t3) % P
    z3 = B * z3 % P
    z3 = (z3 - t2) % P
    z3 = (z3 - t0) % P
    t3 = (z3 + z3) % P
    z3 = (z3 + t3) % P
    t3 = (t0 + t0) % P
    t0 = (t3 + t0) % P
    t0 = (t0 - t2) % P
    t0 = t0 * z3 % P
    y3 = (y3 + t0) % P
    t0 = y * z % P
    t0 = (t0 + t0) % P
    z3 = t0 * z3 % P
    x3 = (x3 - z3) % P
    z3 = t0 * t1 % P
    z3 = (z3 + z3) % P
    z3 = (z3 + z3) % P
    return (x3, y3, z3)


# Montgomery ladder

def scalar_bits(value, bits=LADDER_BITS):
    """Bits of value, most significant first."""
    if value < 0 or value >> bits:
        raise ValueError("scalar does not fit the ladder")
    return [(value >> (bits - 1 - i)) & 1 for i in range(bits)]


def blinded_scalar(k, m):
    """k' = k + m n."""
    return k + m * N


def ladder_start(lam, base=G):
    """R0 = (0 : lambda : 0) and R1 = (lambda x : lambda y : lambda)."""
    return (0, lam % P, 0), to_projective(base, lam)


def ladder(scalar, lam, base=G, bits=LADDER_BITS, trace=False):
    """Run the ladder over `bits` bits of the scalar, most significant first.

    Each step swaps R0 and R1 when its bit is 1, sets R1 = R0 + R1 (Algorithm 4)
    and R0 = 2 R0 (Algorithm 6), and swaps back with the same bit. The swap bits,
    shifted in from the right, give the executed scalar.
    """
    r0, r1 = ladder_start(lam, base)
    swaps = scalar_bits(scalar, bits)
    steps = []
    for bit in swaps:
        if bit:
            r0, r1 = r1, r0
        r0, r1 = double(r0), add(r0, r1)
        if bit:
            r0, r1 = r1, r0
        if trace:
            steps.append((r0, r1))
    executed = 0
    for bit in swaps:
        executed = (executed << 1) | bit
    result = {"r0": r0, "r1": r1, "bits": swaps, "executed": executed}
    if trace:
        result["steps"] = steps
    return result


def scalar_mult(k, m=0, lam=1, base=G):
    """Affine k G through the ladder on k + m n, with every ladder value."""
    run = ladder(blinded_scalar(k, m), lam, base)
    run["point"] = to_affine(run["r0"])
    return run
