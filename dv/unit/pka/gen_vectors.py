#!/usr/bin/env python3
"""Public-key engine test cases, with expected results from the model."""
import argparse
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from cryptography.exceptions import InvalidSignature  # noqa: E402
from cryptography.hazmat.primitives import hashes  # noqa: E402
from cryptography.hazmat.primitives.asymmetric import ec, utils  # noqa: E402

from igp_model import attest, p256  # noqa: E402

N = p256.N
P = p256.P
G = p256.G

# Case record: 64-bit words, the layout of tb_igp_pka.sv
CASE_WORDS = 160
MAGIC = 0x6967_7050_4B41_0001
W_MAGIC, W_HEAD, W_FAULT, W_MASK, W_VALUE, W_TIMING = 0, 1, 2, 3, 4, 5
W_ENTROPY, W_MEASURE, W_LABEL = 6, 24, 28
W_FEED = {"d1": 32, "d2": 38, "e": 44, "k1": 48, "k2": 54, "measure": 60}
W_SOURCE = {"d": 64, "e": 68, "k": 76, "measure": 88}
W_OUT, W_SECRET, W_FORCE = 96, 104, 136
SECRET_WORDS = 32

KIND_KEY, KIND_SIGN, KIND_MEASURE, KIND_END = 0, 1, 2, 0xFF
KIND_NAMES = {KIND_KEY: "ATTEST_KEY", KIND_SIGN: "ATTEST_SIGN", KIND_MEASURE: "MEASURE"}

# Flags
FLAG_TRACE_REF = 1
FLAG_TRACE_CMP = 2
FLAG_STALL = 4
FLAG_MUL_BUSY = 8    # the abort must land while the multiplier holds a partial product

# Fault kinds the testbench applies in the run step
FAULT_NONE = 0
FAULT_RAM = 1        # work RAM row XOR mask
FAULT_REG = 2        # engine register (hook index) XOR mask
FAULT_SWAP = 3       # swap mask register inverted
FAULT_BASE = 4       # base point constant forced, held
FAULT_RDATA = 5      # RAM read data into the engine XOR mask, held
FAULT_ADDR = 6       # RAM row address of the engine replaced, held
FAULT_ZEROIZE = 7    # zeroize held
FAULT_CLEAR = 8      # unit clear held
FAULT_OUTSRC = 9     # output register load source forced, held
FAULT_SCALAR = 10    # one bit of the scalar register
FAULT_ZERO = 11      # the four rows of an element set to zero
FAULT_NAMES = {FAULT_NONE: "none", FAULT_RAM: "RAM row", FAULT_REG: "register",
               FAULT_SWAP: "swap mask", FAULT_BASE: "base point", FAULT_RDATA: "read data",
               FAULT_ADDR: "row address", FAULT_ZEROIZE: "zeroize", FAULT_CLEAR: "clear",
               FAULT_OUTSRC: "output source", FAULT_SCALAR: "scalar bit",
               FAULT_ZERO: "element zero"}

# Output checks: the model's value, or none where the model cannot follow the fault
OUT_EXACT, OUT_ANY = 0, 2

# Unit status and codes
UNIT_OK, UNIT_RETRY, UNIT_CHECK = 0b0101, 0b1100, 0b1111
CODE_GOOD, CODE_BAD = 0b01, 0b10
CHECKS = ("CK_D", "CK_K", "CK_SCALAR", "CK_BASE", "CK_CURVE", "CK_Z", "CK_LADDER", "CK_S",
          "CK_OUT")

MASK64 = (1 << 64) - 1
MASK32 = 0xFFFFFFFF


# Value conversions

def status_set(statuses):
    """Bit 0 for UNIT_OK, bit 1 for UNIT_RETRY, bit 2 for UNIT_CHECK."""
    return sum(1 << (UNIT_OK, UNIT_RETRY, UNIT_CHECK).index(code) for code in statuses)


def chunks(value, count):
    return [(value >> (64 * i)) & MASK64 for i in range(count)]


def value_words(value, count):
    return [(value >> (32 * i)) & MASK32 for i in range(count)]


def c_for(scalar, high=False):
    """A 384-bit c with (c mod (n - 1)) + 1 = scalar, the least or the greatest."""
    base = scalar - 1
    if not high:
        return base
    return base + ((1 << 384) - 1 - base) // (N - 1) * (N - 1)


