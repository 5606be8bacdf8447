"""Reference model of the port: burst beats, line splitting and the address map."""

FIXED, INCR, WRAP = 0, 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
LINE = 64
LANES = 32
ADDR_LIMIT = 1 << 40

# Address map fields as (msb, lsb), per build
MAPS = {
    "large": {"subch": (6, 6), "bg": (9, 7), "col": (15, 10), "bank": (17, 16),
              "rank": (18, 18), "row": (34, 19), "zero": (39, 35)},
    "small": {"subch": None, "bg": (8, 6), "col": (14, 9), "bank": (16, 15),
              "rank": None, "row": (32, 17), "zero": (39, 33)},
}


def field(value, span):
    if span is None:
        return 0
    msb, lsb = span
    return (value >> lsb) & ((1 << (msb - lsb + 1)) - 1)


class AddressMap:
    def __init__(self, build):
        self.fields = MAPS[build]

    def decode(self, addr, hash_en):
        f = self.fields
        row = field(addr, f["row"])
        bg = field(addr, f["bg"])
        bank = field(addr, f["bank"])
        if hash_en:
            bg ^= row & 0x7
            bank ^= (row >> 3) & 0x3
        return {"subch": field(addr, f["subch"]), "rank": field(addr, f["rank"]),
                "bg": bg, "bank": bank, "row": row, "col": field(addr, f["col"])}

    def decerr(self, addr, capacity_mb):
        if addr >= ADDR_LIMIT:
            return True
        return field(addr, self.fields["zero"]) != 0 or (addr >> 20) >= capacity_mb


def beat_addresses(addr, beats, size, burst):
    """Byte address of every beat, as AXI4 defines it."""
    nbytes = 1 << size
    if burst == FIXED:
        return [addr] * beats
    aligned = addr & ~(nbytes - 1)
    if burst == INCR:
        return [addr] + [aligned + k * nbytes for k in range(1, beats)]
    container = beats * nbytes
    base = addr & ~(container - 1)
    return [base + ((aligned - base) + k * nbytes) % container for k in range(beats)]


def beat_bytes(addr, size):
    """Byte addresses a beat may write: from its address to the end of its size container."""
    nbytes = 1 << size
    end = (addr & ~(nbytes - 1)) + nbytes
    return range(addr, end)


def read_segments(addr, beats, size, burst):
    """Line accesses of a read burst.

    A new access starts on every FIXED beat, whenever the beat's line differs from the previous
    beat's line, and where a WRAP burst wraps inside one line, so the beats of one access always
    climb inside their line.
    """
    segments = []
    previous = None
    for beat in beat_addresses(addr, beats, size, burst):
        new = (previous is None or burst == FIXED or beat // LINE != previous // LINE
               or beat < previous)
        if new:
            segments.append({"addr": beat, "offset": beat % LINE, "beats": 1})
        else:
            segments[-1]["beats"] += 1
        previous = beat
    for index, segment in enumerate(segments):
        segment["last"] = index == len(segments) - 1
    return segments


def write_lines(addr, size, burst, w_beats):
    """Staged lines of a write burst: a new line on every FIXED beat and on every line change.

    A WRAP burst that comes back to its first line merges those beats into that line, which
    then follows the burst's other lines.
    """
    lines = []
    previous = None
    rejoined = False
    addresses = beat_addresses(addr, len(w_beats), size, burst)
    for beat, (data, strb) in zip(addresses, w_beats):
        if burst == WRAP and len(lines) > 1 and beat // LINE == lines[0]["line"]:
            if not rejoined:
                lines.append(lines.pop(0))
                rejoined = True
        elif previous is None or burst == FIXED or beat // LINE != previous // LINE:
            lines.append({"line": beat // LINE, "mask": 0, "data": {}})
        line = lines[-1]
        for byte in beat_bytes(beat, size):
            lane = byte % LANES
            if (strb >> lane) & 1:
                line["mask"] |= 1 << (byte % LINE)
                line["data"][byte % LINE] = (data >> (8 * lane)) & 0xFF
        previous = beat
    return lines
