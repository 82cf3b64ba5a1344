# Enroll, reconstruct and derive at transaction level

import hmac

from . import gc, hashing, record, rm, ro
from .health import HW_MAX, HW_MIN, STUCK_MAX, health

STATUS = {
    "OK": 0x00,
    "ERR_POWER": 0x01,
    "ERR_HEALTH": 0x02,
    "ERR_BUS": 0x03,
    "ERR_HEADER": 0x04,
    "ERR_DECODE": 0x05,
    "ERR_TAG": 0x06,
    "ERR_NO_ROOT": 0x07,
    "ERR_SLOT_LOCKED": 0x08,
    "ERR_PARENT": 0x09,
    "ERR_LOCKED": 0x0A,
    "ERR_FAULT": 0x0B,
}
STATUS_NAME = {code: name for name, code in STATUS.items()}

READOUTS = 16
CODE = gc.CODE
FIELD = CODE.field
N = CODE.n
K = CODE.k1
K2 = CODE.k2
NSYM = CODE.nsym
BLOCK_BITS = CODE.block_bits
SYMBOL_BITS = BLOCK_BITS
PUF_WORDS = CODE.bits // 32
RESPONSE_BITS = CODE.bits
MSG_WORDS = CODE.message_words
SEED_WORDS = 2
KS_SEED_WORDS = 6
DRAW_WORDS = MSG_WORDS + SEED_WORDS + KS_SEED_WORDS
ENROLL_WORDS = DRAW_WORDS + PUF_WORDS
WEIGHTS = rm.WEIGHTS
HEALTH_DEFAULTS = {"hw_min": HW_MIN, "hw_max": HW_MAX, "stuck_max": STUCK_MAX}
RO_DEFAULTS = ro.DEFAULTS


class EntropySource:
    """Hand out entropy words in order and count them."""

    def __init__(self, words):
        self.words = list(words)
        self.used = 0

    def draw(self, count):
        if self.used + count > len(self.words):
            raise ValueError("entropy words exhausted")
        out = self.words[self.used:self.used + count]
        self.used += count
        return out


