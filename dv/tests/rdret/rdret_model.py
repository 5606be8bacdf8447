"""AXI4 read-beat model and line-segment split for the read-return tests.

Beat addresses follow the AXI4 burst rules (INCR, WRAP, FIXED). A burst is split
into line segments the way the port splits it: a segment is the run of beats
that stay in one line while their addresses climb, and a FIXED burst is one
segment per beat.
"""

from dataclasses import dataclass, field

FIXED, INCR, WRAP = 0, 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
LINE_BYTES = 64
BUS_BYTES = 32


def beat_addresses(addr, length, size, burst):
    """Byte address of every beat of a burst (AXI4 A3.4.1)."""
    step = 1 << size
    aligned = addr & ~(step - 1)
    if burst == FIXED:
        return [addr] * length
    if burst == INCR:
        return [addr] + [aligned + i * step for i in range(1, length)]
    total = step * length
    lower = addr & ~(total - 1)
    return [lower + ((addr - lower + i * step) % total) for i in range(length)]


def beat_lanes(addr, size):
    """Byte lanes of the 32-byte data bus that a beat carries."""
    step = 1 << size
    aligned = addr & ~(step - 1)
    first = addr % BUS_BYTES
    end = (aligned % BUS_BYTES) + step
    return list(range(first, end))


@dataclass
class Segment:
    line: int
    offset: int
    size: int
    beats: int
    last: bool
    addrs: list = field(default_factory=list)


def split(addr, length, size, burst):
    """Line segments of a burst, in beat order."""
    addrs = beat_addresses(addr, length, size, burst)
    segments = []
    for i, a in enumerate(addrs):
        start = (
            i == 0
            or burst == FIXED
            or a // LINE_BYTES != addrs[i - 1] // LINE_BYTES
            or a <= addrs[i - 1]
        )
        if start:
            segments.append(Segment(a // LINE_BYTES, a % LINE_BYTES, size, 0, False))
        segments[-1].beats += 1
        segments[-1].addrs.append(a)
    segments[-1].last = True
    return segments


def mem_byte(address):
    """Memory contents: a fixed hash of the byte address."""
    x = (address * 2654435761 + 0x9E3779B9) & 0xFFFFFFFF
    return (x >> 11) & 0xFF


def line_data(line):
    """The 64-byte line as a little-endian integer."""
    base = line * LINE_BYTES
    return int.from_bytes(bytes(mem_byte(base + i) for i in range(LINE_BYTES)), "little")


@dataclass
class Beat:
    rid: int
    addr: int
    size: int
    resp: int
    last: bool
    line_end: bool


def expected_beats(rid, segment, resp):
    """R beats of one segment."""
    beats = []
    for i, a in enumerate(segment.addrs):
        end = i == len(segment.addrs) - 1
        beats.append(Beat(rid, a, segment.size, resp, end and segment.last, end))
    return beats


def beat_matches(beat, rdata):
    """Compare the bytes a beat carries against memory."""
    base = beat.addr & ~(BUS_BYTES - 1)
    for lane in beat_lanes(beat.addr, beat.size):
        got = (rdata >> (8 * lane)) & 0xFF
        if got != mem_byte(base + lane):
            return False, lane, got, mem_byte(base + lane)
    return True, None, None, None