def scale_words(value, modulus, high=False):
    """Eight words L with (L mod (modulus - 1)) + 1 = value."""
    base = value - 1
    if high:
        base += ((1 << 256) - 1 - base) // (modulus - 1) * (modulus - 1)
    return value_words(base, 8)


def c_lanes(c):
    return attest.lanes(c.to_bytes(48, "big"))


def e_lanes(e):
    return attest.lanes(e.to_bytes(32, "big"))


# Engine values, with the effect of a fault on them

def run_ladder(scalar, lam, base=G, flips=(), point_faults=None, double_faults=None):
    """Ladder over 320 bits as the engine runs it, with the swaps of some steps flipped,
    a coordinate of R0 or R1 changed at the start of a step, or a coordinate of the
    point that a step doubles changed after its select."""
    point_faults = point_faults or {}
    double_faults = double_faults or {}
    r0, r1 = p256.ladder_start(lam, base)
    executed = 0
    for step in range(p256.LADDER_BITS):
        bit = (scalar >> (p256.LADDER_BITS - 1 - step)) & 1
        if step in flips:
            bit ^= 1
        if step in point_faults:
            which, coordinate, mask = point_faults[step]
            target = list(r0 if which == 0 else r1)
            target[coordinate] = (target[coordinate] ^ mask) % P
            if which == 0:
                r0 = tuple(target)
            else:
                r1 = tuple(target)
        if bit:
            r0, r1 = r1, r0
        doubled = list(r0)
        if step in double_faults:
            coordinate, mask = double_faults[step]
            doubled[coordinate] = (doubled[coordinate] ^ mask) % P
        r0, r1 = p256.double(tuple(doubled)), p256.add(r0, r1)
        if bit:
            r0, r1 = r1, r0
        executed = (executed << 1) | bit
    return r0, r1, executed


def engine_values(case):
    """Codes, status and output of one command from its inputs and fault effects."""
    effect = case["effect"]
    rho, m, lam = case["rho"], case["m"], case["lambda"]
    d1 = attest.blinded_private_key(case["c_d1"], rho) ^ effect.get("d1", 0)
    d2 = attest.blinded_private_key(case["c_d2"], rho) ^ effect.get("d2", 0)
    sign = case["kind"] == KIND_SIGN
    if sign:
        k1 = attest.nonce(case["c_k1"]) ^ effect.get("k1", 0)
        k2 = attest.nonce(case["c_k2"]) ^ effect.get("k2", 0)
        first, second = k1, k2
    else:
        k1 = k2 = 0
        first, second = d1, d2
    scalar = p256.blinded_scalar(first, m)
    base = effect.get("base_point", G)
    r0, r1, executed = run_ladder(scalar, lam, base, effect.get("flips", ()),
                                  effect.get("points"), effect.get("double"))
    if effect.get("z_zero", False):
        r0 = (0 if effect.get("x_zero", False) else r0[0], r0[1], 0)

    codes = {name: True for name in CHECKS}
    codes["CK_D"] = d1 == d2
    codes["CK_K"] = k1 == k2
    codes["CK_SCALAR"] = executed == p256.blinded_scalar(second, m)
    codes["CK_BASE"] = not effect.get("base", False)
    codes["CK_CURVE"] = p256.projective_on_curve(r0)
    codes["CK_Z"] = r0[2] % P != 0
    codes["CK_LADDER"] = p256.projective_equal(r1, p256.add(r0, p256.to_projective(base)))

    # Z^-1 by Fermat gives 0 for Z = 0, so the affine output is then (0, 0)
    z_inv = p256.inv_p(r0[2])
    x, y = r0[0] * z_inv % P, r0[1] * z_inv % P
    retry = False
    if sign:
        x_r = 0 if effect.get("r_zero", False) else x
        sig = attest.signature(d1, k1, case["e"], x_r, case["beta1"], case["beta2"], d2=d2, k2=k2)
        # The output register takes s_1, and its check compares it with s_2
        s1 = sig["s1"] ^ effect.get("s1", 0)
        codes["CK_S"] = s1 == sig["s2"]
        codes["CK_OUT"] = s1 == sig["s2"]
        out = attest.out_value(sig["r"], s1)
        retry = sig["r"] == 0 or sig["s2"] == 0
    else:
        out = attest.out_value(x, y)
        codes["CK_OUT"] = p256.on_curve((x, y))
    # Faults on the output register's load: every word read flipped, one word read from
    # d_1's low row, which the program has cleared by then, or the load source forced
    if "out_flip" in effect:
        out ^= sum(effect["out_flip"] << (64 * i) for i in range(8))
    if "out_wiped_word" in effect:
        out &= ~(MASK64 << (64 * effect["out_wiped_word"]))
    if "out_force" in effect:
        out = effect["out_force"]
    if effect.get("out", False):
        codes["CK_OUT"] = False

    packed = 0
    for index, name in enumerate(CHECKS):
        packed |= (CODE_GOOD if codes[name] else CODE_BAD) << (2 * index)
    bad = [name for name in CHECKS if not codes[name]]
    # The engine may report UNIT_CHECK beside a bad code, or the status of its values
    status = UNIT_CHECK if bad else UNIT_RETRY if retry else UNIT_OK
    allowed = {UNIT_CHECK, UNIT_RETRY if retry else UNIT_OK} if bad else {status}
    secrets = (chunks(d1, 4) + chunks(k1, 4) + chunks(scalar, 5) + chunks(case["c_d1"], 6) +
               chunks(case["c_k1"], 6) + chunks(attest.blinded_input(case["c_d1"], rho), 7))
    return {"codes": packed, "bad": bad, "status": status, "allowed": allowed, "out": out,
            "retry": retry,
            "secrets": secrets, "d": d1, "k": k1, "scalar": scalar}