def reliability_class(count):
    d = abs(count - READOUTS // 2)
    if d <= 1:
        return 0
    if d <= 3:
        return 1
    if d <= 6:
        return 2
    return 3


def words_to_bits(words):
    return [(w >> b) & 1 for w in words for b in range(32)]


def bits_to_bytes(bits):
    return bytes(sum(bits[8 * i + b] << b for b in range(8)) for i in range(len(bits) // 8))


def encode(words):
    """Return the block symbols (a_b << 1) | s_b of the codeword of nine message words."""
    return CODE.encode(words)


def rm_bits(symbols):
    """Concatenate the RM(1,6) words of all blocks."""
    return CODE.to_bits(symbols)


def _result(status, entropy, **fields):
    fields.update(status=status, code=STATUS[status], entropy_used=entropy.used)
    return fields


def enroll(readouts16, entropy_words, health_limits=HEALTH_DEFAULTS):
    """Enroll from 16 readouts. Returns the record, keys and intermediate values."""
    entropy = EntropySource(entropy_words)

    # Draw the codeword message, the share mask seed and the keystream seed
    msg_words = entropy.draw(MSG_WORDS)
    entropy.draw(SEED_WORDS)
    entropy.draw(KS_SEED_WORDS)

    # Test every readout before it is counted
    for readout in readouts16:
        if not health(readout, **health_limits)[0]:
            return _result("ERR_HEALTH", entropy)

    # Count ones per bit
    counts = [0] * RESPONSE_BITS
    for readout in readouts16:
        for i, bit in enumerate(words_to_bits(readout)):
            counts[i] += bit

    # Take the majority, drawing one tie word per PUF word
    response = []
    for w in range(PUF_WORDS):
        tie = entropy.draw(1)[0]
        for b in range(32):
            n = counts[32 * w + b]
            response.append(1 if n > 8 else 0 if n < 8 else (tie >> b) & 1)
    classes = [reliability_class(n) for n in counts]

    return _result("OK", entropy, counts=counts,
                   **_bind(response, classes, msg_words, record.SOURCE_SRAM))


def _bind(response, classes, msg_words, source):
    """Offsets, keys, record and tag of an enrolled response."""

    # Bind the random codeword to the response
    codeword = encode(msg_words)
    offsets = [r ^ c for r, c in zip(response, rm_bits(codeword))]

    # Key, digest and tag
    response_bytes = bits_to_bytes(response)
    k_root, k_tag = hashing.kdf(response_bytes)
    words = record.build(offsets, classes, source=source)
    digest = hashing.digest(record.words_to_bytes(words))
    tag = hashing.tag(k_tag, digest)
    words = record.with_tag(words, tag)

    return dict(
        record=words, response=response_bytes, classes=classes,
        codeword=codeword, message=msg_words, k_root=k_root, k_tag=k_tag,
        digest=digest, tag=tag,
    )


def enroll_ro(counts, entropy_words, health_limits=HEALTH_DEFAULTS, config=RO_DEFAULTS):
    """Enroll from an RO readout, counts[94][16][64] in measurement order."""
    entropy = EntropySource(entropy_words)

    # Draw the codeword message, the share mask seed and the keystream seed
    msg_words = entropy.draw(MSG_WORDS)
    entropy.draw(SEED_WORDS)
    entropy.draw(KS_SEED_WORDS)

    # Draw one tie word per group, whatever its data, then test the readout
    ties = [entropy.draw(1)[0] for _ in range(PUF_WORDS)]
    front = ro.enroll_front_end(counts, ties, config, health_limits)
    detail = {key: front[key] for key in ("words", "sums", "window", "ones", "stuck", "class0")}
    if not front["passed"]:
        return _result("ERR_HEALTH", entropy, **detail)

    response = words_to_bits(front["words"])
    bound = _bind(response, front["classes"], msg_words, record.SOURCE_RO)
    return _result("OK", entropy, **detail, **bound)


def reconstruct(readout, record_words, entropy_words, health_limits=HEALTH_DEFAULTS):
    """Reconstruct the root key from one readout and the record."""
    entropy = EntropySource(entropy_words)
    mask = _draw_mask(entropy)

    # Check the readout, then the header
    if not health(readout, **health_limits)[0]:
        return _result("ERR_HEALTH", entropy, k_root=None, mask=mask)
    return _decode(readout, record_words, entropy, mask, record.HEADER)


def reconstruct_ro(counts, record_words, entropy_words, health_limits=HEALTH_DEFAULTS,
                   config=RO_DEFAULTS):
    """Reconstruct the root key from an RO readout, counts[94][64], and the record."""
    entropy = EntropySource(entropy_words)
    mask = _draw_mask(entropy)

    # Check the readout, then the header
    front = ro.reconstruct_front_end(counts, config, health_limits)
    detail = {key: front[key] for key in ("words", "window", "ones", "stuck")}
    if not front["passed"]:
        return _result("ERR_HEALTH", entropy, k_root=None, mask=mask, **detail)
    result = _decode(front["words"], record_words, entropy, mask, record.HEADER_RO)
    result.update(detail)
    return result


def _draw_mask(entropy):
    """Draw the mask codeword message, the share mask seed and the keystream seed."""
    mask_words = entropy.draw(MSG_WORDS)
    entropy.draw(SEED_WORDS)
    entropy.draw(KS_SEED_WORDS)
    return encode(mask_words)


def _decode(readout, record_words, entropy, mask, header):
    """Header check, soft decoding, GMD trials and tag check of a tested readout."""
    if record_words[0] != header:
        return _result("ERR_HEADER", entropy, k_root=None, mask=mask)
    fields = record.parse(record_words)

    # Decode both levels of y = r' ^ h ^ RM(c_m)
    noisy = words_to_bits(readout)
    masked = [r ^ h ^ m for r, h, m in zip(noisy, fields["offsets"], rm_bits(mask))]
    detail = CODE.decode(masked, fields["classes"], WEIGHTS)
    level2 = detail["level2"]
    common = dict(decode=detail, blocks=detail["blocks"], level1=detail["level1"],
                  level2=level2, correlations=detail["correlations"], mask=mask,
                  masked=masked, trial=detail["level1"]["chosen"],
                  trial1=detail["level1"]["chosen"],
                  trial2=None if level2 is None else level2["chosen"])
    if detail["decoded"] is None:
        return _result("ERR_DECODE", entropy, k_root=None, **common)

    # Rebuild the response and check the tag
    codeword = [d ^ m for d, m in zip(detail["decoded"], mask)]
    response = [h ^ c for h, c in zip(fields["offsets"], rm_bits(codeword))]
    response_bytes = bits_to_bytes(response)
    k_root, k_tag = hashing.kdf(response_bytes)
    digest = hashing.digest(record.words_to_bytes(record_words))
    tag = hashing.tag(k_tag, digest)
    common.update(codeword=codeword, response=response_bytes, digest=digest, tag=tag)
    if not hmac.compare_digest(tag, fields["tag"]):
        return _result("ERR_TAG", entropy, k_root=None, **common)
    return _result("OK", entropy, k_root=k_root, **common)


def label_bytes(label_words):
    """Label byte i is byte i mod 4 of label word i div 4."""
    return b"".join((int(w) & 0xFFFFFFFF).to_bytes(4, "little") for w in label_words)


def derive(parent_key, label_words, policy, slot):
    return hashing.derive(parent_key, label_bytes(label_words), policy, slot)

