#!/usr/bin/env python3
"""Trivium keystream generator after the equations of the eSTREAM Trivium specification.

The state bits s_1 to s_288 are held in one integer, s_k in bit k - 1. The
specification's key and IV setup is the keystream update itself run 4 x 288 times
with the output discarded, and every output bit z is formed from the state before
that step's update. No published test vector is checked here, because their bit
order convention differs between sources. Instead the bit-serial form below is run
against a second form that takes 64 steps at once (self_check).
"""

STATE_BITS = 288
WARMUP_STEPS = 4 * STATE_BITS
KEY_BITS = 80
IV_BITS = 80
WORD = 64
WORD_MASK = (1 << WORD) - 1
MASK_A = (1 << 93) - 1
MASK_B = (1 << 84) - 1
MASK_C = (1 << 111) - 1


def bit(state, k):
    """Bit s_k of the state."""
    return (state >> (k - 1)) & 1


def load(key, iv):
    """State after loading an 80-bit key and IV, K[0] into s_1 and IV[0] into s_94."""
    state = key & ((1 << KEY_BITS) - 1)
    state |= (iv & ((1 << IV_BITS) - 1)) << 93
    state |= 0b111 << 285
    return state


def step(state):
    """One step of the specification: return (z, next state)."""
    t1 = bit(state, 66) ^ bit(state, 93)
    t2 = bit(state, 162) ^ bit(state, 177)
    t3 = bit(state, 243) ^ bit(state, 288)
    z = t1 ^ t2 ^ t3
    t1 ^= (bit(state, 91) & bit(state, 92)) ^ bit(state, 171)
    t2 ^= (bit(state, 175) & bit(state, 176)) ^ bit(state, 264)
    t3 ^= (bit(state, 286) & bit(state, 287)) ^ bit(state, 69)

    # Shift each register up by one and feed its new bit in at the bottom
    reg_a = state & MASK_A
    reg_b = (state >> 93) & MASK_B
    reg_c = (state >> 177) & MASK_C
    reg_a = ((reg_a << 1) | t3) & MASK_A
    reg_b = ((reg_b << 1) | t1) & MASK_B
    reg_c = ((reg_c << 1) | t2) & MASK_C
    return z, reg_a | (reg_b << 93) | (reg_c << 177)


def run_serial(state, steps):
    """Take steps one at a time: return (keystream word, state), z_1 in bit 0."""
    out = 0
    for index in range(steps):
        z, state = step(state)
        out |= z << index
    return out, state


def reverse(value, width=WORD):
    return int(f"{value:0{width}b}"[::-1], 2)


def tap(state, k):
    """Word whose bit j is s_(k - j) of the state, j = 0 to 63."""
    return reverse((state >> (k - WORD)) & WORD_MASK)


def step_word(state):
    """Take 64 steps at once: return (keystream word, state), z_1 in bit 0.

    Each tap lies at least 66 places from the start of its register, so in 64 steps
    every tap reads a bit that was in the state before the first of them.
    """
    t1 = tap(state, 66) ^ tap(state, 93)
    t2 = tap(state, 162) ^ tap(state, 177)
    t3 = tap(state, 243) ^ tap(state, 288)
    z = t1 ^ t2 ^ t3
    t1 ^= (tap(state, 91) & tap(state, 92)) ^ tap(state, 171)
    t2 ^= (tap(state, 175) & tap(state, 176)) ^ tap(state, 264)
    t3 ^= (tap(state, 286) & tap(state, 287)) ^ tap(state, 69)

    # The bit of step j lands at s_(64 - j) of its register
    reg_a = ((state & MASK_A) << WORD | reverse(t3)) & MASK_A
    reg_b = (((state >> 93) & MASK_B) << WORD | reverse(t1)) & MASK_B
    reg_c = (((state >> 177) & MASK_C) << WORD | reverse(t2)) & MASK_C
    return z, reg_a | (reg_b << 93) | (reg_c << 177)


def warm_up(key, iv):
    """State after the load and the 1,152 setup steps."""
    state = load(key, iv)
    for _ in range(WARMUP_STEPS // WORD):
        _, state = step_word(state)
    return state


def self_check(key, iv, words=8):
    """Compare the serial and the 64-step forms from a load through some output words."""
    serial = load(key, iv)
    wide = serial
    for index in range(WARMUP_STEPS // WORD + words):
        z_serial, serial = run_serial(serial, WORD)
        z_wide, wide = step_word(wide)
        if (z_serial, serial) != (z_wide, wide):
            raise AssertionError(f"Trivium forms differ in word {index} (key {key:020x}, iv {iv:020x})")


if __name__ == "__main__":
    import random

    rng = random.Random(7)
    for _ in range(4):
        self_check(rng.getrandbits(KEY_BITS), rng.getrandbits(IV_BITS))
    print("trivium: serial and 64-step forms agree")
