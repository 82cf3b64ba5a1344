# Keystream generator model: load, step and seed order

import random

from igp_model import keystream


def test_load_places_key_iv_and_ones():
    s = keystream.load((1 << 79) | 1, 1 << 2)
    assert s[1] == 1 and s[80] == 1 and sum(s[1:94]) == 2
    assert s[96] == 1 and sum(s[94:178]) == 1
    assert s[286:289] == [1, 1, 1] and sum(s[178:286]) == 0


def test_step_follows_the_equations():
    rng = random.Random(5)
    s = [0] + [rng.getrandbits(1) for _ in range(288)]
    z, n = keystream.step(s)
    assert z == s[66] ^ s[93] ^ s[162] ^ s[177] ^ s[243] ^ s[288]
    assert n[1] == s[243] ^ s[288] ^ (s[286] & s[287]) ^ s[69]
    assert n[94] == s[66] ^ s[93] ^ (s[91] & s[92]) ^ s[171]
    assert n[178] == s[162] ^ s[177] ^ (s[175] & s[176]) ^ s[264]
    assert n[2:94] == s[1:93] and n[95:178] == s[94:177] and n[179:289] == s[178:288]


def test_seed_words_in_draw_order():
    words = [0x11111111, 0x22222222, 0x33334444, 0x55555555, 0x66666666, 0x77771FFF]
    key, base = keystream.seed_key_iv(words)
    assert key == 0x4444_22222222_11111111
    assert base == 0x1FFF_66666666_55555555

    # Every instance has its own IV, and every seed word changes the state
    state = keystream.warm_state(words)
    parts = {(state >> (288 * i)) & ((1 << 288) - 1) for i in range(keystream.INSTANCES)}
    assert len(parts) == keystream.INSTANCES
    swapped = [words[1], words[0]] + words[2:]
    assert keystream.warm_state(swapped) != state
