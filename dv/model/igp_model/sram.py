# Per-cell SRAM power-up model

import math

import numpy as np

WORDS = 94
WORD_BITS = 32
CELLS = WORDS * WORD_BITS
P16_MAX = 65535
MASK64 = (1 << 64) - 1
XORSHIFT_MULTIPLIER = 0x2545F4914F6CDD1D


def spread_for_error(mean_error):
    """Return s so that cells with a ~ N(0, s) have mean min(p, 1 - p) = mean_error.

    For a = s Z the mean error is P(W > s |Z|) = arctan(1 / s) / pi, so
    s = 1 / tan(pi mean_error).
    """
    return 1.0 / math.tan(math.pi * mean_error)


def mean_error(spread, mu=0.0, points=20001):
    """Integrate the mean cell error probability numerically."""
    a = np.linspace(mu - 12 * spread, mu + 12 * spread, points)
    density = np.exp(-0.5 * ((a - mu) / spread) ** 2) / (spread * math.sqrt(2 * math.pi))
    error = phi(-np.abs(a))
    integrate = getattr(np, "trapezoid", None) or np.trapz
    return float(integrate(error * density, a))


def phi(x):
    """Standard normal distribution function, elementwise."""
    x = np.asarray(x, dtype=float)
    return 0.5 * (1.0 + np.vectorize(math.erf)(x / math.sqrt(2.0)))


def make_device(seed, spread=None, mu=0.0, cells=CELLS, error=0.15):
    """Return the one-probabilities of one device as a numpy array."""
    if spread is None:
        spread = spread_for_error(error)
    rng = np.random.default_rng([0x5EED, seed])
    a = rng.normal(mu, spread, cells)
    return phi(a)


def bits_to_words(bits):
    """Pack response bits into 32-bit words, bit 32w + b in word w bit b."""
    bits = np.asarray(bits, dtype=np.uint64).reshape(-1, WORD_BITS)
    weights = np.uint64(1) << np.arange(WORD_BITS, dtype=np.uint64)
    return [int(w) for w in (bits * weights).sum(axis=1)]


def words_to_bits(words):
    """Unpack 32-bit words into a list of response bits."""
    return [(w >> b) & 1 for w in words for b in range(WORD_BITS)]


def sample_bits(p, count, seed):
    """Return a (count, cells) array of independent power-up bits."""
    rng = np.random.default_rng([0xB175, seed])
    return (rng.random((count, len(p))) < p).astype(np.uint8)


def readouts(p, count, seed):
    """Return count readouts of a device, each a list of 94 words."""
    return [bits_to_words(row) for row in sample_bits(p, count, seed)]


def to_p16(p):
    """Quantize one-probabilities to the 16-bit fixed point of the SRAM model."""
    return np.clip(np.floor(np.asarray(p) * 65536.0), 0, P16_MAX).astype(np.int64)


def write_p16_hex(p, path):
    """Write one 4-digit hex value per line, cell 0 first."""
    with open(path, "w") as out:
        for value in to_p16(p):
            out.write(f"{int(value):04x}\n")


def xorshift64star(state):
    """Advance the generator once. Return (new state, 64-bit output)."""
    x = state
    x ^= x >> 12
    x ^= (x << 25) & MASK64
    x ^= x >> 27
    return x, (x * XORSHIFT_MULTIPLIER) & MASK64


def prng_readouts(p16, count, seed):
    """Return the readouts a testbench SRAM sampling with xorshift64* produces.

    Every cell of every power-up takes one 16-bit draw (the top bits of the
    output) and reads 1 when the draw is below its p16 value. The state runs on
    across power-ups.
    """
    if seed & MASK64 == 0:
        raise ValueError("xorshift64* seed must be non-zero")
    state = seed & MASK64
    thresholds = [int(v) for v in p16]
    result = []
    for _ in range(count):
        bits = []
        for threshold in thresholds:
            state, out = xorshift64star(state)
            bits.append(1 if (out >> 48) < threshold else 0)
        result.append(bits_to_words(bits))
    return result
