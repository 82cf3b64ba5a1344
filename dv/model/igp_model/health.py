# Readout health tests

import numpy as np

WORD_MASK = 0xFFFFFFFF
HW_MIN = 1284
HW_MAX = 1724
STUCK_MAX = 1


def stuck_words(readout):
    """Count words that are all zeros, all ones or equal to the word before."""
    count = 0
    for index, word in enumerate(readout):
        if word in (0, WORD_MASK) or (index > 0 and word == readout[index - 1]):
            count += 1
    return count


def health(readout, hw_min=HW_MIN, hw_max=HW_MAX, stuck_max=STUCK_MAX):
    """Return (passed, ones, stuck) of one raw readout."""
    ones = sum(bin(word).count("1") for word in readout)
    stuck = stuck_words(readout)
    passed = hw_min <= ones <= hw_max and stuck <= stuck_max
    return passed, ones, stuck


def count_in_window(count, gate, window_min, window_max):
    """Return whether one RO count passes the count window at gate exponent e."""
    if count == 0xFFFF:
        return False
    scaled = count << 16
    return window_min << gate <= scaled <= window_max << gate


def window_failures(counts, gate, window_min, window_max):
    """Count the RO counts outside the window."""
    counts = np.asarray(counts, dtype=np.int64)
    scaled = counts << 16
    outside = (counts == 0xFFFF) | (scaled < window_min << gate) | (scaled > window_max << gate)
    return int(np.count_nonzero(outside))


def ro_health(words, counts, config, classes=None, hw_min=HW_MIN, hw_max=HW_MAX,
              stuck_max=STUCK_MAX):
    """Return the RO health outcome of a readout as a dict.

    words are the 94 compare or majority words and counts every count of the
    readout. With classes given (an enroll), the class-0 limit applies too.
    """
    window = window_failures(counts, config["gate"], config["window_min"], config["window_max"])
    word_passed, ones, stuck = health(words, hw_min, hw_max, stuck_max)
    outcome = {"window": window, "ones": ones, "stuck": stuck, "class0": None}
    passed = window == 0 and word_passed
    if classes is not None:
        outcome["class0"] = sum(1 for c in classes if c == 0)
        passed = passed and outcome["class0"] <= config["class0_max"]
    outcome["passed"] = passed
    return outcome
