#!/usr/bin/env python3
"""Public-key engine program."""

import argparse
import filecmp
import os
import random
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "igp_pka_rom.sv")

# Curve and moduli
P = 0xFFFFFFFF00000001000000000000000000000000FFFFFFFFFFFFFFFFFFFFFFFF
N = 0xFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551
B = 0x5AC635D8AA3A93E7B3EBBD55769886BC651D06B0CC53B0F63BCE3C3E27D2604B
GX = 0x6B17D1F2E12C4247F8BCE6E563A440F277037D812DEB33A0F4A13945D898C296
GY = 0x4FE342E2FE1A7F9B8EE7EB4A7C0F9E162BCE33576B315ECECBB6406837BF51F5
WIDTH = 256
R = 1 << WIDTH
MODULI = (P, N)
LADDER_BITS = 320
EXP_BITS = 256

# Instruction fields, most significant first, as in igp_pka_pkg
FIELDS = [("op", 4), ("modulus", 1), ("dst", 6), ("src1", 6), ("src2", 6), ("aux", 6),
          ("shift", 1), ("record", 1), ("loop_end", 1), ("exp_bit", 1), ("key_only", 1),
          ("sign_only", 1), ("merge", 1), ("retry", 1), ("less", 1)]
WORD_W = sum(width for _, width in FIELDS)

OPS = ["END", "MUL", "ADD", "SUB", "SEL", "RED", "MAD", "CMP", "TST", "CONST", "SCALAR",
       "EXEC", "OUT", "OUTGET", "CODE", "LOOP"]
OPCODE = {name: index for index, name in enumerate(OPS)}

# Rows loaded, execute cycles and rows stored of each operation. An instruction takes
# a fetch and a decode cycle, its loads and one more cycle for the last read, then its
# execute and store cycles. A skipped instruction takes its fetch and decode only.
MUL_ITERATION = 19
MUL_LATENCY = 4
CHAIN_STEP = 6
MUL_CYCLES = 8 * MUL_ITERATION + MUL_LATENCY + 1 + CHAIN_STEP
RED_STEP = CHAIN_STEP
TIMING = {
    "END": (0, 1, 0),
    "MUL": (8, MUL_CYCLES, 4),
    "ADD": (8, CHAIN_STEP, 4),
    "SUB": (8, CHAIN_STEP, 4),
    "SEL": (8, 1, 4),
    "RED": (8, WIDTH * RED_STEP, 4),
    "MAD": (9, 32 + MUL_LATENCY, 8),
    "CMP": (8, 1, 0),
    "TST": (4, 1, 0),
    "CONST": (0, 1, 4),
    "SCALAR": (8, 1, 0),
    "EXEC": (0, 1, 8),
    "OUT": (8, 1, 0),
    "OUTGET": (0, 1, 8),
    "CODE": (0, 1, 0),
    "LOOP": (0, 1, 0),
}

# Constants of the CONST operation, in the order of igp_pka_pkg
CONSTANTS = [
    ("ZERO", 0),
    ("ONE", 1),
    ("ONE_P", R % P),
    ("ONE_N", R % N),
    ("R2_P", R * R % P),
    ("R2_N", R * R % N),
    ("GX_M", GX * R % P),
    ("GY_M", GY * R % P),
    ("B_M", B * R % P),
]
CONST_INDEX = {name: index for index, (name, _) in enumerate(CONSTANTS)}

# Check codes, in the order of pka_check_e
CHECKS = ["CK_D", "CK_K", "CK_SCALAR", "CK_BASE", "CK_CURVE", "CK_Z", "CK_LADDER", "CK_S",
          "CK_OUT"]
CHECK_INDEX = {name: index for index, name in enumerate(CHECKS)}
LOOP_KIND = {"LADDER": 0, "EXP": 1}

# Elements the other steps write: entropy values of PKA_DRAW and hash outputs of
# PKA_HASH. A 384-bit hash output takes two elements, low then high.
INPUT_ELEMENTS = ["M", "L", "RHO", "NONCE", "B1", "B2", "CD1", "CD1_HI", "CD2", "CD2_HI",
                  "E", "CK1", "CK1_HI", "CK2", "CK2_HI"]
# Entropy words: (element, first row, words)
DRAW_ORDER = [("M", 0, 2), ("L", 0, 8), ("RHO", 0, 2), ("NONCE", 0, 8), ("B1", 0, 8),
              ("B2", 0, 8)]
HASH_OUTPUT = {"PH_D1": ("CD1", 6), "PH_D2": ("CD2", 6), "PH_E": ("E", 4),
               "PH_K1": ("CK1", 6), "PH_K2": ("CK2", 6)}
NUM_ELEMENTS = 64

# Elements that may hold a value when the output register loads: the constants, and
# the output's own sources with the rows its check compares against. Every other
# element is wiped to zero first. The ladder's points, the scalar copies and Z^-1 are
# wiped as soon as the affine result is formed, because nothing reads them later.
PUBLIC_ALWAYS = ["ZERO", "ONE", "ONE_P", "ONE_N", "R2_P", "R2_N", "GX_M", "GY_M", "BC"]
PUBLIC_KEY = ["DX", "DY"]
PUBLIC_SIGN = ["R", "S1", "S2"]
LADDER_WIPE = ["X0", "Y0", "Z0", "X1", "Y1", "Z1", "TZ", "T", "T_HI", "KP1", "KP1_HI", "KP2",
               "KP2_HI"]


