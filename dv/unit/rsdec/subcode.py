"""RS codewords that are binary outside a few chosen positions."""

from igp_model import rs


def _pack(word, m):
    return sum(symbol << (m * j) for j, symbol in enumerate(word))


def _unpack(value, m, n):
    mask = (1 << m) - 1
    return [(value >> (m * j)) & mask for j in range(n)]


def near_binary(field, n, nsym, free, rng, tries=64):
    """Return an RS codeword whose symbols outside free are 0 or 1 and inside free are not.

    The RS code is linear over GF(2), so the codewords that are binary outside free
    form the kernel of a GF(2) map. Each basis word is the encoding of one message
    bit, and elimination on the bits that must be zero leaves a basis of the kernel.
    Return None when the kernel holds no word with every free symbol outside GF(2).
    """
    m = field.m
    k = n - nsym
    high = ((1 << m) - 2)
    mask = 0
    for j in range(n):
        if j not in free:
            mask |= high << (m * j)

    pivots = {}
    kernel = []
    for j in range(k):
        for bit in range(m):
            message = [0] * k
            message[j] = 1 << bit
            word = _pack(rs.encode(message, field, nsym), m)
            while word & mask:
                top = (word & mask).bit_length() - 1
                if top not in pivots:
                    pivots[top] = word
                    break
                word ^= pivots[top]
            if word & mask == 0:
                kernel.append(word)

    for _ in range(tries):
        value = 0
        for word in kernel:
            if rng.randrange(2):
                value ^= word
        candidate = _unpack(value, m, n)
        if all(candidate[j] > 1 for j in free):
            assert not any(rs.syndromes(candidate, field, nsym))
            assert all(candidate[j] <= 1 for j in range(n) if j not in free)
            return candidate
    return None
