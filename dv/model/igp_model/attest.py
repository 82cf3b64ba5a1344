# Measurement register and attestation commands

from . import hashing, p256
from .block import KS_SEED_WORDS, STATUS, EntropySource

N = p256.N
P = p256.P

KEY_LABEL = b"Igil-PUF attest key".ljust(32, b"\x00")
NONCE_LABEL = b"Igil-PUF attest nonce".ljust(32, b"\x00")

OPCODE = {"ATTEST_KEY": 5, "ATTEST_SIGN": 6, "MEASURE": 7}
STATUS_RETRY = "ERR_RETRY"
RETRY_CODE = 0x0C
STATUS_CODE = dict(STATUS, ERR_RETRY=RETRY_CODE)

SEED_WORDS = KS_SEED_WORDS
KEY_ENGINE_WORDS = 12
SIGN_ENGINE_WORDS = 36
OUT_WORDS = 16
C_BYTES = 48


# Value conversions

def as_bytes(value):
    """32 bytes of a key, label or M given as bytes, 8 words or a 256-bit integer.

    Words follow the LABEL convention (byte i is byte i mod 4 of word i div 4) and
    an integer v[255:0] has byte i = v[8i+7:8i].
    """
    if isinstance(value, (bytes, bytearray)):
        if len(value) != 32:
            raise ValueError("expected 32 bytes")
        return bytes(value)
    if isinstance(value, int):
        return value.to_bytes(32, "little")
    words = list(value)
    if len(words) != 8:
        raise ValueError("expected 8 words")
    return b"".join((w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)


def to_words(data):
    """Eight 32-bit words of 32 bytes, byte i in byte i mod 4 of word i div 4."""
    data = as_bytes(data)
    return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(8)]


def words_value(words):
    """Integer of entropy words, word 0 least significant."""
    value = 0
    for i, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * i)
    return value