class Program:
    """Assembler: instructions with named elements."""

    def __init__(self):
        self.code = []
        self.elements = {}
        for name in INPUT_ELEMENTS:
            self.element(name)
        self.marks = {}

    def element(self, name):
        if name not in self.elements:
            if len(self.elements) == NUM_ELEMENTS:
                raise ValueError("out of elements")
            self.elements[name] = len(self.elements)
        return self.elements[name]

    def pair(self, name):
        """Two elements in a row, for a value of up to 512 bits (name, then name_HI)."""
        if name not in self.elements:
            self.element(name)
            self.element(name + "_HI")
        if self.elements[name + "_HI"] != self.elements[name] + 1:
            raise ValueError(f"{name} is not a pair")
        return self.elements[name]

    def mark(self, name):
        self.marks.setdefault(name, [len(self.code), None])

    def close(self, name):
        self.marks[name][1] = len(self.code) - 1

    def emit(self, op, dst=None, src1=None, src2=None, aux=0, modulus="p", text="", **flags):
        word = {name: 0 for name, _ in FIELDS}
        word["op"] = OPCODE[op]
        word["modulus"] = 0 if modulus == "p" else 1
        for field, name in (("dst", dst), ("src1", src1), ("src2", src2)):
            if name is not None:
                word[field] = self.element(name)
        word["aux"] = aux
        for flag, value in flags.items():
            if flag not in word:
                raise ValueError(f"unknown flag {flag}")
            word[flag] = int(value)
        word["text"] = text or " ".join(
            str(x) for x in (op.lower(), dst, src1, src2, modulus) if x is not None)
        self.code.append(word)
        return word

    # Arithmetic helpers
    def mul(self, dst, a, b, modulus="p", **flags):
        return self.emit("MUL", dst, a, b, modulus=modulus, **flags)

    def add(self, dst, a, b, modulus="p", **flags):
        return self.emit("ADD", dst, a, b, modulus=modulus, **flags)

    def sub(self, dst, a, b, modulus="p", **flags):
        return self.emit("SUB", dst, a, b, modulus=modulus, **flags)

    def const(self, dst, name, **flags):
        return self.emit("CONST", dst, aux=CONST_INDEX[name], text=f"const {dst} {name}", **flags)

    def cmp(self, check, a, b, merge=False, **flags):
        return self.emit("CMP", None, a, b, aux=CHECK_INDEX[check], merge=merge,
                         text=f"cmp {check} {a} {b}" + (" and" if merge else ""), **flags)

    def nonzero(self, check, a, **flags):
        return self.emit("TST", None, a, aux=CHECK_INDEX[check], text=f"tst {check} {a} != 0",
                         **flags)

    def retry_if_zero(self, a, **flags):
        return self.emit("TST", None, a, retry=1, text=f"tst retry {a} == 0", **flags)

    def good(self, check, **flags):
        return self.emit("CODE", aux=CHECK_INDEX[check], text=f"code {check} good", **flags)

    def loop(self, kind, modulus="p"):
        return self.emit("LOOP", aux=LOOP_KIND[kind], modulus=modulus, text=f"loop {kind} {modulus}")

    def words(self):
        out = []
        for word in self.code:
            value = 0
            for name, width in FIELDS:
                if word[name] >> width:
                    raise ValueError(f"field {name} too wide in {word['text']}")
                value = (value << width) | word[name]
            out.append(value)
        return out


def decode(value):
    word = {}
    for name, width in reversed(FIELDS):
        word[name] = value & ((1 << width) - 1)
        value >>= width
    return word


# Program sections

def on_curve_affine(prog, check, x, y, merge=False):
    """Code check when y^2 = x^3 - 3x + b for (x, y) in Montgomery form."""
    prog.mul("T0", y, y)
    prog.mul("T1", x, x)
    prog.mul("T2", "T1", x)
    prog.sub("T2", "T2", x)
    prog.sub("T2", "T2", x)
    prog.sub("T2", "T2", x)
    prog.add("T2", "T2", "BC")
    prog.cmp(check, "T0", "T2", merge=merge)


def point_add(prog, out, p1, p2):
    """Complete addition for a = -3, Algorithm 4 of Renes, Costello and Batina."""
    x1, y1, z1 = p1
    x2, y2, z2 = p2
    x3, y3, z3 = out
    m, a, s = prog.mul, prog.add, prog.sub
    t0, t1, t2, t3, t4 = "T0", "T1", "T2", "T3", "T4"
    m(t0, x1, x2)
    m(t1, y1, y2)
    m(t2, z1, z2)
    a(t3, x1, y1)
    a(t4, x2, y2)
    m(t3, t3, t4)
    a(t4, t0, t1)
    s(t3, t3, t4)
    a(t4, y1, z1)
    a(x3, y2, z2)
    m(t4, t4, x3)
    a(x3, t1, t2)
    s(t4, t4, x3)
    a(x3, x1, z1)
    a(y3, x2, z2)
    m(x3, x3, y3)
    a(y3, t0, t2)
    s(y3, x3, y3)
    m(z3, "BC", t2)
    s(x3, y3, z3)
    a(z3, x3, x3)
    a(x3, x3, z3)
    s(z3, t1, x3)
    a(x3, t1, x3)
    m(y3, "BC", y3)
    a(t1, t2, t2)
    a(t2, t1, t2)
    s(y3, y3, t2)
    s(y3, y3, t0)
    a(t1, y3, y3)
    a(y3, t1, y3)
    a(t1, t0, t0)
    a(t0, t1, t0)
    s(t0, t0, t2)
    m(t1, t4, y3)
    m(t2, t0, y3)
    m(y3, x3, z3)
    a(y3, y3, t2)
    m(x3, t3, x3)
    s(x3, x3, t1)
    m(z3, t4, z3)
    m(t1, t3, t0)
    a(z3, z3, t1)


