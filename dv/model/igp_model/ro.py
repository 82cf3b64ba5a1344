# Ring-oscillator array and front end

import math
from functools import lru_cache
from statistics import NormalDist

import numpy as np

from . import health as tests
from .sram import MASK64, XORSHIFT_MULTIPLIER, xorshift64star

GROUPS = 94
PAIRS = 32
GROUP_OSCILLATORS = 2 * PAIRS
OSCILLATORS = GROUPS * GROUP_OSCILLATORS
MEASURES = 16
COUNT_MAX = 0xFFFF

# Array fixed point and the device assumption of the specification
CLOCK_MHZ = 80.0
MEAN_MHZ = 200.0
SIGMA_PV_MHZ = 0.74
SIGMA_NOISE_MHZ = 0.028
STRESSED_LAMBDA = math.tan(0.22 * math.pi)
STRESSED_SIGMA_NOISE_MHZ = 0.6122
FIXED_BITS = 32
HEX_DIGITS = 12
DEAD = 0
SATURATED = (1 << (4 * HEX_DIGITS)) - 1

# Draws per oscillator and measurement
GAUSS_DRAWS = 12
DRAWS = GAUSS_DRAWS + 1
UNIFORM_MAX = 0xFFFF
GAUSS_SHIFT = 17

# Front-end configuration
FRAC_BITS = 16
GATE_MIN = 10
GATE_MAX = 12
CLASS_ERRORS = (6.5 / 16, 4.5 / 16, 1.5 / 16)
DEFAULTS = {
    "source": 0,
    "gate": 12,
    "class0_max": 300,
    "t1": 123,
    "t2": 301,
    "t3": 684,
    "window_min": 0x10000,
    "window_max": 0x80000,
}

# Register fields
RO_CTRL_RESET = 0x012C0C00
RO_THRESH_LO_RESET = 0x012D007B
RO_THRESH_HI_RESET = 0x000002AC
RO_WINDOW_MIN_RESET = 0x00010000
RO_WINDOW_MAX_RESET = 0x00080000
RO_CTRL_MASK = 0x1FFF0F01
WINDOW_MASK = 0xFFFFF
GATE_SHIFT = 8
CLASS0_SHIFT = 16


# Devices

def to_fixed(mhz):
    """Return round(mhz / 80 x 2^32), elementwise, as int64 (halves round up)."""
    scaled = np.asarray(mhz, dtype=float) / CLOCK_MHZ * 2.0**FIXED_BITS
    return np.floor(scaled + 0.5).astype(np.int64)


def sigma_fixed(sigma_mhz=SIGMA_NOISE_MHZ):
    """Return the noise sigma in the frequency fixed point."""
    return int(to_fixed(sigma_mhz))


def make_device(seed, mean=MEAN_MHZ, sigma=SIGMA_PV_MHZ, oscillators=OSCILLATORS):
    """Return the fixed-point frequencies of one device, oscillator 0 first."""
    rng = np.random.default_rng([0x0A0, seed])
    return to_fixed(rng.normal(mean, sigma, oscillators))


def all_equal_device(mhz=MEAN_MHZ, oscillators=OSCILLATORS):
    return np.full(oscillators, int(to_fixed(mhz)), dtype=np.int64)


def with_dead(f_fix, oscillators):
    """Return a copy in which the listed oscillators never count."""
    out = np.array(f_fix, dtype=np.int64)
    out[list(oscillators)] = DEAD
    return out


def with_saturated(f_fix, oscillators):
    """Return a copy in which the listed counters always read 65,535."""
    out = np.array(f_fix, dtype=np.int64)
    out[list(oscillators)] = SATURATED
    return out


def oscillator(group, pair, side):
    """Index of oscillator a (side 0) or b (side 1) of a pair."""
    return GROUP_OSCILLATORS * group + 2 * pair + side


def write_hex(f_fix, path):
    """Write one 12-digit hex value per line, oscillator 0 first."""
    with open(path, "w") as out:
        for value in f_fix:
            out.write(f"{int(value):0{HEX_DIGITS}x}\n")


def read_hex(path):
    with open(path) as handle:
        return np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)


def write_sigma(sigma_fix, path):
    """Write the noise sigma of a test as one 12-digit hex value."""
    with open(path, "w") as out:
        out.write(f"{int(sigma_fix):0{HEX_DIGITS}x}\n")


# Measurements

def count_of(f_fix, gsum, phase, length, sigma_fix):
    """Return one count from its draws, with the dead and clamp rules."""
    if f_fix == DEAD:
        return 0
    noise = (gsum * sigma_fix) >> GAUSS_SHIFT
    count = ((f_fix + noise) * length + phase) >> FIXED_BITS
    return min(max(count, 0), COUNT_MAX)