def words_bytes(words):
    """Message bytes of entropy words, byte 4i + j = bits 8j+7:8j of word i."""
    return b"".join((w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)


def lanes(data):
    """64-bit Keccak lanes of a message, byte 8j in bits 7:0 of lane j."""
    data = bytes(data)
    return [int.from_bytes(data[8 * j:8 * j + 8], "little") for j in range(len(data) // 8)]


def out_value(first, second):
    """The 512-bit output register, first value in bits 511:256."""
    return (first << 256) | second


def out_words(first, second):
    """ATTEST_OUT0 to ATTEST_OUT15, each value as eight big-endian words."""
    words = []
    for value in (first, second):
        words += [(value >> (224 - 32 * i)) & 0xFFFFFFFF for i in range(8)]
    return words


def out_bytes(words):
    """The 64-byte SEC 1 string (x || y or r || s) read from ATTEST_OUT."""
    return b"".join(w.to_bytes(4, "big") for w in words)


# Hashes and derivations

def measure_hash(m, label):
    """Next M: SHA3-256(M || label), as 32 bytes."""
    return hashing.sha3_256(as_bytes(m) + as_bytes(label))


def key_material(root):
    """c_d, the first 48 bytes of SHAKE256(K_root || key label), big-endian."""
    out = hashing.shake256(as_bytes(root) + KEY_LABEL, C_BYTES)
    return int.from_bytes(out, "big")


def message_digest(m, digest):
    """(e bytes, e): SHA3-256(M || D) and its big-endian value."""
    e_bytes = hashing.sha3_256(as_bytes(m) + as_bytes(digest))
    return e_bytes, int.from_bytes(e_bytes, "big")


def nonce_material(root, e_bytes, nonce_words):
    """c_k from K_root, the nonce label, the e bytes and the nonce entropy."""
    msg = as_bytes(root) + NONCE_LABEL + bytes(e_bytes) + words_bytes(nonce_words)
    return int.from_bytes(hashing.shake256(msg, C_BYTES), "big")


def nonce_message(root, e_bytes, nonce_words):
    return as_bytes(root) + NONCE_LABEL + bytes(e_bytes) + words_bytes(nonce_words)


def value_lanes(value, count):
    """Keccak output lanes of a big-endian hash value of `count` lanes."""
    return lanes(value.to_bytes(8 * count, "big"))


def measure_trace(m, label):
    """Lanes of a MEASURE: the 8 message lanes and the 4 output lanes."""
    next_m = measure_hash(m, label)
    return {"hash_lanes": lanes(as_bytes(m) + as_bytes(label)), "out_lanes": lanes(next_m),
            "measure": next_m}


def private_key(c_d):
    """d = (c_d mod (n - 1)) + 1."""
    return p256.reduce_plus_one(c_d, N)


def blinded_input(c, rho, modulus=N):
    """c + rho (modulus - 1), the engine's 448-bit reduction input."""
    return c + rho * (modulus - 1)


def blinded_private_key(c_d, rho):
    """((c_d + rho (n - 1)) mod (n - 1)) + 1, equal to private_key(c_d)."""
    return p256.reduce_plus_one(blinded_input(c_d, rho), N)


def nonce(c_k):
    """k = (c_k mod (n - 1)) + 1."""
    return p256.reduce_plus_one(c_k, N)


def projective_scale(words):
    """lambda = (L mod (p - 1)) + 1 from 8 words."""
    return p256.reduce_plus_one(words_value(words), P)


def mod_n_blind(words):
    """beta = (B mod (n - 1)) + 1 from 8 words."""
    return p256.reduce_plus_one(words_value(words), N)


# Signature

def blinded_s(k, d, e, r, beta):
    """s = (beta k)^-1 ((beta r) d + beta e) mod n, with every partial value."""
    e_mod = e - N if e >= N else e
    beta_k = beta * k % N
    beta_k_inv = p256.inv_n(beta_k)
    beta_r = beta * r % N
    beta_r_d = beta_r * d % N
    beta_e = beta * e_mod % N
    total = (beta_r_d + beta_e) % N
    s = beta_k_inv * total % N
    return {"e_mod": e_mod, "beta_k": beta_k, "beta_k_inv": beta_k_inv, "beta_r": beta_r,
            "beta_r_d": beta_r_d, "beta_e": beta_e, "sum": total, "s": s}


def signature(d, k, e, x_r, beta1, beta2, d2=None, k2=None):
    """r and both blinded s values from the affine x of R = kG.

    Returns r, s1, s2 and the retry flag (r = 0 or s = 0). The second copies d2
    and k2 default to the first.
    """
    d2 = d if d2 is None else d2
    k2 = k if k2 is None else k2
    r = x_r - N if x_r >= N else x_r
    first = blinded_s(k, d, e, r, beta1)
    second = blinded_s(k2, d2, e, r, beta2)
    retry = r == 0 or second["s"] == 0
    return {"r": r, "s1": first["s"], "s2": second["s"], "first": first, "second": second,
            "retry": retry}


def sign_values(d, k, e, m, lam, beta1, beta2):
    """ECDSA from chosen d, k, e and blinding values, through the ladder."""
    run = p256.scalar_mult(k, m, lam)
    point = run["point"]
    sig = signature(d, k, e, point[0], beta1, beta2)
    sig.update(ladder=run, point=point)
    return sig


def key_values(d, m, lam):
    """Q = d G through the ladder, from chosen d and blinding values."""
    run = p256.scalar_mult(d, m, lam)
    return {"ladder": run, "point": run["point"]}


# Commands

def _engine_draw(entropy, count):
    words = entropy.draw(count)
    values = {"m": words_value(words[0:2]), "lambda_words": words[2:10],
              "rho": words_value(words[10:12])}
    values["lambda"] = projective_scale(values["lambda_words"])
    if count == SIGN_ENGINE_WORDS:
        values["nonce_words"] = words[12:20]
        values["beta1_words"] = words[20:28]
        values["beta2_words"] = words[28:36]
        values["beta1"] = mod_n_blind(values["beta1_words"])
        values["beta2"] = mod_n_blind(values["beta2_words"])
    return values


def _result(status, out=None, m=None, entropy_used=0, trace=None):
    result = {"status": status, "code": STATUS_CODE[status], "entropy_used": entropy_used,
              "out_words": out, "measure": m}
    if m is not None:
        result["measure_words"] = to_words(m)
    if out is not None:
        result["out_bytes"] = out_bytes(out)
    if trace is not None:
        result["trace"] = trace
    return result


def measure(root, m, label, entropy_words, locked=False):
    """MEASURE: refused after LOCK, otherwise M becomes SHA3-256(M || label).

    ATTEST_OUT is left as it is, so out_words is None.
    """
    if locked:
        return _result("ERR_LOCKED", m=as_bytes(m))
    entropy = EntropySource(entropy_words)
    entropy.draw(SEED_WORDS)
    return _result("OK", m=measure_hash(m, label), entropy_used=entropy.used)


def attest_key_trace(root, entropy_words):
    """Every value of an ATTEST_KEY with a valid root."""
    entropy = EntropySource(entropy_words)
    seed = entropy.draw(SEED_WORDS)
    values = _engine_draw(entropy, KEY_ENGINE_WORDS)
    c_d = key_material(root)
    d = blinded_private_key(c_d, values["rho"])
    run = p256.scalar_mult(d, values["m"], values["lambda"])
    x, y = run["point"]
    values.update(seed=seed, c_d=c_d, c_d_blinded=blinded_input(c_d, values["rho"]), d=d,
                  d_blinded=p256.blinded_scalar(d, values["m"]), ladder=run, q=(x, y),
                  out=out_value(x, y), out_words=out_words(x, y),
                  key_lanes=lanes(KEY_LABEL), c_d_lanes=value_lanes(c_d, 6),
                  entropy_used=entropy.used)
    return values


def attest_sign_trace(root, m, digest, entropy_words):
    """Every value of an ATTEST_SIGN with a valid root."""
    entropy = EntropySource(entropy_words)
    seed = entropy.draw(SEED_WORDS)
    values = _engine_draw(entropy, SIGN_ENGINE_WORDS)
    c_d = key_material(root)
    d = blinded_private_key(c_d, values["rho"])
    hash_message = as_bytes(m) + as_bytes(digest)
    e_bytes, e = message_digest(m, digest)
    c_k = nonce_material(root, e_bytes, values["nonce_words"])
    k = nonce(c_k)
    sig = sign_values(d, k, e, values["m"], values["lambda"], values["beta1"], values["beta2"])
    tail = NONCE_LABEL + e_bytes + words_bytes(values["nonce_words"])
    values.update(seed=seed, c_d=c_d, c_d_blinded=blinded_input(c_d, values["rho"]), d=d,
                  e_bytes=e_bytes, e=e, c_k=c_k, k=k, k_blinded=p256.blinded_scalar(k, values["m"]),
                  ladder=sig["ladder"], point=sig["point"], r=sig["r"], s1=sig["s1"],
                  s2=sig["s2"], first=sig["first"], second=sig["second"], retry=sig["retry"],
                  key_lanes=lanes(KEY_LABEL), hash_lanes=lanes(hash_message),
                  nonce_lanes=lanes(tail), c_d_lanes=value_lanes(c_d, 6),
                  e_lanes=lanes(e_bytes), c_k_lanes=value_lanes(c_k, 6),
                  entropy_used=entropy.used)
    values["out"] = out_value(sig["r"], sig["s2"])
    values["out_words"] = out_words(sig["r"], sig["s2"])
    return values


def attest_key(root, m, label, entropy_words):
    """ATTEST_KEY: Q = dG in ATTEST_OUT, or ERR_NO_ROOT without a root (root None).

    m and label do not change the result and are taken for a uniform call.
    """
    if root is None:
        return _result("ERR_NO_ROOT", out=[0] * OUT_WORDS, m=as_bytes(m))
    trace = attest_key_trace(root, entropy_words)
    return _result("OK", out=trace["out_words"], m=as_bytes(m),
                   entropy_used=trace["entropy_used"], trace=trace)


def attest_sign(root, m, digest, entropy_words):
    """ATTEST_SIGN: (r, s) in ATTEST_OUT, ERR_RETRY for r = 0 or s = 0."""
    if root is None:
        return _result("ERR_NO_ROOT", out=[0] * OUT_WORDS, m=as_bytes(m))
    trace = attest_sign_trace(root, m, digest, entropy_words)
    if trace["retry"]:
        return _result(STATUS_RETRY, out=[0] * OUT_WORDS, m=as_bytes(m),
                       entropy_used=trace["entropy_used"], trace=trace)
    return _result("OK", out=trace["out_words"], m=as_bytes(m),
                   entropy_used=trace["entropy_used"], trace=trace)


COMMANDS = {"MEASURE": measure, "ATTEST_KEY": attest_key, "ATTEST_SIGN": attest_sign}


def run(command, root, m, label, entropy_words, locked=False):
    """Run one command by name. LOCK refuses only MEASURE."""
    if command == "MEASURE":
        return measure(root, m, label, entropy_words, locked)
    return COMMANDS[command](root, m, label, entropy_words)


def entropy_count(command):
    """Words an accepted command draws."""
    return {"MEASURE": SEED_WORDS, "ATTEST_KEY": SEED_WORDS + KEY_ENGINE_WORDS,
            "ATTEST_SIGN": SEED_WORDS + SIGN_ENGINE_WORDS}[command]