def point_double(prog, out, p1):
    """Doubling for a = -3, Algorithm 6 of Renes, Costello and Batina."""
    x, y, z = p1
    x3, y3, z3 = out
    m, a, s = prog.mul, prog.add, prog.sub
    t0, t1, t2, t3 = "T0", "T1", "T2", "T3"
    m(t0, x, x)
    m(t1, y, y)
    m(t2, z, z)
    m(t3, x, y)
    a(t3, t3, t3)
    m(z3, x, z)
    a(z3, z3, z3)
    m(y3, "BC", t2)
    s(y3, y3, z3)
    a(x3, y3, y3)
    a(y3, x3, y3)
    s(x3, t1, y3)
    a(y3, t1, y3)
    m(y3, x3, y3)
    m(x3, x3, t3)
    a(t3, t2, t2)
    a(t2, t2, t3)
    m(z3, "BC", z3)
    s(z3, z3, t2)
    s(z3, z3, t0)
    a(t3, z3, z3)
    a(z3, z3, t3)
    a(t3, t0, t0)
    a(t0, t3, t0)
    s(t0, t0, t2)
    m(t0, t0, z3)
    a(y3, y3, t0)
    m(t0, y, z)
    a(t0, t0, t0)
    m(z3, t0, z3)
    s(x3, x3, z3)
    m(z3, t0, t1)
    a(z3, z3, z3)
    a(z3, z3, z3)


def invert(prog, dst, x, modulus):
    """dst = x^(modulus - 2) in Montgomery form, square and multiply on the public exponent."""
    prog.add(dst, "ONE_P" if modulus == "p" else "ONE_N", "ZERO", modulus=modulus)
    prog.loop("EXP", modulus)
    prog.mul(dst, dst, dst, modulus=modulus)
    prog.mul(dst, dst, x, modulus=modulus, exp_bit=1, loop_end=1)


def reduce_plus_one(prog, dst, low, high, modulus, **flags):
    """dst = ({high, low} mod (modulus - 1)) + 1."""
    prog.emit("RED", dst, low, high, modulus=modulus, **flags)
    prog.add(dst, dst, "ONE", modulus=modulus, **flags)


def signature_half(prog, s, beta_raw, k, d, suffix):
    """s = (beta k)^-1 ((beta r) d + beta e) mod n, all blinded by beta."""
    beta, beta_m = "T0", "T1"
    sign = {"sign_only": 1}
    reduce_plus_one(prog, beta, beta_raw, "ZERO", "n", **sign)
    prog.mul(beta_m, beta, "R2_N", "n", **sign)
    prog.mul("T2", beta_m, k, "n", **sign)
    prog.mul("T2", "T2", "R2_N", "n", **sign)
    prog.add("T3", "ONE_N", "ZERO", "n", **sign)
    prog.emit("LOOP", aux=LOOP_KIND["EXP"], modulus="n", text="loop EXP n", **sign)
    prog.mul("T3", "T3", "T3", "n", **sign)
    prog.mul("T3", "T3", "T2", "n", exp_bit=1, loop_end=1, **sign)
    prog.mul("T4", beta_m, "R", "n", **sign)
    prog.mul("T4", "T4", "R2_N", "n", **sign)
    prog.mul("T4", "T4", d, "n", **sign)
    prog.mul("TX", beta_m, "TY", "n", **sign)
    prog.add("T4", "T4", "TX", "n", **sign)
    prog.mul(s, "T3", "T4", "n", **sign)