def cross_check(kind, values, e):
    """Check a good result with the cryptography package: Q is the public key of d, and
    (r, s) verifies under it with e as the digest."""
    key = ec.derive_private_key(values["d"], ec.SECP256R1())
    numbers = key.public_key().public_numbers()
    if kind == KIND_KEY:
        if attest.out_value(numbers.x, numbers.y) != values["out"]:
            raise SystemExit("gen_vectors: model and cryptography disagree on Q")
        return
    r, s = values["out"] >> 256, values["out"] & ((1 << 256) - 1)
    try:
        key.public_key().verify(utils.encode_dss_signature(r, s), e.to_bytes(32, "big"),
                                ec.ECDSA(utils.Prehashed(hashes.SHA3_256())))
    except InvalidSignature:
        raise SystemExit("gen_vectors: model signature does not verify with cryptography")


class Cases:
    """Case records and their printed list."""

    def __init__(self, rng):
        self.rng = rng
        self.words = []
        self.count = 0
        self.compare = False

    def random_words(self, count):
        return [self.rng.getrandbits(32) for _ in range(count)]

    def entropy(self, kind, m=None, lam_words=None, rho=None, nonce_words=None, beta1_words=None,
                beta2_words=None):
        m = self.rng.getrandbits(64) if m is None else m
        rho = self.rng.getrandbits(64) if rho is None else rho
        words = value_words(m, 2) + (lam_words or self.random_words(8)) + value_words(rho, 2)
        if kind == KIND_SIGN:
            words += nonce_words or self.random_words(8)
            words += beta1_words or self.random_words(8)
            words += beta2_words or self.random_words(8)
        return words

    def add(self, kind, title, c_d=None, c_d2=None, c_k=None, c_k2=None, e=None, measure=None,
            label=None, entropy=None, flags=0, fault=FAULT_NONE, fault_at=0, fault_index=0,
            fault_mask=0, fault_value=0, fault_force=None, fault_phase=0, effect=None,
            out_check=None,
            expect_bad=None, expect_retry=None, stall=0, withhold=0):
        rng = self.rng
        record = [0] * CASE_WORDS
        measure = rng.getrandbits(256) if measure is None else measure
        label = rng.getrandbits(256) if label is None else label
        m_bytes = attest.as_bytes(measure)
        label_bytes = attest.as_bytes(label)
        feed = {}
        source = {}
        values = None
        detail = ""

        if kind == KIND_MEASURE:
            entropy = []
            feed["measure"] = attest.lanes(attest.measure_hash(m_bytes, label_bytes))
            source["measure"] = attest.lanes(m_bytes + label_bytes)
            out = 0
            status = UNIT_OK
            allowed = {UNIT_OK}
            codes = 0
            secrets = []
            detail = f"M {measure:064x}"
        else:
            entropy = entropy or self.entropy(kind)
            c_d = rng.getrandbits(384) if c_d is None else c_d
            case = {"kind": kind, "c_d1": c_d, "c_d2": c_d if c_d2 is None else c_d2,
                    "m": attest.words_value(entropy[0:2]),
                    "lambda": attest.projective_scale(entropy[2:10]),
                    "rho": attest.words_value(entropy[10:12]), "effect": effect or {}}
            feed["d1"] = c_lanes(case["c_d1"])
            feed["d2"] = c_lanes(case["c_d2"])
            source["d"] = attest.lanes(attest.KEY_LABEL)
            if kind == KIND_SIGN:
                e = rng.getrandbits(256) if e is None else e
                c_k = rng.getrandbits(384) if c_k is None else c_k
                case.update(e=e, c_k1=c_k, c_k2=c_k if c_k2 is None else c_k2,
                            beta1=attest.mod_n_blind(entropy[20:28]),
                            beta2=attest.mod_n_blind(entropy[28:36]))
                feed["e"] = e_lanes(e)
                feed["k1"] = c_lanes(case["c_k1"])
                feed["k2"] = c_lanes(case["c_k2"])
                source["e"] = attest.lanes(m_bytes + label_bytes)
                source["k"] = attest.lanes(attest.NONCE_LABEL + e.to_bytes(32, "big") +
                                           attest.words_bytes(entropy[12:20]))
            else:
                case["c_k1"] = case["c_k2"] = 0
            good_out = engine_values(dict(case, effect={}))["out"]
            if fault == FAULT_OUTSRC:
                fault_force = good_out ^ fault_mask
                case["effect"]["out_force"] = fault_force
            values = engine_values(case)
            if values["status"] == UNIT_OK and not effect:
                cross_check(kind, values, case.get("e", 0))
            out, status, codes = values["out"], values["status"], values["codes"]
            allowed = values["allowed"]
            secrets = values["secrets"]

            # A case must fail the checks it was written for, and only those
            if expect_bad is not None and sorted(values["bad"]) != sorted(expect_bad):
                raise SystemExit(f"gen_vectors: {title}: model gives bad codes {values['bad']}, "
                                 f"the case expects {expect_bad}")
            if expect_retry is not None and values["retry"] != expect_retry:
                raise SystemExit(f"gen_vectors: {title}: model gives retry {values['retry']}")
            detail = (f"d {values['d']:064x}" if kind == KIND_KEY else
                      f"k {values['k']:064x} e {case['e']:064x}")
            detail += f" m {case['m']:016x} lambda {case['lambda']:x}"

        if out_check is None:
            out_check = OUT_EXACT
        if (self.compare and kind != KIND_MEASURE and not stall and
                fault not in (FAULT_ZEROIZE, FAULT_CLEAR) and not flags & FLAG_TRACE_REF):
            flags |= FLAG_TRACE_CMP

        # Header, fault and timing
        record[W_MAGIC] = MAGIC
        record[W_HEAD] = (kind | (flags | (FLAG_STALL if stall or withhold else 0)) << 8 |
                          fault << 16 | status << 24 | out_check << 28 | codes << 32 |
                          status_set(allowed) << 56)
        record[W_FAULT] = fault_at
        record[W_MASK] = fault_mask & MASK64
        record[W_VALUE] = (fault_index | fault_value << 16 | fault_phase << 32) & MASK64
        for i, chunk in enumerate(chunks(fault_force or 0, 8)):
            record[W_FORCE + i] = chunk
        record[W_TIMING] = rng.getrandbits(32) | stall << 32 | withhold << 40

        # Inputs
        for i in range(0, len(entropy), 2):
            record[W_ENTROPY + i // 2] = entropy[i] | (entropy[i + 1] << 32)
        for i, chunk in enumerate(chunks(measure, 4)):
            record[W_MEASURE + i] = chunk
        for i, chunk in enumerate(chunks(label, 4)):
            record[W_LABEL + i] = chunk
        for name, lanes in feed.items():
            record[W_FEED[name]:W_FEED[name] + len(lanes)] = lanes
        for name, lanes in source.items():
            record[W_SOURCE[name]:W_SOURCE[name] + len(lanes)] = lanes

        # Expected output and the values that must never reach it
        for i, chunk in enumerate(chunks(out, 8)):
            record[W_OUT + i] = chunk
        if len(secrets) > SECRET_WORDS:
            raise SystemExit(f"gen_vectors: {title}: {len(secrets)} secret words")
        record[W_SECRET:W_SECRET + len(secrets)] = secrets

        self.words += record
        status_name = {UNIT_OK: "OK", UNIT_RETRY: "RETRY", UNIT_CHECK: "CHECK"}[status]
        bad = ", ".join(values["bad"]) if values and values["bad"] else "none bad"
        fault_text = ""
        if fault != FAULT_NONE:
            phase = f" phase {fault_phase - 1}" if fault_phase else ""
            pc = fault_at & 0xFFFF
            where = "the output load" if pc == PC_OUT_LOAD else f"pc {pc}"
            fault_text = (f", {FAULT_NAMES[fault]} at {where} entry "
                          f"{(fault_at >> 16) & 0xFFFF}{phase} + {(fault_at >> 32) & 0xFFFF}")
        trace = (", trace reference" if flags & FLAG_TRACE_REF else
                 ", trace compared" if flags & FLAG_TRACE_CMP else "")
        print(f"case {self.count}: {KIND_NAMES[kind]} {title}{fault_text}{trace}: {status_name} "
              f"({bad}); {detail}")
        self.count += 1
        return values

    def write(self, path):
        end = [0] * CASE_WORDS
        end[W_MAGIC] = MAGIC
        end[W_HEAD] = KIND_END
        with open(path, "w") as handle:
            for word in self.words + end:
                handle.write(f"{word:016x}\n")


# Suites

def retry_case(cases, above, flags=0):
    """s = 0 from e = -r d mod n. Above n, e - n is chosen first and d follows from it."""
    rng = cases.rng
    c_k = rng.getrandbits(384)
    r = p256.scalar_mult(attest.nonce(c_k))["point"][0] % N
    if above:
        low = rng.randrange(1, (1 << 256) - N)
        d = -low * pow(r, -1, N) % N
        e = low + N
    else:
        d = attest.private_key(rng.getrandbits(384))
        e = -r * d % N
    cases.add(KIND_SIGN, f"s = 0, e {'>= n' if above else '< n'}", c_d=c_for(d), c_k=c_k, e=e,
              flags=flags, expect_retry=True, expect_bad=[])


def ci_cases(cases):
    """Two MEASUREs, a KEY and a SIGN, a zeroize and a clear in the first MUL, a deposit
    in a KEY and a SIGN and a SIGN with s = 0, the last three repeating the trace of their
    clean command, which starts after the draw."""
    rng = cases.rng
    cases.add(KIND_MEASURE, "from zero", measure=0)
    cases.add(KIND_MEASURE, "random")
    cases.add(KIND_KEY, "random d", flags=FLAG_TRACE_REF)
    cases.add(KIND_SIGN, "random k and e", flags=FLAG_TRACE_REF)
    cases.add(KIND_KEY, "zeroize in the first MUL", **abort_in_mul(FAULT_ZEROIZE))
    cases.add(KIND_SIGN, "clear in the first MUL", **abort_in_mul(FAULT_CLEAR))
    mask = rng.getrandbits(64) | 1
    cases.add(KIND_KEY, "d copy 1 deposit, withheld acknowledges", flags=FLAG_TRACE_CMP,
              withhold=60, **deposit_d(1, mask))
    cases.add(KIND_SIGN, "k copy 2 deposit", flags=FLAG_TRACE_CMP, **deposit_k(2, mask))
    retry_case(cases, False, flags=FLAG_TRACE_CMP)


def full_cases(cases):
    """Every case of the test plan that CI leaves out."""
    rng = cases.rng
    n_max_c = c_for(N - 1, high=True)

    # Trace references. Every later command without stalls or an abort must repeat
    # the trace of its kind, whatever its values, faults and result.
    cases.add(KIND_KEY, "trace reference", flags=FLAG_TRACE_REF)
    cases.add(KIND_SIGN, "trace reference", flags=FLAG_TRACE_REF)
    cases.compare = True

    # Measurements at the ends of the value range, one with stalls
    cases.add(KIND_MEASURE, "all ones", measure=(1 << 256) - 1, label=(1 << 256) - 1)
    cases.add(KIND_MEASURE, "zero label", label=0)
    cases.add(KIND_MEASURE, "stalls", stall=50)

    # Scalars
    for title, c_d, rho in (("d = 1, reduction input 0", 0, 0),
                            ("d = 1 from c_d = n - 1", N - 1, None),
                            ("d = 2", 1, None), ("d = 3", 2, None),
                            ("d = n - 2", N - 3, None),
                            ("d = n - 1, reduction input near 2^448", n_max_c, (1 << 64) - 1),
                            ("d = 2^64", c_for(1 << 64), None),
                            ("d = 2^128", c_for(1 << 128), None),
                            ("d = 2^255", (1 << 255) - 1, None)):
        cases.add(KIND_KEY, title, c_d=c_d, entropy=cases.entropy(KIND_KEY, rho=rho))
    cases.add(KIND_KEY, "c_d = 2^384 - 1", c_d=(1 << 384) - 1)
    cases.add(KIND_KEY, "random d, stalls and withheld acknowledges", stall=30, withhold=60)

    # Blinding values
    cases.add(KIND_KEY, "m = 0", entropy=cases.entropy(KIND_KEY, m=0))
    cases.add(KIND_KEY, "m = 2^64 - 1, d = n - 1", c_d=N - 2,
              entropy=cases.entropy(KIND_KEY, m=(1 << 64) - 1))
    cases.add(KIND_KEY, "lambda = 1 from L = 0",
              entropy=cases.entropy(KIND_KEY, lam_words=value_words(0, 8)))
    cases.add(KIND_KEY, "lambda = 1 from L = p - 1",
              entropy=cases.entropy(KIND_KEY, lam_words=value_words(P - 1, 8)))
    cases.add(KIND_KEY, "lambda = p - 1",
              entropy=cases.entropy(KIND_KEY, lam_words=scale_words(P - 1, P)))
    cases.add(KIND_KEY, "L = 2^256 - 1",
              entropy=cases.entropy(KIND_KEY, lam_words=value_words((1 << 256) - 1, 8)))

    # Signatures
    cases.add(KIND_SIGN, "k = 1, e = 0", c_k=0, e=0)
    cases.add(KIND_SIGN, "k = n - 1 from c_k high, e = n - 1", c_k=n_max_c, e=N - 1)
    cases.add(KIND_SIGN, "c_k = 2^384 - 1, e = n", c_k=(1 << 384) - 1, e=N)
    cases.add(KIND_SIGN, "e = 2^256 - 1, d = 1", c_d=0, e=(1 << 256) - 1)
    cases.add(KIND_SIGN, "e >= n random", e=N + rng.randrange((1 << 256) - N))
    cases.add(KIND_SIGN, "beta = 1 and n - 1",
              entropy=cases.entropy(KIND_SIGN, beta1_words=value_words(0, 8),
                                    beta2_words=scale_words(N - 1, N)))
    cases.add(KIND_SIGN, "B = 2^256 - 1 both, m = 2^64 - 1, lambda = p - 1",
              entropy=cases.entropy(KIND_SIGN, m=(1 << 64) - 1,
                                    lam_words=scale_words(P - 1, P),
                                    beta1_words=value_words((1 << 256) - 1, 8),
                                    beta2_words=scale_words(1, N, high=True)))
    cases.add(KIND_SIGN, "random, stalls and withheld acknowledges", stall=40, withhold=70)

    # s = 0 from e = -r d mod n, once below n and once above it
    retry_case(cases, False)
    retry_case(cases, True)

    # Checks failing one at a time
    for kind in (KIND_KEY, KIND_SIGN):
        mask = rng.getrandbits(64) | 1
        cases.add(kind, "d copy 1 deposit", **deposit_d(1, mask))
        cases.add(kind, "d copy 2 deposit", **deposit_d(2, mask))
        cases.add(kind, "swap mask deposit", **deposit_swap(kind))
        cases.add(kind, "ladder RAM row deposit", **deposit_point(kind, rng))
        cases.add(kind, "ALU register deposit", **deposit_alu(kind, rng))
        cases.add(kind, "scalar register bit", **deposit_scalar(kind))
        cases.add(kind, "R0's Z zero after the ladder", **deposit_z(False))
        cases.add(kind, "R0 at infinity after the ladder", **deposit_z(True))
        cases.add(kind, "base point row in its check", **deposit_base(kind, rng, False))
        cases.add(kind, "base point constant", **deposit_base(kind, rng, True))
        cases.add(kind, "output load row address", **deposit_out_addr(kind))
        cases.add(kind, "output load read data", **deposit_out_rdata(kind, rng))
        cases.add(kind, "output load source", **deposit_out_source(kind, rng))
    mask = rng.getrandbits(64) | 1
    cases.add(KIND_SIGN, "k copy 1 deposit", **deposit_k(1, mask))
    cases.add(KIND_SIGN, "k copy 2 deposit", **deposit_k(2, mask))
    cases.add(KIND_SIGN, "s_1 deposit", **deposit_s(rng))
    cases.add(KIND_SIGN, "r = 0 deposit", expect_retry=True, expect_bad=[], **deposit_r_zero())

    # Zeroize and clear in mid-ladder, each followed by a command that must pass
    cases.add(KIND_KEY, "zeroize in mid-ladder", **abort(FAULT_ZEROIZE))
    cases.add(KIND_KEY, "after the zeroize")
    cases.add(KIND_SIGN, "clear in mid-ladder", **abort(FAULT_CLEAR))
    cases.add(KIND_SIGN, "after the clear")


# Program points and work RAM rows of the engine that the deposits are placed at.
# They only time and place a fault; the codes it must give follow from the model.
PC_CMP_D = 15          # compare of the two copies of d, after both are formed
PC_K2_FIRST = 18       # first instruction of k_2, after k_1 is formed
PC_CMP_K = 20          # compare of the two copies of k
PC_FIRST_MUL = 29     # first MUL, lambda into Montgomery form
PC_CONST_GX = 6        # constant x_G R into its row
PC_CONST_GY = 7
PC_BASE_CHECK = 30     # base point check, up to the ladder start
PC_LADDER_START = 38
PC_STEP = 45           # first instruction of a ladder step, the select of T's X
PC_CHECK_Z = 131       # test of R0's Z, the first check after the ladder
PC_S2_FIRST = 236      # first instruction of s_2, after s_1 is stored
PC_RETRY_R = 219       # retry test of r, after r is stored
PC_OUT_LOAD = 0xFFFE         # the output load, wherever the program puts it
PC_AFTER_OUT_LOAD = 0xFFFD
PHASE_LOAD = 2         # sequencer phases, bits of its one-hot state
PHASE_EXECUTE = 3
MUL_DELAY = 8          # execute cycles of the first MUL before its abort
NO_RELEASE = 0xFFFF

ROW_D = {1: 104, 2: 108}
ROW_K = {1: 112, 2: 116}
ROW_GX = 84
ROW_X0 = 152
ROW_Z0 = 160
ROW_DX = 200
ROW_R = 220
ROW_S1 = 224

# Ladder step of the mid-ladder faults, and the ALU register select for both operands
MID_STEP = 160
REG_BOTH = 3
SCALAR_BIT = 300

MONTGOMERY_R = 1 << 256


def trigger(pc, entry=1, delay=0, release=NO_RELEASE, phase=None):
    """Fire at the entry-th entry into pc, in the given sequencer phase if one is named,
    after delay cycles, and lift a held fault at the next entry into release."""
    return {"fault_at": pc | entry << 16 | delay << 32 | release << 48,
            "fault_phase": 0 if phase is None else phase + 1}


def deposit_d(copy, mask):
    """One row of a copy of d, once both copies are formed."""
    return dict(fault=FAULT_RAM, fault_index=ROW_D[copy], fault_mask=mask,
                effect={f"d{copy}": mask}, **trigger(PC_CMP_D))


def deposit_k(copy, mask):
    """One row of a copy of k, once that copy is formed."""
    return dict(fault=FAULT_RAM, fault_index=ROW_K[copy], fault_mask=mask,
                effect={f"k{copy}": mask},
                **trigger(PC_K2_FIRST if copy == 1 else PC_CMP_K))


def deposit_swap(kind):
    """The swap mask of one step, inverted in the second cycle of the load phase of its
    first select, after it is taken and before any select uses it."""
    return dict(fault=FAULT_SWAP, effect={"flips": (MID_STEP,)},
                **trigger(PC_STEP, MID_STEP + 1, 2, phase=PHASE_LOAD))


def deposit_scalar(kind):
    """One bit of the scalar register, consumed twenty steps later. The register has
    shifted for the next step once the step's swap mask is taken from it."""
    later = p256.LADDER_BITS - SCALAR_BIT
    return dict(fault=FAULT_SCALAR, fault_index=SCALAR_BIT,
                effect={"flips": (MID_STEP + later,)},
                **trigger(PC_STEP, MID_STEP + 1, 2, phase=PHASE_LOAD))


def deposit_point(kind, rng):
    """The low row of R0's X at the start of a step."""
    mask = rng.getrandbits(64) | 1
    return dict(fault=FAULT_RAM, fault_index=ROW_X0, fault_mask=mask, out_check=OUT_ANY,
                effect={"points": {MID_STEP: (0, 0, mask)}}, **trigger(PC_STEP, MID_STEP + 1))


def deposit_alu(kind, rng):
    """Both operand registers of the select of T's X in its execute cycle, so that the
    selected one is hit."""
    mask = rng.getrandbits(64) | 1
    return dict(fault=FAULT_REG, fault_index=REG_BOTH, fault_mask=mask, out_check=OUT_ANY,
                effect={"double": {MID_STEP: (0, mask)}},
                **trigger(PC_STEP, MID_STEP + 1, phase=PHASE_EXECUTE))


def deposit_base(kind, rng, persistent):
    """x_G of the base point. A passing deposit covers the base point check alone and is
    undone before the ladder starts. A persistent one forces the constant as it is
    written, so the ladder and its check run on the wrong point too."""
    mask = rng.getrandbits(64) | 1
    if not persistent:
        return dict(fault=FAULT_RAM, fault_index=ROW_GX, fault_mask=mask,
                    effect={"base": True}, **trigger(PC_BASE_CHECK, release=PC_LADDER_START))
    montgomery = G[0] * MONTGOMERY_R % P ^ mask
    x = montgomery * pow(MONTGOMERY_R, -1, P) % P
    return dict(fault=FAULT_BASE, fault_force=montgomery, effect={"base": True,
                                                                  "base_point": (x, G[1])},
                **trigger(PC_CONST_GX, release=PC_CONST_GY))


def deposit_out_addr(kind):
    """The output register's load reads d_1's low row in place of its first row. Every
    secret row must be zero by then, so the word reads zero."""
    source = ROW_DX if kind == KIND_KEY else ROW_R
    return dict(fault=FAULT_ADDR, fault_value=source | ROW_D[1] << 8,
                effect={"out": True, "out_wiped_word": 4},
                **trigger(PC_OUT_LOAD, release=PC_AFTER_OUT_LOAD))


def deposit_out_rdata(kind, rng):
    """Every row the output register's load reads, flipped."""
    mask = rng.getrandbits(64) | 1
    return dict(fault=FAULT_RDATA, fault_mask=mask, effect={"out": True, "out_flip": mask},
                **trigger(PC_OUT_LOAD, release=PC_AFTER_OUT_LOAD))


def deposit_out_source(kind, rng):
    """The output register's load source, forced to the good value with one word flipped."""
    mask = rng.getrandbits(64) | 1
    return dict(fault=FAULT_OUTSRC, fault_mask=mask, effect={"out": True},
                **trigger(PC_OUT_LOAD, release=PC_AFTER_OUT_LOAD))


def deposit_s(rng):
    """One row of s_1, once it is stored."""
    mask = rng.getrandbits(64) | 1
    return dict(fault=FAULT_RAM, fault_index=ROW_S1, fault_mask=mask, effect={"s1": mask},
                **trigger(PC_S2_FIRST))


def deposit_z(infinity):
    """R0's Z set to zero after the ladder, and its X as well for the point at infinity,
    which satisfies the curve equation."""
    return dict(fault=FAULT_ZERO, fault_index=ROW_Z0, fault_value=ROW_X0 if infinity else 0,
                out_check=OUT_ANY, effect={"z_zero": True, "x_zero": infinity},
                **trigger(PC_CHECK_Z))


def deposit_r_zero():
    """r set to zero once it is stored, which no chosen k reaches."""
    return dict(fault=FAULT_ZERO, fault_index=ROW_R, effect={"r_zero": True},
                **trigger(PC_RETRY_R))


def abort(fault):
    """A zeroize or clear in the middle of a ladder step."""
    return dict(fault=fault, out_check=OUT_ANY, **trigger(PC_STEP, MID_STEP + 1, 100))


def abort_in_mul(fault):
    """A zeroize or clear a few cycles into the execute phase of the first MUL, which
    the testbench fails unless the multiplier then holds a partial product."""
    return dict(fault=fault, out_check=OUT_ANY, flags=FLAG_MUL_BUSY,
                **trigger(PC_FIRST_MUL, 1, MUL_DELAY, phase=PHASE_EXECUTE))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--suite", choices=("ci", "full"), default="ci")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    cases = Cases(random.Random(args.seed))
    (ci_cases if args.suite == "ci" else full_cases)(cases)
    path = os.path.join(args.out, "cases.hex")
    cases.write(path)
    print(f"gen_vectors: {cases.count} cases in {path}")


if __name__ == "__main__":
    main()
