"""Hsiao (72,64) model of the line code, written from the ECC section of the specification."""

from itertools import combinations

CODEWORDS = 8
DATA_BITS = 64
CHECK_BITS = 8
LANE_BYTES = 16
CLEAN, CORRECTED, UNCORRECTABLE = 0, 1, 2


def _weight_values(weight):
    return [v for v in range(1 << CHECK_BITS) if bin(v).count("1") == weight]


# 56 weight-3 columns, then the eight lowest weight-5 columns
DATA_COLUMNS = _weight_values(3) + _weight_values(5)[:8]
CHECK_COLUMNS = [1 << j for j in range(CHECK_BITS)]
assert len(DATA_COLUMNS) == DATA_BITS
assert DATA_COLUMNS[:5] == [0x07, 0x0B, 0x0D, 0x0E, 0x13]
assert DATA_COLUMNS[56:] == [0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E, 0x4F, 0x57]


def check_bits(data):
    """Check byte of one 64-bit codeword."""
    check = 0
    for i, column in enumerate(DATA_COLUMNS):
        if (data >> i) & 1:
            check ^= column
    return check


def codeword(line, k):
    return (line >> (DATA_BITS * k)) & ((1 << DATA_BITS) - 1)


def encode(line):
    """ECC lanes of a 512-bit line: check byte of codeword k in lane byte 2k, odd bytes zero."""
    lanes = 0
    for k in range(CODEWORDS):
        lanes |= check_bits(codeword(line, k)) << (16 * k)
    return lanes


def decode(line, lanes):
    """Return (corrected line, status, 64-bit syndrome) of a received line."""
    out = line
    status = CLEAN
    syndrome_all = 0
    for k in range(CODEWORDS):
        received = (lanes >> (16 * k)) & 0xFF
        syndrome = received ^ check_bits(codeword(line, k))
        syndrome_all |= syndrome << (8 * k)
        if syndrome == 0:
            word = CLEAN
        elif syndrome in DATA_COLUMNS:
            out ^= 1 << (DATA_BITS * k + DATA_COLUMNS.index(syndrome))
            word = CORRECTED
        elif syndrome in CHECK_COLUMNS:
            word = CORRECTED
        else:
            word = UNCORRECTABLE
        status = max(status, word)
    return out, status, syndrome_all


def flip(line, lanes, k, position):
    """Flip codeword bit `position` (0..63 data, 64..71 check) of codeword k."""
    if position < DATA_BITS:
        return line ^ (1 << (DATA_BITS * k + position)), lanes
    return line, lanes ^ (1 << (16 * k + position - DATA_BITS))


def codeword_positions():
    return range(DATA_BITS + CHECK_BITS)


def position_pairs():
    return list(combinations(codeword_positions(), 2))