def build():
    prog = Program()
    key, sign = {"key_only": 1}, {"sign_only": 1}

    # Load the constants
    prog.mark("constants")
    for name in ("ZERO", "ONE", "ONE_P", "ONE_N", "R2_P", "R2_N", "GX_M", "GY_M"):
        prog.const(name, name)
    prog.const("BC", "B_M")
    prog.close("constants")

    # Derive d twice from the blinded c_d
    prog.mark("private key")
    for copy in ("1", "2"):
        prog.pair("T")
        prog.emit("MAD", "T", "CD" + copy, "CD" + copy + "_HI", aux=prog.element("RHO"),
                  modulus="n", less=1, text=f"mad T:T_HI = RHO (n - 1) + CD{copy}")
        reduce_plus_one(prog, "D" + copy, "T", "T_HI", "n")
    prog.cmp("CK_D", "D1", "D2")
    prog.close("private key")

    # Derive k twice
    prog.mark("nonce")
    reduce_plus_one(prog, "K1", "CK1", "CK1_HI", "n", **sign)
    reduce_plus_one(prog, "K2", "CK2", "CK2_HI", "n", **sign)
    prog.cmp("CK_K", "K1", "K2", **sign)
    prog.good("CK_K", **key)
    prog.close("nonce")

    # Blind the scalar copies and load the first into the scalar register
    prog.mark("scalar")
    for copy in ("1", "2"):
        prog.pair("KP" + copy)
        for source, only in (("K", sign), ("D", key)):
            prog.emit("MAD", "KP" + copy, source + copy, "ZERO", aux=prog.element("M"),
                      modulus="n", text=f"mad KP{copy}:KP{copy}_HI = M n + {source}{copy}",
                      **only)
    prog.emit("SCALAR", None, "KP1", "KP1_HI", text="scalar KP1")
    prog.close("scalar")

    # Randomize the projective start points
    prog.mark("projective scale")
    reduce_plus_one(prog, "LAM", "L", "ZERO", "p")
    prog.mul("LAM", "LAM", "R2_P")
    prog.close("projective scale")

    # Base point on the curve
    prog.mark("CK_BASE")
    on_curve_affine(prog, "CK_BASE", "GX_M", "GY_M")
    prog.close("CK_BASE")

    prog.mark("ladder start")
    prog.const("X0", "ZERO")
    prog.add("Y0", "LAM", "ZERO")
    prog.const("Z0", "ZERO")
    prog.mul("X1", "LAM", "GX_M")
    prog.mul("Y1", "LAM", "GY_M")
    prog.add("Z1", "LAM", "ZERO")
    prog.close("ladder start")

    # Ladder, one scalar bit a step
    prog.mark("ladder")
    prog.loop("LADDER")
    prog.emit("SEL", "TX", "X0", "X1", shift=1)
    prog.emit("SEL", "TY", "Y0", "Y1")
    prog.emit("SEL", "TZ", "Z0", "Z1")
    point_double(prog, ("DX", "DY", "DZ"), ("TX", "TY", "TZ"))
    point_add(prog, ("SX", "SY", "SZ"), ("X0", "Y0", "Z0"), ("X1", "Y1", "Z1"))
    prog.emit("SEL", "X0", "DX", "SX")
    prog.emit("SEL", "X1", "SX", "DX")
    prog.emit("SEL", "Y0", "DY", "SY")
    prog.emit("SEL", "Y1", "SY", "DY")
    prog.emit("SEL", "Z0", "DZ", "SZ")
    prog.emit("SEL", "Z1", "SZ", "DZ", record=1, loop_end=1)
    prog.close("ladder")

    # Result checks
    prog.mark("CK_Z")
    prog.nonzero("CK_Z", "Z0")
    prog.close("CK_Z")

    prog.mark("CK_CURVE")
    prog.mul("T0", "Y0", "Y0")
    prog.mul("T0", "T0", "Z0")
    prog.mul("T1", "Z0", "Z0")
    prog.mul("T2", "X0", "T1")
    prog.mul("T1", "T1", "Z0")
    prog.mul("T1", "T1", "BC")
    prog.sub("T1", "T1", "T2")
    prog.sub("T1", "T1", "T2")
    prog.sub("T1", "T1", "T2")
    prog.mul("T2", "X0", "X0")
    prog.mul("T2", "T2", "X0")
    prog.add("T1", "T1", "T2")
    prog.cmp("CK_CURVE", "T0", "T1")
    prog.close("CK_CURVE")

    prog.mark("CK_LADDER")
    point_add(prog, ("SX", "SY", "SZ"), ("X0", "Y0", "Z0"), ("GX_M", "GY_M", "ONE_P"))
    prog.mul("DX", "SX", "Z1")
    prog.mul("DY", "X1", "SZ")
    prog.cmp("CK_LADDER", "DX", "DY")
    prog.mul("DX", "SY", "Z1")
    prog.mul("DY", "Y1", "SZ")
    prog.cmp("CK_LADDER", "DX", "DY", merge=True)
    prog.close("CK_LADDER")

    prog.mark("CK_SCALAR")
    prog.emit("EXEC", "T", text="exec T:T_HI")
    prog.cmp("CK_SCALAR", "T", "KP2")
    prog.cmp("CK_SCALAR", "T_HI", "KP2_HI", merge=True)
    prog.close("CK_SCALAR")

    # Affine result
    prog.mark("affine")
    invert(prog, "TZ", "Z0", "p")
    prog.mul("DX", "X0", "TZ")
    prog.mul("DY", "Y0", "TZ")
    prog.mul("DX", "DX", "ONE")
    prog.mul("DY", "DY", "ONE")
    prog.close("affine")

    # Wipe the ladder and the scalar copies, which nothing reads after the affine result
    prog.mark("ladder wipe")
    for name in LADDER_WIPE:
        prog.const(name, "ZERO")
    prog.close("ladder wipe")

    # Signature, s twice
    prog.mark("signature")
    prog.add("R", "DX", "ZERO", "n", **sign)
    prog.retry_if_zero("R", **sign)
    prog.add("TY", "E", "ZERO", "n", **sign)
    signature_half(prog, "S1", "B1", "K1", "D1", "1")
    signature_half(prog, "S2", "B2", "K2", "D2", "2")
    prog.close("signature")
    prog.mark("CK_S")
    prog.cmp("CK_S", "S1", "S2", **sign)
    prog.retry_if_zero("S2", **sign)
    prog.close("CK_S")

    # Wipe every other element that is not public in the command
    prog.mark("wipe")
    for name in prog.elements:
        if name not in LADDER_WIPE and name not in PUBLIC_ALWAYS and name not in PUBLIC_KEY \
                and name not in PUBLIC_SIGN:
            prog.const(name, "ZERO")
    for name in PUBLIC_SIGN:
        prog.const(name, "ZERO", **key)
    for name in PUBLIC_KEY:
        prog.const(name, "ZERO", **sign)
    prog.close("wipe")

    # Public key and its check from the output register
    prog.mark("key output")
    prog.emit("OUT", None, "DX", "DY", text="out DX DY", **key)
    prog.emit("OUTGET", "T", text="outget T:T_HI", **key)
    prog.mul("T", "T", "R2_P", **key)
    prog.mul("T_HI", "T_HI", "R2_P", **key)
    prog.close("key output")
    prog.mark("key CK_OUT")
    on_curve_affine_flags(prog, "CK_OUT", "T", "T_HI", key)
    prog.good("CK_S", **key)
    prog.close("key CK_OUT")

    prog.mark("sign output")
    prog.emit("OUT", None, "R", "S1", text="out R S1", **sign)
    prog.emit("OUTGET", "T", text="outget T:T_HI", **sign)
    prog.close("sign output")
    prog.mark("sign CK_OUT")
    prog.cmp("CK_OUT", "T", "R", **sign)
    prog.cmp("CK_OUT", "T_HI", "S2", merge=True, **sign)
    prog.close("sign CK_OUT")

    prog.emit("END", text="end")
    return prog


