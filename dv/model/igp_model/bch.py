# Binary subfield subcode of the RS code


def cyclotomic_coset(exponent, order):
    """Exponents of the conjugates of alpha^exponent, smallest first."""
    coset = set()
    e = exponent % order
    while e not in coset:
        coset.add(e)
        e = 2 * e % order
    return sorted(coset)


def minimal_polynomial(field, exponent):
    """Binary coefficients of the minimal polynomial of alpha^exponent, highest power first."""
    poly = [1]
    for e in cyclotomic_coset(exponent, field.order):
        root = field.alpha_pow(e)
        poly = [a ^ field.mul(b, root) for a, b in zip(poly + [0], [0] + poly)]
    if any(c not in (0, 1) for c in poly):
        raise ValueError("minimal polynomial is not binary")
    return poly


def _multiply(a, b):
    out = [0] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        if x:
            for j, y in enumerate(b):
                out[i + j] ^= y
    return out


def generator(field, nsym):
    """Return g2(x), the product of the distinct minimal polynomials of alpha^1 to alpha^nsym."""
    g = [1]
    used = set()
    for k in range(1, nsym + 1):
        coset = tuple(cyclotomic_coset(k, field.order))
        if coset not in used:
            used.add(coset)
            g = _multiply(g, minimal_polynomial(field, k))
    return g


def to_int(poly):
    """Pack binary coefficients, highest power first, into an integer (bit i for x^i)."""
    value = 0
    for c in poly:
        value = (value << 1) | c
    return value


def encode(message, field, nsym):
    """Return the systematic codeword, bit j being the coefficient of x^(n-1-j)."""
    g = generator(field, nsym)
    parity = len(g) - 1
    remainder = list(message) + [0] * parity

    # Divide m(x) x^parity by the monic g(x) over GF(2)
    for i in range(len(message)):
        if remainder[i]:
            for k in range(1, parity + 1):
                remainder[i + k] ^= g[k]
    return list(message) + remainder[len(message):]