def measure(f_fix, group, length, sigma_fix, state):
    """Return (the 64 counts of one measurement of a group, new state).

    Oscillators 64g to 64g+63 take 13 draws each in order: twelve 16-bit
    uniforms for the noise and one 32-bit phase. A dead oscillator takes its
    draws as well.
    """
    counts = []
    for o in range(GROUP_OSCILLATORS * group, GROUP_OSCILLATORS * (group + 1)):
        total = 0
        for _ in range(GAUSS_DRAWS):
            state, out = xorshift64star(state)
            total += out >> 48
        state, out = xorshift64star(state)
        gsum = 2 * total - GAUSS_DRAWS * UNIFORM_MAX
        counts.append(count_of(int(f_fix[o]), gsum, out >> 32, length, sigma_fix))
    return counts, state


def _step_matrix():
    """Columns of the xorshift64 state update over GF(2)."""
    columns = []
    for i in range(64):
        x = 1 << i
        x ^= x >> 12
        x ^= (x << 25) & MASK64
        x ^= x >> 27
        columns.append(x)
    return columns


def _apply(columns, x):
    y = 0
    i = 0
    while x:
        if x & 1:
            y ^= columns[i]
        x >>= 1
        i += 1
    return y


def _multiply(a, b):
    return [_apply(a, column) for column in b]


@lru_cache(maxsize=16)
def _jump(steps):
    """Columns of the state update of the given number of steps."""
    result = [1 << i for i in range(64)]
    power = _step_matrix()
    while steps:
        if steps & 1:
            result = _multiply(power, result)
        power = _multiply(power, power)
        steps >>= 1
    return tuple(result)