def on_curve_affine_flags(prog, check, x, y, flags):
    prog.mul("T0", y, y, **flags)
    prog.mul("T1", x, x, **flags)
    prog.mul("T2", "T1", x, **flags)
    prog.sub("T2", "T2", x, **flags)
    prog.sub("T2", "T2", x, **flags)
    prog.sub("T2", "T2", x, **flags)
    prog.add("T2", "T2", "BC", **flags)
    prog.cmp(check, "T0", "T2", **flags)


# Interpreter

class Fault(Exception):
    pass


def exponent(modulus):
    return MODULI[modulus] - 2


FETCH = 2


def cycles_of(op):
    loads, execute, stores = TIMING[op]
    return FETCH + (loads + 1 if loads else 0) + execute + stores


class Engine:
    """Runs the table word by word on Python integers, with the cycle count."""

    def __init__(self, words, sign, ram, deposit=None):
        self.words = words
        self.sign = sign
        self.ram = dict(ram)
        self.deposit = deposit or {}
        self.scalar = 0
        self.executed = 0
        self.mask = 0
        self.codes = [None] * len(CHECKS)
        self.retry = False
        self.out = None
        self.ram_at_out = None
        self.cycles = 0
        self.trace = []
        self.hook = None

    def read(self, element):
        if element not in self.ram:
            raise Fault(f"element {element} read before it was written")
        return self.ram[element]

    def write(self, element, value):
        if not 0 <= value < R:
            raise Fault(f"value of element {element} out of range")
        self.ram[element] = value

    def set_code(self, word, good):
        index = word["aux"]
        if word["merge"]:
            good = good and self.codes[index] is True
        self.codes[index] = good

    def run(self, limit=10_000_000):
        pc = 0
        loop_start = None
        counter = 0
        loop_kind = 0
        loop_modulus = 0
        steps = 0
        while True:
            steps += 1
            if steps > limit:
                raise Fault("program does not end")
            word = decode(self.words[pc])
            op = OPS[word["op"]]
            skip = (word["key_only"] and self.sign) or (word["sign_only"] and not self.sign)
            if word["exp_bit"]:
                if loop_kind != LOOP_KIND["EXP"]:
                    raise Fault("exponent bit outside an exponent loop")
                skip = skip or not (exponent(loop_modulus) >> counter) & 1
            self.trace.append((pc, self.cycles, skip))
            if skip:
                self.cycles += FETCH
            else:
                self.cycles += cycles_of(op)
                if op == "END":
                    return
                if op == "LOOP":
                    loop_kind = word["aux"]
                    loop_modulus = word["modulus"]
                    counter = (LADDER_BITS if loop_kind == LOOP_KIND["LADDER"] else EXP_BITS) - 1
                    loop_start = pc + 1
                else:
                    self.execute(op, word)
                if self.hook:
                    self.hook(self, pc)
            if word["loop_end"] and counter != 0:
                counter -= 1
                pc = loop_start
            else:
                pc += 1

    def execute(self, op, word):
        modulus = MODULI[word["modulus"]]
        dst, src1, src2, aux = word["dst"], word["src1"], word["src2"], word["aux"]
        if op == "MUL":
            a, b = self.read(src1), self.read(src2)
            if a >= modulus or b >= modulus:
                raise Fault(f"multiply operand out of range at {dst}")
            self.write(dst, a * b * pow(R, -1, modulus) % modulus)
        elif op in ("ADD", "SUB"):
            a, b = self.read(src1), self.read(src2)
            if b >= modulus or (op == "SUB" and a >= modulus) or a + b >= 2 * modulus:
                raise Fault(f"add operand out of range at {dst}")
            self.write(dst, (a + b if op == "ADD" else a - b) % modulus)
        elif op == "SEL":
            if word["shift"]:
                self.mask = (self.scalar >> (LADDER_BITS - 1)) & 1
                self.scalar = (self.scalar << 1) & ((1 << LADDER_BITS) - 1)
            mask = self.mask ^ self.deposit.get("mask", 0)
            self.write(dst, self.read(src2) if mask else self.read(src1))
            if word["record"]:
                self.executed = ((self.executed << 1) | self.mask) & ((1 << LADDER_BITS) - 1)
                self.mask = 0
        elif op == "RED":
            low, high = self.read(src1), self.read(src2)
            if high >= modulus - 1:
                raise Fault("reduction input too wide")
            self.write(dst, ((high << WIDTH) | low) % (modulus - 1))
        elif op == "MAD":
            low, high, factor = self.read(src1), self.read(src2), self.read(aux)
            value = (factor & ((1 << 64) - 1)) * (modulus - word["less"]) + ((high << WIDTH) | low)
            if value >> (2 * WIDTH):
                raise Fault("multiply-add result too wide")
            self.write(dst, value & (R - 1))
            self.write(dst + 1, value >> WIDTH)
        elif op == "CMP":
            self.set_code(word, self.read(src1) == self.read(src2))
        elif op == "TST":
            value = self.read(src1)
            if word["retry"]:
                self.retry = self.retry or value == 0
            else:
                self.set_code(word, value != 0)
        elif op == "CONST":
            self.write(dst, CONSTANTS[aux][1])
        elif op == "SCALAR":
            self.scalar = ((self.read(src2) << WIDTH) | self.read(src1)) & ((1 << LADDER_BITS) - 1)
        elif op == "EXEC":
            self.write(dst, self.executed & (R - 1))
            self.write(dst + 1, self.executed >> WIDTH)
            self.executed = 0
        elif op == "OUT":
            self.out = (self.read(src1), self.read(src2))
            self.ram_at_out = dict(self.ram)
        elif op == "OUTGET":
            first, second = self.out
            self.write(dst, first)
            self.write(dst + 1, second)
        elif op == "CODE":
            self.codes[aux] = True
        else:
            raise Fault(f"unknown operation {op}")


