# Helper record layout

VERSION = 0x01
CODE = 0x1
SOURCE_SRAM = 0x0
SOURCE_RO = 0x1
CODE_ID = (SOURCE_SRAM << 4) | CODE
WORDS = 536
ROWS = WORDS // 2
TAG_FIRST = 4
TAG_BYTES = 28
SYMBOLS = 44
SYMBOL_BITS = 128
SYMBOL_ROW0 = 4
ROWS_PER_SYMBOL = 6
CLASS_ROWS = 4
CLASSES_PER_ROW = 32


def header(source=SOURCE_SRAM):
    """Header word: version, code and source byte, record length."""
    return (WORDS << 16) | (((source << 4) | CODE) << 8) | VERSION


HEADER = header(SOURCE_SRAM)
HEADER_RO = header(SOURCE_RO)


def source_of(header_word):
    """Return the source named by a header word, or None if it is not a valid header."""
    for source in (SOURCE_SRAM, SOURCE_RO):
        if header_word == header(source):
            return source
    return None


def words_to_bytes(words):
    return b"".join(int(w).to_bytes(4, "little") for w in words)


def bytes_to_words(data):
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def _split_rows(rows):
    words = []
    for row in rows:
        words.append(row & 0xFFFFFFFF)
        words.append(row >> 32)
    return words


def build(offsets, classes, tag=bytes(TAG_BYTES), source=SOURCE_SRAM):
    """Return the 536 record words from 5632 offset bits, 5632 classes and the tag."""
    rows = [0] * ROWS

    # Write header and tag into rows 0 to 3
    head = bytearray(32)
    head[0:4] = header(source).to_bytes(4, "little")
    head[TAG_FIRST:TAG_FIRST + TAG_BYTES] = bytes(tag)
    for row in range(4):
        rows[row] = int.from_bytes(head[8 * row:8 * row + 8], "little")

    # Pack offset and class rows of every symbol
    for j in range(SYMBOLS):
        base = SYMBOL_ROW0 + ROWS_PER_SYMBOL * j
        bits = offsets[SYMBOL_BITS * j:SYMBOL_BITS * (j + 1)]
        rows[base] = sum(bit << b for b, bit in enumerate(bits[:64]))
        rows[base + 1] = sum(bit << b for b, bit in enumerate(bits[64:]))
        for q in range(CLASS_ROWS):
            first = SYMBOL_BITS * j + CLASSES_PER_ROW * q
            group = classes[first:first + CLASSES_PER_ROW]
            rows[base + 2 + q] = sum(c << (2 * i) for i, c in enumerate(group))
    return _split_rows(rows)


def with_tag(words, tag):
    """Return a copy of the record with its tag bytes replaced."""
    data = bytearray(words_to_bytes(words))
    data[TAG_FIRST:TAG_FIRST + TAG_BYTES] = bytes(tag)
    return bytes_to_words(data)


def parse(words):
    """Return dict(header, tag, offsets, classes) of a 536-word record."""
    if len(words) != WORDS:
        raise ValueError(f"record has {len(words)} words, expected {WORDS}")
    rows = [words[2 * i] | (words[2 * i + 1] << 32) for i in range(ROWS)]
    data = words_to_bytes(words)

    offsets = []
    classes = []
    for j in range(SYMBOLS):
        base = SYMBOL_ROW0 + ROWS_PER_SYMBOL * j
        for half in range(2):
            offsets.extend((rows[base + half] >> b) & 1 for b in range(64))
        for q in range(CLASS_ROWS):
            classes.extend((rows[base + 2 + q] >> (2 * i)) & 3 for i in range(CLASSES_PER_ROW))
    return {
        "header": words[0],
        "tag": data[TAG_FIRST:TAG_FIRST + TAG_BYTES],
        "offsets": offsets,
        "classes": classes,
    }
