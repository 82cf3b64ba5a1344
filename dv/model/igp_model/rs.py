# Reed-Solomon encoder and errors-and-erasures decoder


def generator(field, nsym):
    """Return g(x) = (x - alpha^1) ... (x - alpha^nsym), highest power first."""
    g = [1]
    for k in range(1, nsym + 1):
        root = field.alpha_pow(k)
        g = [a ^ field.mul(b, root) for a, b in zip(g + [0], [0] + g)]
    return g


def encode(msg, field, nsym):
    """Return the systematic codeword, symbol j being the coefficient of x^(n-1-j)."""
    g = generator(field, nsym)
    remainder = list(msg) + [0] * nsym

    # Divide m(x) x^nsym by the monic g(x)
    for i in range(len(msg)):
        coefficient = remainder[i]
        if coefficient:
            for k in range(1, nsym + 1):
                remainder[i + k] ^= field.mul(g[k], coefficient)
    return list(msg) + remainder[len(msg):]


def syndromes(word, field, nsym):
    """Return [S_1 .. S_nsym] with S_k = R(alpha^k)."""
    result = []
    for k in range(1, nsym + 1):
        x = field.alpha_pow(k)
        value = 0
        for symbol in word:
            value = field.mul(value, x) ^ symbol
        result.append(value)
    return result


def _shift(poly):
    return [0] + poly[:-1]


def decode_trial(word, erasures, field, nsym, binary=False):
    """Run one errors-and-erasures trial. Return (candidate, passed, detail).

    With binary set, a candidate passes only if every symbol is 0 or 1 as well.
    """
    n = len(word)
    size = nsym + 1
    s = syndromes(word, field, nsym)
    delta = len(erasures)

    # Inversionless Berlekamp-Massey, erasure steps first
    lam = [1] + [0] * nsym
    b = [1] + [0] * nsym
    length = 0
    gamma = 1
    for r in range(1, nsym + 1):
        if r <= delta:
            locator = field.alpha_pow(n - 1 - erasures[r - 1])
            lam = [c ^ field.mul(locator, p) for c, p in zip(lam, _shift(lam))]
            b = list(lam)
            length += 1
            continue
        discrepancy = 0
        for i in range(r):
            discrepancy ^= field.mul(lam[i], s[r - i - 1])
        new_lam = [field.mul(gamma, c) ^ field.mul(discrepancy, p)
                   for c, p in zip(lam, _shift(b))]
        if discrepancy != 0 and 2 * length <= r - 1 + delta:
            b = list(lam)
            length = r + delta - length
            gamma = discrepancy
        else:
            b = _shift(b)
        lam = new_lam

    # Omega(x) = S(x) Lambda(x) mod x^nsym
    omega = [0] * nsym
    for i in range(nsym):
        for k in range(i + 1):
            omega[i] ^= field.mul(s[k], lam[i - k])

    # Formal derivative keeps the odd coefficients
    derivative = [lam[i] if i % 2 == 1 else 0 for i in range(1, size)]

    # Chien search and Forney values over the shortened positions
    errors = []
    candidate = list(word)
    for j in range(n):
        x_inv = field.inv(field.alpha_pow(n - 1 - j))
        if field.poly_eval(lam, x_inv) != 0:
            continue
        value = field.div(field.poly_eval(omega, x_inv),
                          field.poly_eval(derivative, x_inv))
        errors.append((j, value))
        candidate[j] ^= value

    codeword = not any(syndromes(candidate, field, nsym))
    in_subfield = all(symbol in (0, 1) for symbol in candidate)
    passed = codeword and (in_subfield or not binary)
    detail = {
        "syndromes": s,
        "lambda": lam,
        "omega": omega,
        "errors": errors,
        "length": length,
        "codeword": codeword,
        "binary": in_subfield,
    }
    return candidate, passed, detail