# Inputs of a run: the elements that PKA_DRAW and PKA_HASH write

def split(value, count):
    return [(value >> (WIDTH * i)) & (R - 1) for i in range(count)]


def run_inputs(prog, values):
    """RAM elements before PKA_RUN, from a dict of integers."""
    ram = {}
    for name in ("M", "RHO"):
        ram[prog.elements[name]] = values[name.lower()] & ((1 << 64) - 1)
    for name in ("L", "NONCE", "B1", "B2", "E"):
        ram[prog.elements[name]] = values.get(name.lower(), 0)
    for name in ("CD1", "CD2", "CK1", "CK2"):
        low, high = split(values.get(name.lower(), 0), 2)
        ram[prog.elements[name]] = low
        ram[prog.elements[name + "_HI"]] = high
    return ram


def run(prog, words, sign, values, deposit=None):
    engine = Engine(words, sign, run_inputs(prog, values), deposit)
    engine.run()
    return engine


# Checks against plain P-256 arithmetic and the cryptography package

def model():
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    from igp_model import p256  # noqa: E402
    return p256


def random_values(rng, sign):
    values = {"m": rng.getrandbits(64), "l": rng.getrandbits(256), "rho": rng.getrandbits(64),
              "cd1": rng.getrandbits(384)}
    values["cd2"] = values["cd1"]
    if sign:
        values.update(nonce=rng.getrandbits(256), b1=rng.getrandbits(256),
                      b2=rng.getrandbits(256), e=rng.getrandbits(256), ck1=rng.getrandbits(384))
        values["ck2"] = values["ck1"]
    return values


def expected(values, sign):
    p256 = model()
    d = values["cd1"] % (N - 1) + 1
    point = p256.affine_mul(d, p256.G)
    if not sign:
        return {"out": point, "retry": False}
    k = values["ck1"] % (N - 1) + 1
    x_r = p256.affine_mul(k, p256.G)[0]
    r = x_r % N
    e = values["e"] % N
    s = pow(k, N - 2, N) * (e + r * d) % N
    return {"out": (r, s), "retry": r == 0 or s == 0, "d": d, "k": k, "q": point}


def verify_signature(q, e_value, r, s):
    """Verify (r, s) with cryptography, on a prehashed digest whose value is e."""
    from cryptography.hazmat.primitives import hashes
    from cryptography.hazmat.primitives.asymmetric import ec, utils
    from cryptography.exceptions import InvalidSignature
    public = ec.EllipticCurvePublicNumbers(q[0], q[1], ec.SECP256R1()).public_key()
    signature = utils.encode_dss_signature(r, s)
    try:
        public.verify(signature, e_value.to_bytes(32, "big"),
                      ec.ECDSA(utils.Prehashed(hashes.SHA3_256())))
        return True
    except InvalidSignature:
        return False


