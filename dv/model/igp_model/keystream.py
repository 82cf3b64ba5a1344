# Keystream generator state after a seed draw

INSTANCES = 8
STATE_BITS = 288
WARMUP_STEPS = 1152
KEY_BITS = 80
IV_BASE_BITS = 77
INSTANCE_BITS = 3


def seed_key_iv(words):
    """Key and IV base from the six seed words in draw order."""
    w = [int(x) & 0xFFFFFFFF for x in words]
    key = w[0] | (w[1] << 32) | ((w[2] & 0xFFFF) << 64)
    base = w[3] | (w[4] << 32) | ((w[5] & 0x1FFF) << 64)
    return key, base


def load(key, iv):
    """Bits s_1 to s_288 as a list, s[k] for k = 1 to 288 (s[0] unused)."""
    s = [0] * (STATE_BITS + 1)
    for i in range(KEY_BITS):
        s[1 + i] = (key >> i) & 1
        s[94 + i] = (iv >> i) & 1
    s[286] = s[287] = s[288] = 1
    return s


def step(s):
    """One Trivium step: return the output bit and the next state."""
    t1 = s[66] ^ s[93]
    t2 = s[162] ^ s[177]
    t3 = s[243] ^ s[288]
    z = t1 ^ t2 ^ t3
    t1 ^= (s[91] & s[92]) ^ s[171]
    t2 ^= (s[175] & s[176]) ^ s[264]
    t3 ^= (s[286] & s[287]) ^ s[69]
    n = [0] * (STATE_BITS + 1)
    n[1] = t3
    n[2:94] = s[1:93]
    n[94] = t1
    n[95:178] = s[94:177]
    n[178] = t2
    n[179:289] = s[178:288]
    return z, n


def to_int(s):
    return sum(s[k] << (k - 1) for k in range(1, STATE_BITS + 1))


def warm_state(words):
    """Generator state after the warm-up: instance i in bits 288i to 288i + 287."""
    key, base = seed_key_iv(words)
    state = 0
    for instance in range(INSTANCES):
        s = load(key, (base << INSTANCE_BITS) | instance)
        for _ in range(WARMUP_STEPS):
            _, s = step(s)
        state |= to_int(s) << (STATE_BITS * instance)
    return state


def output(state, steps):
    """Keystream words of every instance from a state: out bit 64i + k - 1 is z_k."""
    word = 0
    for instance in range(INSTANCES):
        packed = (state >> (STATE_BITS * instance)) & ((1 << STATE_BITS) - 1)
        s = [0] + [(packed >> (k - 1)) & 1 for k in range(1, STATE_BITS + 1)]
        for k in range(steps):
            z, s = step(s)
            word |= z << (steps * instance + k)
    return word