def draws(state, count, lanes=1024):
    """Return (count xorshift64* outputs as uint64, new state).

    The stream is cut into lanes whose start states are found by jumping ahead,
    then all lanes are stepped together. The outputs equal those of
    sram.xorshift64star called count times.
    """
    if state & MASK64 == 0:
        raise ValueError("xorshift64* state must be non-zero")
    lanes = max(1, min(lanes, count // 64))
    length = -(-count // lanes)
    jump = _jump(length)
    starts = [state & MASK64]
    for _ in range(lanes - 1):
        starts.append(_apply(jump, starts[-1]))

    x = np.array(starts, dtype=np.uint64)
    out = np.empty((length, lanes), dtype=np.uint64)
    multiplier = np.uint64(XORSHIFT_MULTIPLIER)
    shift12, shift25, shift27 = np.uint64(12), np.uint64(25), np.uint64(27)
    last_lane, last_step = divmod(count - 1, length)
    with np.errstate(over="ignore"):
        for j in range(length):
            x ^= x >> shift12
            x ^= x << shift25
            x ^= x >> shift27
            np.multiply(x, multiplier, out=out[j])
            if j == last_step:
                final = int(x[last_lane])
    return out.T.reshape(-1)[:count], final


def measure_groups(f_fix, groups, length, sigma_fix, state):
    """Return (counts, new state) of one measurement per listed group, in order.

    counts has one row of 64 counts per measurement. The result equals measure()
    called once per group with the state running on.
    """
    groups = np.asarray(groups, dtype=np.int64)
    if not 0 <= sigma_fix < 1 << 40:
        raise ValueError("noise sigma out of range")
    out, state = draws(state, len(groups) * GROUP_OSCILLATORS * DRAWS)
    out = out.reshape(len(groups), GROUP_OSCILLATORS, DRAWS)

    # Irwin-Hall noise and the phase of every oscillator
    uniforms = (out[..., :GAUSS_DRAWS] >> np.uint64(48)).astype(np.int64)
    gsum = 2 * uniforms.sum(axis=-1) - GAUSS_DRAWS * UNIFORM_MAX
    noise = (gsum * sigma_fix) >> GAUSS_SHIFT
    phase = (out[..., GAUSS_DRAWS] >> np.uint64(32)).astype(np.int64)

    # Split the product so it fits 64 bits for any frequency
    f = np.asarray(f_fix, dtype=np.int64).reshape(GROUPS, GROUP_OSCILLATORS)[groups]
    value = f + noise
    high = value >> FIXED_BITS
    low = value & ((1 << FIXED_BITS) - 1)
    count = high * length + ((low * length + phase) >> FIXED_BITS)
    count = np.clip(count, 0, COUNT_MAX)
    count[f == DEAD] = 0
    return count, state


def gate_length(gate):
    return 1 << gate


def reconstruct_counts(f_fix, sigma_fix, state, gate=DEFAULTS["gate"], length=None):
    """Return (counts[94][64], new state) of a reconstruct readout."""
    length = gate_length(gate) if length is None else length
    return measure_groups(f_fix, range(GROUPS), length, sigma_fix, state)


def enroll_counts(f_fix, sigma_fix, state, gate=DEFAULTS["gate"], length=None):
    """Return (counts[94][16][64], new state) of an enroll readout, group-major."""
    length = gate_length(gate) if length is None else length
    groups = np.repeat(np.arange(GROUPS), MEASURES)
    counts, state = measure_groups(f_fix, groups, length, sigma_fix, state)
    return counts.reshape(GROUPS, MEASURES, GROUP_OSCILLATORS), state


# Front end

def pairs(counts):
    """Split counts along the last axis into (a, b), pair p at index p."""
    counts = np.asarray(counts, dtype=np.int64)
    return counts[..., 0::2], counts[..., 1::2]


def pack(bits):
    return sum(int(bit) << p for p, bit in enumerate(bits))


def compare_word(counts):
    """Reconstruct word of one measurement: bit p is a > b."""
    a, b = pairs(counts)
    return pack(a > b)


def reconstruct_words(counts):
    return [compare_word(row) for row in counts]


def sums(counts16):
    """Return S_p, the sum of a - b over the 16 measurements of a group."""
    a, b = pairs(counts16)
    return [int(s) for s in (a - b).sum(axis=0)]


def majority_word(group_sums, tie):
    """Bit p is 1 for S > 0, 0 for S < 0 and tie bit p for S = 0."""
    word = 0
    for p, s in enumerate(group_sums):
        bit = 1 if s > 0 else 0 if s < 0 else (tie >> p) & 1
        word |= bit << p
    return word


def thresholds_of(config):
    return config["t1"], config["t2"], config["t3"]


def bit_class(s, gate, thresholds):
    """Class 0 for S = 0, else the number of T with |S| x 2^16 >= T x 2^e."""
    if s == 0:
        return 0
    return sum(abs(s) << FRAC_BITS >= t << gate for t in thresholds)


def enroll_group(counts16, tie, gate, thresholds):
    """Return (majority word, 32 classes, 32 sums) of one group."""
    group_sums = sums(counts16)
    classes = [bit_class(s, gate, thresholds) for s in group_sums]
    return majority_word(group_sums, tie), classes, group_sums


def reconstruct_front_end(counts, config=DEFAULTS, health_limits=None):
    """Words and health outcome of a reconstruct readout."""
    words = reconstruct_words(counts)
    outcome = tests.ro_health(words, counts, config, **(health_limits or {}))
    outcome["words"] = words
    return outcome


def enroll_front_end(counts, ties, config=DEFAULTS, health_limits=None):
    """Majority words, classes, sums and health outcome of an enroll readout.

    ties holds the 94 tie words, drawn one per group whatever the data.
    """
    if len(ties) != GROUPS:
        raise ValueError(f"{len(ties)} tie words, expected {GROUPS}")
    words, classes, all_sums = [], [], []
    for group in range(GROUPS):
        word, group_classes, group_sums = enroll_group(
            counts[group], ties[group], config["gate"], thresholds_of(config))
        words.append(word)
        classes.extend(group_classes)
        all_sums.extend(group_sums)
    outcome = tests.ro_health(words, counts, config, classes=classes,
                              **(health_limits or {}))
    outcome.update(words=words, classes=classes, sums=all_sums)
    return outcome


# Thresholds and registers

def threshold(sigma_noise_mhz, error):
    """Class boundary for a bit error probability, in counts per gate cycle x 16."""
    difference = math.sqrt(2.0) * sigma_noise_mhz * NormalDist().inv_cdf(1.0 - error)
    return round(MEASURES * difference / CLOCK_MHZ * 2**FRAC_BITS)


def thresholds_for(sigma_noise_mhz=SIGMA_NOISE_MHZ):
    """Return (T1, T2, T3) for an array with the given noise."""
    return tuple(threshold(sigma_noise_mhz, error) for error in CLASS_ERRORS)


def config_from_registers(ro_ctrl=RO_CTRL_RESET, thresh_lo=RO_THRESH_LO_RESET,
                          thresh_hi=RO_THRESH_HI_RESET, window_min=RO_WINDOW_MIN_RESET,
                          window_max=RO_WINDOW_MAX_RESET):
    return {
        "source": ro_ctrl & 1,
        "gate": (ro_ctrl >> GATE_SHIFT) & 0xF,
        "class0_max": (ro_ctrl >> CLASS0_SHIFT) & 0x1FFF,
        "t1": thresh_lo & 0xFFFF,
        "t2": (thresh_lo >> 16) & 0xFFFF,
        "t3": thresh_hi & 0xFFFF,
        "window_min": window_min & WINDOW_MASK,
        "window_max": window_max & WINDOW_MASK,
    }


def registers(config):
    """Return (RO_CTRL, RO_THRESH_LO, RO_THRESH_HI, RO_WINDOW_MIN, RO_WINDOW_MAX)."""
    return (
        config["source"] | (config["gate"] << GATE_SHIFT) | (config["class0_max"] << CLASS0_SHIFT),
        config["t1"] | (config["t2"] << 16),
        config["t3"],
        config["window_min"],
        config["window_max"],
    )


def written_ro_ctrl(old, value, strobes=0xF):
    """Return (accepted, new RO_CTRL) of a write with byte strobes.

    A write whose gate field after the strobes lies outside 10 to 12 is refused
    and leaves the register unchanged.
    """
    mask = sum(0xFF << (8 * i) for i in range(4) if (strobes >> i) & 1)
    new = ((old & ~mask) | (value & mask)) & RO_CTRL_MASK
    gate = (new >> GATE_SHIFT) & 0xF
    if not GATE_MIN <= gate <= GATE_MAX:
        return False, old
    return True, new