def secrets_at_out(prog, engine, sign):
    """Elements other than the command's public ones that are not zero, or were never
    written, when the output register loads."""
    if engine.ram_at_out is None:
        raise Fault("the output register never loaded")
    public = PUBLIC_ALWAYS + (PUBLIC_SIGN if sign else PUBLIC_KEY)
    return [name for name, index in prog.elements.items()
            if name not in public and engine.ram_at_out.get(index) != 0]


def check_run(prog, words, sign, values, label):
    engine = run(prog, words, sign, values)
    want = expected(values, sign)
    left = secrets_at_out(prog, engine, sign)
    if left:
        raise Fault(f"{label}: elements not wiped at the output load: {left}")
    if engine.codes != [True] * len(CHECKS):
        bad = [CHECKS[i] for i, good in enumerate(engine.codes) if good is not True]
        raise Fault(f"{label}: checks not good: {bad}")
    if engine.out != want["out"]:
        raise Fault(f"{label}: output differs from the model")
    if engine.retry != want["retry"]:
        raise Fault(f"{label}: retry flag differs")
    if sign and not want["retry"] and not verify_signature(want["q"], values["e"], *engine.out):
        raise Fault(f"{label}: signature does not verify")
    return engine


def deposit_after(prog, pc_match, action):
    """Deposit hook: action(engine) after the first instruction at a given pc."""
    state = {"done": False}

    def hook(engine, pc):
        if not state["done"] and pc == pc_match:
            state["done"] = True
            action(engine)
    return hook


def check_faults(prog, words, rng):
    """Each check fails on its own from one deposit."""
    values = random_values(rng, True)
    elements = prog.elements
    texts = [word["text"] for word in prog.code]

    def after(text):
        return texts.index(text)

    def flip(name, bit=0):
        def action(engine):
            engine.ram[elements[name]] ^= 1 << bit
        return action

    def flip_mask(engine):
        engine.mask ^= 1

    def flip_scalar(engine):
        engine.scalar ^= 1 << 300

    cases = [
        ("copy of d", after("add D2 D2 ONE n"), flip("D2", 17), "CK_D"),
        ("copy of k", after("add K1 K1 ONE n"), flip("K1", 200), "CK_K"),
        ("swap mask", after("sel TY Y0 Y1 p"), flip_mask, "CK_SCALAR"),
        ("scalar register", after("scalar KP1"), flip_scalar, "CK_SCALAR"),
        ("base point", after("const GX_M GX_M"), flip("GX_M", 3), "CK_BASE"),
        ("ladder point", after("sel X0 DX SX p"), flip("X0", 5), "CK_CURVE"),
        ("s copy", after("mul S1 T3 T4 n"), flip("S1", 9), "CK_S"),
    ]
    for label, pc, action, check in cases:
        engine = Engine(words, True, run_inputs(prog, values))
        engine.hook = deposit_after(prog, pc, action)
        engine.run()
        bad = [CHECKS[i] for i, good in enumerate(engine.codes) if good is not True]
        if check not in bad:
            raise Fault(f"deposit in {label}: {check} stayed good (bad: {bad})")
        left = secrets_at_out(prog, engine, True)
        if left:
            raise Fault(f"deposit in {label}: elements not wiped at the output load: {left}")
        print(f"  deposit in {label}: {', '.join(bad)} bad")

    # Write d back after the wipe, which the wipe check must name
    first, last = prog.marks["wipe"]
    last_wipe = max(pc for pc in range(first, last + 1)
                    if not prog.code[pc]["key_only"] and not prog.code[pc]["sign_only"])
    for sign in (False, True):
        engine = Engine(words, sign, run_inputs(prog, random_values(rng, sign)))
        engine.hook = deposit_after(prog, last_wipe, flip("D1", 40))
        engine.run()
        if secrets_at_out(prog, engine, sign) != ["D1"]:
            raise Fault("a row of d written after the wipe was not found at the output load")
    print("  deposit in d after the wipe: found at the output load")


def check_retry(prog, words, rng):
    """s = 0 from e = -r d mod n, and r = 0 by a deposit, each give the retry flag."""
    values = random_values(rng, True)
    want = expected(values, True)
    values["e"] = (-want["out"][0] * want["d"]) % N
    engine = run(prog, words, True, values)
    if not engine.retry or engine.out[1] != 0:
        raise Fault("s = 0 did not give the retry flag")
    print("  s = 0: retry")
    values = random_values(rng, True)
    index = [i for i, w in enumerate(prog.code) if w["text"].startswith("add R ")][0]

    def zero_r(engine):
        engine.ram[prog.elements["R"]] = 0
    engine = Engine(words, True, run_inputs(prog, values))
    engine.hook = deposit_after(prog, index, zero_r)
    engine.run()
    if not engine.retry:
        raise Fault("r = 0 did not give the retry flag")
    print("  r = 0: retry")


# Cycle counts and report

def command_cycles(prog, words, sign):
    values = random_values(random.Random(1), sign)
    engine = run(prog, words, sign, values)
    return engine


