# First-order Reed-Muller code and its soft decisions

WEIGHTS = (0, 1, 3, 7)


def parity(value):
    return bin(value).count("1") & 1


def encode(symbol, m=6):
    """Return the 2^m codeword bits of a block symbol (a << 1) | s.

    Bit k is parity(a AND k) XOR s, a being the linear part and s the all-ones part.
    """
    linear = (symbol >> 1) & ((1 << m) - 1)
    return [(symbol & 1) ^ parity(linear & k) for k in range(1 << m)]


def values(y_bits, classes, weights=WEIGHTS):
    """Return v[k] = +w for y[k] = 0 and -w for y[k] = 1."""
    return [weights[c] * (1 - 2 * y) for y, c in zip(y_bits, classes)]


def spectrum(soft, m=6):
    """Return the Hadamard transform F(u) = sum v[k] (-1)^parity(u & k)."""
    f = list(soft)
    half = 1
    while half < (1 << m):
        for start in range(0, 1 << m, 2 * half):
            for k in range(start, start + half):
                a, b = f[k], f[k + half]
                f[k], f[k + half] = a + b, a - b
        half *= 2
    return f


def decode(y_bits, classes, m=6, weights=WEIGHTS):
    """Return (index, margin, spectrum) of the level-1 decision, which has no sign."""
    f = spectrum(values(y_bits, classes, weights), m)

    # Largest magnitude, smallest index on a tie
    best = 0
    for u in range(1, 1 << m):
        if abs(f[u]) > abs(f[best]):
            best = u
    runner_up = max(abs(f[u]) for u in range(1 << m) if u != best)
    return best, abs(f[best]) - runner_up, f


def correlate(y_bits, classes, index, m=6, weights=WEIGHTS):
    """Return v = F(index), the correlation of the block with the linear word of index."""
    soft = values(y_bits, classes, weights)
    return sum(v * (1 - 2 * parity(index & k)) for k, v in enumerate(soft[:1 << m]))


def sign_bit(correlation):
    """Level-2 received bit: 1 for a negative correlation, 0 for zero or above."""
    return 1 if correlation < 0 else 0
