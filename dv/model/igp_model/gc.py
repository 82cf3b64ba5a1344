# Generalized concatenated code: RS level 1, binary level 2, RM(1,m) inner code

from . import bch, gmd, rm, rs
from .gf import GF

WORD_BITS = 32


class Code:
    """RM(1,m) blocks carrying an RS(n, n - nsym) word over GF(2^m) and its binary subcode."""

    def __init__(self, m=6, poly=0x43, n=47, nsym=8, trials=5, erase_step=2):
        self.m = m
        self.field = GF(m, poly)
        self.n = n
        self.nsym = nsym
        self.k1 = n - nsym
        self.generator2 = bch.generator(self.field, nsym)
        self.k2 = n - (len(self.generator2) - 1)
        self.trials = trials
        self.erase_step = erase_step
        self.block_bits = 1 << m
        self.bits = n * self.block_bits
        self.message_bits = m * self.k1 + self.k2
        self.message_words = -(-self.message_bits // WORD_BITS)

    # Message and encoders

    def split_message(self, words):
        """Return (level-1 symbols, level-2 bits) from the message words.

        Message bit i is bit i mod 32 of word i div 32. Symbol j is bits mj to
        mj + m - 1, bit mj in its least significant position, and level-2 bit j is
        bit m k1 + j. The bits after the last level-2 bit are not used.
        """
        if len(words) != self.message_words:
            raise ValueError(f"{len(words)} message words, expected {self.message_words}")
        value = sum((int(w) & 0xFFFFFFFF) << (WORD_BITS * i) for i, w in enumerate(words))
        mask = (1 << self.m) - 1
        symbols = [(value >> (self.m * j)) & mask for j in range(self.k1)]
        first = self.m * self.k1
        bits = [(value >> (first + j)) & 1 for j in range(self.k2)]
        return symbols, bits

    def encode_levels(self, symbols, bits):
        """Return the level-1 word a and the level-2 word s."""
        a = rs.encode(symbols, self.field, self.nsym)
        s = bch.encode(bits, self.field, self.nsym)
        return a, s

    def encode(self, words):
        """Return the block symbols (a_b << 1) | s_b of the codeword of the message words."""
        return pack(*self.encode_levels(*self.split_message(words)))

    def to_bits(self, symbols):
        """Concatenate the RM(1,m) words of every block."""
        bits = []
        for symbol in symbols:
            bits.extend(rm.encode(symbol, self.m))
        return bits

    # Multistage decoder

    def block(self, bits, b):
        return bits[self.block_bits * b:self.block_bits * (b + 1)]

    def decode(self, y_bits, classes, weights=rm.WEIGHTS):
        """Decode level 1 and then level 2 of a masked word y with its classes."""
        result = {"status": "ERR_DECODE", "decoded": None, "level2": None,
                  "correlations": None, "received2": None}

        # Level-1 pass: index and margin of every block
        blocks = [rm.decode(self.block(y_bits, b), self.block(classes, b), self.m, weights)[:2]
                  for b in range(self.n)]
        result["blocks"] = blocks
        level1 = gmd.decode([u for u, _ in blocks], [margin for _, margin in blocks],
                            self.field, self.nsym, self.trials, self.erase_step)
        result["level1"] = level1
        if level1["decoded"] is None:
            return result
        a = level1["decoded"]

        # Level-2 pass: correlation at the corrected level-1 symbol
        correlations = [rm.correlate(self.block(y_bits, b), self.block(classes, b), a[b],
                                     self.m, weights) for b in range(self.n)]
        received = [rm.sign_bit(v) for v in correlations]
        level2 = gmd.decode(received, [abs(v) for v in correlations], self.field, self.nsym,
                            self.trials, self.erase_step, binary=True)
        result.update(correlations=correlations, received2=received, level2=level2)
        if level2["decoded"] is None:
            return result

        result.update(status="OK", decoded=pack(a, level2["decoded"]))
        return result


def pack(a, s):
    return [(x << 1) | y for x, y in zip(a, s)]


def unpack(symbols):
    """Return (a, s) of block symbols."""
    return [x >> 1 for x in symbols], [x & 1 for x in symbols]


CODE = Code()
