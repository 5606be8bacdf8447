"""Same-line memory order as the specification states it, and a DRAM that runs commands in order."""

import random

LINE_BYTES = 64
LINE_MASK = (1 << (8 * LINE_BYTES)) - 1
FULL_STROBE = (1 << LINE_BYTES) - 1

READ, FULL, PARTIAL, SCRUB = "read", "full", "partial", "scrub"
CLEAN, CORRECTED, UNCORRECTABLE = 0, 1, 2


def initial_line(line):
    """Memory contents before any write, the same for every model."""
    return random.Random(line * 7919 + 13).getrandbits(8 * LINE_BYTES)


def strobe_to_bits(strobe):
    bits = 0
    for byte in range(LINE_BYTES):
        if strobe >> byte & 1:
            bits |= 0xFF << (8 * byte)
    return bits


def merge_bytes(old, new, strobe):
    bits = strobe_to_bits(strobe)
    return (old & ~bits & LINE_MASK) | (new & bits)


class Op:
    """One admitted line access."""

    def __init__(self, seq, kind, line, port=0, data=0, strobe=0):
        self.seq = seq
        self.kind = kind
        self.line = line
        self.port = port
        self.data = data
        self.strobe = strobe
        self.dropped = None if kind in (PARTIAL, SCRUB) else False
        self.complete = False
        self.started = False

    def __repr__(self):
        return f"Op({self.seq}, {self.kind}, line={self.line:#x})"


class LineOrderModel:
    """Admission order is memory order on every line.

    A read sees the latest write admitted before it, a partial write is its
    bytes over the line as it stood at that point, and a partial write whose
    read was uncorrectable changes nothing. A scrub never changes the data.
    """

    def __init__(self):
        self.ops = []
        self.by_line = {}

    def admit(self, kind, line, port=0, data=0, strobe=0):
        op = Op(len(self.ops), kind, line, port, data, strobe)
        self.ops.append(op)
        self.by_line.setdefault(line, []).append(op)
        return op

    def earlier(self, op):
        return [o for o in self.by_line[op.line] if o.seq < op.seq]

    def state_before(self, op):
        """Line contents every access admitted before `op` leaves behind."""
        value = initial_line(op.line)
        for o in self.earlier(op):
            if o.kind == FULL:
                value = o.data
            elif o.kind == PARTIAL:
                if o.dropped is None:
                    raise AssertionError(f"{op} needs the outcome of {o}, which has not been decided")
                if not o.dropped:
                    value = merge_bytes(value, o.data, o.strobe)
        return value

    def write_line(self, op):
        """Line a write puts on the bus."""
        if op.kind == FULL:
            return op.data
        if op.kind == PARTIAL:
            return merge_bytes(self.state_before(op), op.data, op.strobe)
        return self.state_before(op)

    def blocked(self, op):
        """An access waits while an access admitted before it on its line is unfinished."""
        return any(not o.complete for o in self.earlier(op))

    def waits_on_read(self, op):
        """A write waits on a read, directly or through its chain."""
        return any(not o.complete and o.kind == READ for o in self.earlier(op))

    def start(self, op):
        """First column command of `op`; every earlier access of the line must be finished."""
        late = [o for o in self.earlier(op) if not o.complete]
        if late:
            raise AssertionError(f"{op} issued before {late}")
        op.started = True

    def finish(self, op, dropped=False):
        if op.complete:
            raise AssertionError(f"{op} finished twice")
        if op.dropped is None:
            op.dropped = dropped
        op.complete = True


class Dram:
    """Column commands take effect in issue order; a WR's line arrives later."""

    def __init__(self):
        self.memory = {}
        self.pending = []

    def read_command(self, line, done):
        self.pending.append(["RD", line, done])
        self.run()

    def write_command(self, line):
        entry = ["WR", line, None]
        self.pending.append(entry)
        return entry

    def write_data(self, entry, data):
        entry[2] = data
        self.run()

    def run(self):
        while self.pending:
            kind, line, arg = self.pending[0]
            if kind == "WR":
                if arg is None:
                    return
                self.memory[line] = arg
            else:
                arg(self.memory.get(line, initial_line(line)))
            self.pending.pop(0)
