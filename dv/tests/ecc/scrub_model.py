"""Patrol-scrub walk as the specification states it: line order, decode and pass end."""

from dataclasses import dataclass

LINE_BYTES = 64
MIB = 1 << 20


@dataclass
class Build:
    subchannels: int
    ranks: int
    write_queue: int

    @property
    def outstanding_max(self):
        return self.write_queue // 4


LARGE = Build(subchannels=2, ranks=2, write_queue=32)
SMALL = Build(subchannels=1, ranks=1, write_queue=16)


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def line_address(build, subchannel, line):
    """Byte address of line `line` of a subchannel."""
    return (line * build.subchannels + subchannel) * LINE_BYTES


def decode(build, address, hash_en):
    """{rank, bg, bank, row, col} as sent to the DRAM, packed as the request carries it."""
    low = 7 if build.subchannels == 2 else 6
    bg = field(address, low, 3)
    col = field(address, low + 3, 6)
    bank = field(address, low + 9, 2)
    rank = field(address, low + 11, 1) if build.ranks == 2 else 0
    row = field(address, low + 11 + (build.ranks == 2), 16)
    if hash_en:
        bg ^= row & 7
        bank ^= (row >> 3) & 3
    return (rank << 27) | (bg << 24) | (bank << 22) | (row << 6) | col


def lines_below(build, capacity_mb):
    return capacity_mb * MIB // LINE_BYTES // build.subchannels
