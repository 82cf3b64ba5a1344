# Helper record build and parse

import random

from igp_model import record


def random_fields(seed):
    rng = random.Random(seed)
    offsets = [rng.randrange(2) for _ in range(3008)]
    classes = [rng.randrange(4) for _ in range(3008)]
    tag = bytes(rng.randrange(256) for _ in range(28))
    return offsets, classes, tag


def test_round_trip():
    for seed in range(5):
        offsets, classes, tag = random_fields(seed)
        words = record.build(offsets, classes, tag)
        assert len(words) == 296
        assert all(0 <= w < 1 << 32 for w in words)
        fields = record.parse(words)
        assert fields == {"header": 0x01280201, "tag": tag, "offsets": offsets,
                          "classes": classes, "pad": [0, 0, 0]}


def test_headers():
    assert record.HEADER == 0x01280201
    assert record.HEADER_RO == 0x01281201
    assert record.source_of(record.HEADER_RO) == record.SOURCE_RO
    assert record.source_of(0x02180101) is None


def test_layout():
    offsets, classes, tag = random_fields(9)
    words = record.build(offsets, classes, tag)
    data = record.words_to_bytes(words)
    assert data[:4] == bytes([0x01, 0x02, 0x28, 0x01])
    assert data[4:32] == tag
    assert len(data) == 1184

    # Row 4 + 3b holds offset bits 64b to 64b + 63, word 2i is the low half
    for b in (0, 17, 46):
        row = 4 + 3 * b
        value = words[2 * row] | (words[2 * row + 1] << 32)
        assert value == sum(offsets[64 * b + k] << k for k in range(64))
        assert data[8 * row:8 * row + 8] == value.to_bytes(8, "little")

    # Row 5 + 3b + q bits 2i+1:2i hold the class of bit 64b + 32q + i
    for b, q, i in ((0, 0, 0), (17, 1, 21), (46, 1, 31)):
        row = 5 + 3 * b + q
        value = words[2 * row] | (words[2 * row + 1] << 32)
        assert (value >> (2 * i)) & 3 == classes[64 * b + 32 * q + i]

    # Rows 145 to 147 are zero pad, bytes 1,160 to 1,183
    assert record.PAD_ROWS == (145, 146, 147)
    assert data[1160:] == bytes(24)


def test_with_tag():
    offsets, classes, tag = random_fields(3)
    words = record.build(offsets, classes)
    assert record.words_to_bytes(words)[4:32] == bytes(28)
    assert record.with_tag(words, tag) == record.build(offsets, classes, tag)


def test_bursts():
    # 296 words are 18 INCR16 bursts and one INCR8 burst
    assert record.WORDS == 18 * 16 + 8
