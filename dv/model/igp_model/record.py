# Helper record layout

VERSION = 0x01
CODE = 0x2
SOURCE_SRAM = 0x0
SOURCE_RO = 0x1
CODE_ID = (SOURCE_SRAM << 4) | CODE
WORDS = 296
ROWS = WORDS // 2
TAG_FIRST = 4
TAG_BYTES = 28
BLOCKS = 47
BLOCK_BITS = 64
BLOCK_ROW0 = 4
ROWS_PER_BLOCK = 3
CLASSES_PER_ROW = 32
PAD_ROW0 = BLOCK_ROW0 + ROWS_PER_BLOCK * BLOCKS
PAD_ROWS = tuple(range(PAD_ROW0, ROWS))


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


def offset_row(block):
    return BLOCK_ROW0 + ROWS_PER_BLOCK * block


def class_row(block, half):
    """Row of the classes of PUF word 2 block + half."""
    return offset_row(block) + 1 + half


def words_to_bytes(words):
    return b"".join(int(w).to_bytes(4, "little") for w in words)


def bytes_to_words(data):
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def words_to_rows(words):
    return [words[2 * i] | (words[2 * i + 1] << 32) for i in range(len(words) // 2)]


def rows_to_words(rows):
    words = []
    for row in rows:
        words.append(row & 0xFFFFFFFF)
        words.append(row >> 32)
    return words


def build(offsets, classes, tag=bytes(TAG_BYTES), source=SOURCE_SRAM):
    """Return the 296 record words from 3008 offset bits, 3008 classes and the tag."""
    rows = [0] * ROWS

    # Header and tag in rows 0 to 3
    head = bytearray(32)
    head[0:4] = header(source).to_bytes(4, "little")
    head[TAG_FIRST:TAG_FIRST + TAG_BYTES] = bytes(tag)
    for row in range(4):
        rows[row] = int.from_bytes(head[8 * row:8 * row + 8], "little")

    # Offset row and two class rows of every block, pad rows stay zero
    for b in range(BLOCKS):
        first = BLOCK_BITS * b
        rows[offset_row(b)] = sum(bit << k for k, bit in enumerate(offsets[first:first + 64]))
        for half in range(2):
            start = first + CLASSES_PER_ROW * half
            group = classes[start:start + CLASSES_PER_ROW]
            rows[class_row(b, half)] = sum(c << (2 * i) for i, c in enumerate(group))
    return rows_to_words(rows)


def with_tag(words, tag):
    """Return a copy of the record with its tag bytes replaced."""
    data = bytearray(words_to_bytes(words))
    data[TAG_FIRST:TAG_FIRST + TAG_BYTES] = bytes(tag)
    return bytes_to_words(data)


def parse(words):
    """Return dict(header, tag, offsets, classes, pad) of a 296-word record."""
    if len(words) != WORDS:
        raise ValueError(f"record has {len(words)} words, expected {WORDS}")
    rows = words_to_rows(words)
    data = words_to_bytes(words)

    offsets = []
    classes = []
    for b in range(BLOCKS):
        offsets.extend((rows[offset_row(b)] >> k) & 1 for k in range(BLOCK_BITS))
        for half in range(2):
            row = rows[class_row(b, half)]
            classes.extend((row >> (2 * i)) & 3 for i in range(CLASSES_PER_ROW))
    return {
        "header": words[0],
        "tag": data[TAG_FIRST:TAG_FIRST + TAG_BYTES],
        "offsets": offsets,
        "classes": classes,
        "pad": [rows[row] for row in PAD_ROWS],
    }
