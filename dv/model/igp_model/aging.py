# Anti-aging writes and power request timing

WORDS = 94
WORD_MASK = 0xFFFFFFFF

AGE_CTRL_RESET = 0x00000001
ENABLE_BIT = 0
DWELL_SHIFT = 16
DWELL_MAX = 0xFFFF
COUNTER_MAX = (1 << 18) - 1


def age_ctrl(enable, dwell=0):
    """Return the AGE_CTRL value of an enable bit and a dwell."""
    if not 0 <= dwell <= DWELL_MAX:
        raise ValueError(f"dwell {dwell} does not fit AGE_CTRL")
    return (int(bool(enable)) << ENABLE_BIT) | (dwell << DWELL_SHIFT)


def age_fields(value):
    """Return (enable, dwell) of an AGE_CTRL value. Unlisted bits are dropped."""
    return bool((value >> ENABLE_BIT) & 1), (value >> DWELL_SHIFT) & DWELL_MAX


def writes(readout, enable=True):
    """Return the writes of one readout as (address, data) pairs in issue order.

    Every word is written once with the complement of its read data, in address
    order. With the enable clear nothing is written.
    """
    if len(readout) != WORDS:
        raise ValueError(f"a readout has {WORDS} words, not {len(readout)}")
    if not enable:
        return []
    return [(address, ~word & WORD_MASK) for address, word in enumerate(readout)]


def command_writes(readouts, enable=True):
    """Return the writes of a command's readouts, one list per readout."""
    return [writes(readout, enable) for readout in readouts]


def request_high_cycles(held, dwell):
    """Cycles the power request is high in a readout with anti-aging on.

    held is H, the cycles from the first request-high cycle up to the write of the
    last word, both included. The request stays high H + dwell cycles after it.
    """
    return 2 * held + dwell


def held_after_last_write(held, dwell):
    """Cycles the request stays high after the cycle of the last write."""
    return held + dwell


def held_bound(timeout, settle, uptake):
    """Largest H for a readout whose first read to last write takes uptake cycles."""
    return timeout + settle + 3 + uptake


def counters_fit(timeout, settle, dwell, uptake):
    """Tell whether H + dwell fits the 18-bit counters for these register values."""
    return held_bound(timeout, settle, uptake) + dwell <= COUNTER_MAX


def written_age_ctrl(old, value, strobes=0xF):
    """Return AGE_CTRL after a write of value with byte strobes to a register holding old."""
    merged = 0
    for byte in range(4):
        source = value if (strobes >> byte) & 1 else old
        merged |= source & (0xFF << (8 * byte))
    return age_ctrl(*age_fields(merged))