def section_cycles(prog, engine):
    """Cycles spent in each marked section, and the whole run."""
    owner = {}
    for name, (first, last) in prog.marks.items():
        for pc in range(first, last + 1):
            owner[pc] = name
    totals = {}
    trace = engine.trace + [(None, engine.cycles, False)]
    for (pc, start, _), (_, end, _) in zip(trace, trace[1:]):
        name = owner.get(pc, "other")
        totals[name] = totals.get(name, 0) + end - start
    return totals


def report(prog, words):
    print(f"program: {len(words)} instructions of {WORD_W} bits, "
          f"{len(prog.elements)} elements (rows 0 to {4 * len(prog.elements) - 1})")
    print("elements:")
    for name, index in sorted(prog.elements.items(), key=lambda item: item[1]):
        print(f"  {index:2d} rows {4 * index:3d}-{4 * index + 3:3d}  {name}")
    print("sections (first and last instruction):")
    for name, (first, last) in prog.marks.items():
        print(f"  {first:3d}-{last:3d}  {name}")
    print("instruction cycles (fetch, loads, execute, stores):")
    for op in OPS:
        print(f"  {op:7s} {cycles_of(op)}")
    for sign, label in ((False, "ATTEST_KEY"), (True, "ATTEST_SIGN")):
        engine = command_cycles(prog, words, sign)
        print(f"{label} PKA_RUN: {engine.cycles} cycles")
        for name, count in section_cycles(prog, engine).items():
            print(f"  {name:14s} {count}")


# Table

def write_table(prog, words, path):
    pc_w = package_value("PC_W")
    if len(words) > (1 << pc_w):
        raise ValueError("program longer than the program counter")
    lines = [
        "// Public-key engine program",
        "// Generated by rtl/pka/pka_program.py; do not edit",
        "",
        "module igp_pka_rom",
        "  import igp_pka_pkg::*;",
        "(",
        "    input  logic       [PC_W-1:0] i_pc,",
        "    output pka_instr_t            o_instr",
        ");",
        "",
        "  always_comb begin",
        "    case (i_pc)",
    ]
    digits = (WORD_W + 3) // 4
    for pc, (word, value) in enumerate(zip(prog.code, words)):
        lines.append(f"      {pc_w}'d{pc}: o_instr = pka_instr_t'({WORD_W}'h{value:0{digits}x});"
                     f"  // {word['text']}")
    lines += [
        "      default: o_instr = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def package_value(name):
    """A localparam of igp_pka_pkg, which the table and the top must agree with."""
    text = open(os.path.join(HERE, "igp_pka_pkg.sv")).read()
    for line in text.splitlines():
        words = line.replace(";", " ").split()
        if "localparam" in words and name in words:
            return int(words[words.index(name) + 2].split("'")[-1].lstrip("d"), 0)
    raise ValueError(f"{name} not in igp_pka_pkg")


def check_package(prog):
    """The package's field width, element numbers and op codes match the program."""
    if package_value("INSTR_W") != WORD_W:
        raise Fault("INSTR_W differs from the program's word")
    for name in INPUT_ELEMENTS:
        if package_value("EL_" + name) != prog.elements[name]:
            raise Fault(f"EL_{name} differs from the program's element")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--write", action="store_true", help="write the program table")
    parser.add_argument("--compare", action="store_true",
                        help="fail unless the committed program table is what this script writes")
    parser.add_argument("--check", type=int, default=0, metavar="RUNS",
                        help="run each command RUNS times and the fault cases")
    parser.add_argument("--report", action="store_true", help="print elements and cycles")
    parser.add_argument("--listing", action="store_true", help="print every instruction")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    prog = build()
    words = prog.words()
    check_package(prog)
    if args.write:
        write_table(prog, words, TABLE)
        print(f"wrote {os.path.relpath(TABLE, ROOT)}: {len(words)} instructions")
    if args.compare:
        with tempfile.TemporaryDirectory() as folder:
            fresh = os.path.join(folder, os.path.basename(TABLE))
            write_table(prog, words, fresh)
            if not filecmp.cmp(fresh, TABLE, shallow=False):
                print(f"{os.path.relpath(TABLE, ROOT)} differs from the generated table, run --write")
                return 1
        print(f"{os.path.relpath(TABLE, ROOT)} matches the generated table")
    if args.report:
        report(prog, words)
    if args.listing:
        for pc, word in enumerate(prog.code):
            flags = [name for name in ("shift", "record", "loop_end", "exp_bit", "key_only",
                                       "sign_only") if word[name]]
            print(f"{pc:3d} {cycles_of(OPS[word['op']]):5d}  {word['text']}"
                  + (f"  [{' '.join(flags)}]" if flags else ""))
    if args.check:
        rng = random.Random(args.seed)
        for index in range(args.check):
            for sign, label in ((False, "ATTEST_KEY"), (True, "ATTEST_SIGN")):
                engine = check_run(prog, words, sign, random_values(rng, sign), label)
                print(f"{label} run {index}: model output, checks good, secret elements zero "
                      f"at the output load, {engine.cycles} cycles")
        print("fault deposits:")
        check_faults(prog, words, rng)
        print("retry:")
        check_retry(prog, words, rng)
        print("program checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
