"""Transaction model of vetiver-dmc: address map, memory image, per-ID order and responses."""

from collections import Counter, deque
from dataclasses import dataclass
from enum import IntEnum

LINE_BYTES = 64
BEAT_BYTES = 32
FULL_LINE = (1 << LINE_BYTES) - 1


class Resp(IntEnum):
    OKAY = 0
    EXOKAY = 1
    SLVERR = 2
    DECERR = 3


class BurstType(IntEnum):
    FIXED = 0
    INCR = 1
    WRAP = 2


class ModelError(AssertionError):
    """A response that the specification does not allow."""


@dataclass(frozen=True)
class Build:
    """Size parameters of one build, as in the specification's build table."""

    name: str
    ports: int
    subchannels: int
    ranks: int
    rq_depth: int
    wq_depth: int
    reorder_lines: int
    capacity_mb: int
    watermark_high: int
    watermark_low: int

    @property
    def build_register(self):
        return (self.ports | self.subchannels << 4 | self.ranks << 6 | self.rq_depth << 8
                | self.wq_depth << 16 | self.reorder_lines << 24)

    @property
    def qcap_reset(self):
        return self.rq_depth | self.wq_depth << 8


BUILDS = {
    "large": Build("large", 8, 2, 2, 64, 32, 64, 32768, 24, 8),
    "small": Build("small", 2, 1, 1, 32, 16, 32, 8192, 12, 4),
}


def build_of(toplevel_name):
    """Build name from a top module name such as vt_dmc_large."""
    for name in BUILDS:
        if toplevel_name.endswith(name):
            return name
    raise ValueError(f"not a vetiver-dmc top: {toplevel_name}")


# Address fields as (low bit, width); None where the build has no such field
ADDRESS_FIELDS = {
    "large": {"subchannel": (6, 1), "bank_group": (7, 3), "column": (10, 6), "bank": (16, 2),
              "rank": (18, 1), "row": (19, 16), "top": 35},
    "small": {"subchannel": None, "bank_group": (6, 3), "column": (9, 6), "bank": (15, 2),
              "rank": None, "row": (17, 16), "top": 33},
}


@dataclass(frozen=True)
class Location:
    """Where a byte sits in the DRAM; bank group and bank are as sent to the device."""

    subchannel: int
    rank: int
    bank_group: int
    bank: int
    row: int
    column: int
    offset: int = 0

    @property
    def bank_index(self):
        """Bank as {rank, bg, bank}, the layout of ACTGOV_SEL."""
        return self.rank << 5 | self.bank_group << 2 | self.bank

    @property
    def ecc_log_address(self):
        """Line as logged in ECC_CE_ADDR and ECC_UE_ADDR: {rank, bg, bank, row, col}."""
        return (self.rank << 27 | self.bank_group << 24 | self.bank << 22 | self.row << 6
                | self.column)


class AddressMap:
    """Byte address to DRAM location and back, with or without bank hashing."""

    def __init__(self, build, hashing=True):
        self.build = BUILDS[build] if isinstance(build, str) else build
        self.fields = ADDRESS_FIELDS[self.build.name]
        self.hashing = hashing

    def _field(self, address, name):
        field = self.fields[name]
        if field is None:
            return 0
        low, width = field
        return (address >> low) & ((1 << width) - 1)

    def decode(self, address):
        row = self._field(address, "row")
        bank_group = self._field(address, "bank_group")
        bank = self._field(address, "bank")
        if self.hashing:
            bank_group ^= row & 7
            bank ^= (row >> 3) & 3
        return Location(
            subchannel=self._field(address, "subchannel"),
            rank=self._field(address, "rank"),
            bank_group=bank_group,
            bank=bank,
            row=row,
            column=self._field(address, "column"),
            offset=address % LINE_BYTES,
        )

    def encode(self, location):
        bank_group = location.bank_group
        bank = location.bank
        if self.hashing:
            bank_group ^= location.row & 7
            bank ^= (location.row >> 3) & 3
        values = {
            "subchannel": location.subchannel,
            "rank": location.rank,
            "bank_group": bank_group,
            "bank": bank,
            "row": location.row,
            "column": location.column,
        }
        address = location.offset
        for name, value in values.items():
            field = self.fields[name]
            if field is None:
                if value:
                    raise ValueError(f"{self.build.name} build has no {name} {value}")
                continue
            low, width = field
            if not 0 <= value < 1 << width:
                raise ValueError(f"{name} {value} out of range")
            address |= value << low
        return address

    def address(self, subchannel=0, rank=0, bank_group=0, bank=0, row=0, column=0, offset=0):
        """Byte address of a DRAM location (bank group and bank as the device sees them)."""
        return self.encode(Location(subchannel, rank, bank_group, bank, row, column, offset))

    def must_be_zero(self, address):
        return address >> self.fields["top"] != 0


def burst_beats(address, length, size, burst):
    """Byte addresses of every beat of an AXI burst: a list of (first byte, byte count)."""
    width = 1 << size
    aligned = address - address % width
    if burst == BurstType.WRAP:
        if length not in (2, 4, 8, 16) or address != aligned:
            raise ValueError("WRAP needs 2, 4, 8 or 16 beats and an aligned start")
        total = width * length
        low = address - address % total
        return [(low + (address - low + index * width) % total, width) for index in range(length)]
    if burst == BurstType.FIXED:
        return [(address, aligned + width - address)] * length
    beats = [(address, aligned + width - address)]
    beats += [(aligned + index * width, width) for index in range(1, length)]
    return beats


@dataclass
class LineAccess:
    """The part of a burst that falls in one line, which the port sends as one request."""

    line: int
    beats: list
    mask: int = 0
    data: bytearray = None
    status: Resp = Resp.OKAY
    uncertain: bool = False
    returned: int = None

    def __post_init__(self):
        if self.data is None:
            self.data = bytearray(LINE_BYTES)


def line_accesses(beats, fixed, write=False):
    """Group beats into the line requests the port makes.

    FIXED gives one request per beat. Otherwise a new request starts where the
    line changes, and for reads also where a WRAP burst wraps inside a line.
    Write beats that come back to a line are merged into its first request.
    """
    accesses = []
    by_line = {}
    previous = None
    for index, (first, _) in enumerate(beats):
        line = first - first % LINE_BYTES
        if write and not fixed and line in by_line:
            by_line[line].beats.append(index)
            previous = first
            continue
        wrapped = previous is not None and first < previous
        if fixed or not accesses or accesses[-1].line != line or wrapped:
            accesses.append(LineAccess(line, []))
            by_line[line] = accesses[-1]
        accesses[-1].beats.append(index)
        previous = first
    return accesses


class Version:
    """One write's bytes of one line, with the times that bound its admission."""

    __slots__ = ("mask", "live", "data", "issued", "committed", "port")

    def __init__(self, mask, data, issued, port):
        self.mask = mask
        self.live = mask
        self.data = data
        self.issued = issued
        self.committed = None
        self.port = port

    def after(self, other):
        """True if this write is known to be admitted after `other`.

        That holds when it was issued after the other's B, or when both come
        from one port, which admits its write lines in AW order.
        """
        if other.committed is not None and self.issued > other.committed:
            return True
        return self.port is not None and self.port == other.port and self.issued > other.issued


class Histogram:
    """Latency histogram in clk cycles with fixed-width bins and an overflow bin."""

    def __init__(self, bin_width=16, bins=64):
        self.bin_width = bin_width
        self.counts = [0] * (bins + 1)
        self.total = 0
        self.count = 0
        self.maximum = 0

    def add(self, value):
        index = min(value // self.bin_width, len(self.counts) - 1)
        self.counts[index] += 1
        self.total += value
        self.count += 1
        self.maximum = max(self.maximum, value)

    @property
    def mean(self):
        return self.total / self.count if self.count else 0.0

    def percentile(self, fraction):
        """Upper edge of the bin that holds the given fraction of samples."""
        target = fraction * self.count
        seen = 0
        for index, count in enumerate(self.counts):
            seen += count
            if count and seen >= target:
                return (index + 1) * self.bin_width
        return 0


@dataclass
class PortStats:
    """Per-port accounting of requests, bytes and latency."""

    reads: int = 0
    writes: int = 0
    read_bytes: int = 0
    write_bytes: int = 0
    read_latency: Histogram = None
    write_latency: Histogram = None

    def __post_init__(self):
        self.read_latency = Histogram()
        self.write_latency = Histogram()
        self.responses = Counter()


class Transaction:
    """One AXI read or write burst as the model tracks it."""

    def __init__(self, kind, port, ident, address, length, size, burst, lock, issued, cycle):
        self.kind = kind
        self.port = port
        self.ident = ident
        self.address = address
        self.length = length
        self.size = size
        self.burst = BurstType(burst)
        self.lock = lock
        self.issued = issued
        self.issue_cycle = cycle
        self.beats = burst_beats(address, length, size, self.burst)
        self.accesses = line_accesses(self.beats, self.burst == BurstType.FIXED, kind == "write")
        self.beat_access = {}
        for number, access in enumerate(self.accesses):
            for beat in access.beats:
                self.beat_access[beat] = number
        self.next_beat = 0
        self.data = bytearray()
        self.responses = []
        self.response = None
        self.versions = []
        self.payload = b""
        self.strobes = []
        self.context = None
        self.uncertain = False

    @property
    def payload_bytes(self):
        return sum(count for _, count in self.beats)

    def __repr__(self):
        return (f"{self.kind} port {self.port} id {self.ident:#x} addr {self.address:#x} "
                f"len {self.length} size {1 << self.size} {self.burst.name}")


class TransactionModel:
    """Memory image and response rules of the controller, fed with events seen at the ports.

    Admission order across ports is not visible at the AXI ports, so every write is
    kept as a version of the bytes it writes, bounded by when it was issued and
    when its B arrived. A read may return any version that was issued before its
    data came back and that no write committed before the read was issued is known
    to follow. Bytes that no committed write covers may hold anything.
    """

    def __init__(self, build, capacity_mb=None, hashing=True):
        self.build = BUILDS[build] if isinstance(build, str) else build
        self.map = AddressMap(self.build, hashing)
        self.capacity_mb = capacity_mb if capacity_mb is not None else self.build.capacity_mb
        self.sequence = 0
        self.lines = {}
        self.initialized = set()
        self.poisoned = set()
        self.reads = {}
        self.writes = {}
        self.line_in_progress = {}
        self.stats = [PortStats() for _ in range(self.build.ports)]
        self.errors = []

    # Configuration

    @property
    def hashing(self):
        return self.map.hashing

    @hashing.setter
    def hashing(self, value):
        self.map.hashing = value

    def capacity_bytes(self):
        megabytes = min(self.capacity_mb, self.build.capacity_mb)
        return megabytes << 20

    def decodes_error(self, line):
        """True if a line gets DECERR: a must-be-zero bit set or at or above the capacity."""
        return self.map.must_be_zero(line) or line >= self.capacity_bytes()

    def poison(self, line):
        """Mark a line uncorrectable, for example after a double-bit error was injected."""
        self.poisoned.add(line - line % LINE_BYTES)

    def _tick(self):
        self.sequence += 1
        return self.sequence

    def fail(self, message):
        self.errors.append(message)
        raise ModelError(message)

    # Memory image

    def preload(self, address, data):
        """Contents known before any traffic, as if written and acknowledged long ago."""
        stamp = self._tick()
        end = address + len(data)
        line = address - address % LINE_BYTES
        while line < end:
            version = Version(0, bytearray(LINE_BYTES), stamp, None)
            version.committed = stamp
            for byte_address in range(max(line, address), min(line + LINE_BYTES, end)):
                version.mask |= 1 << (byte_address - line)
                version.data[byte_address - line] = data[byte_address - address]
            version.live = version.mask
            self.lines.setdefault(line, []).append(version)
            if version.mask == FULL_LINE:
                self.initialized.add(line)
            self._prune(line)
            line += LINE_BYTES

    def forget_memory(self):
        """Drop every outstanding request and the memory contents (DRAM reset)."""
        self.lines.clear()
        self.initialized.clear()
        self.poisoned.clear()
        self.reads.clear()
        self.writes.clear()
        self.line_in_progress.clear()

    def candidates(self, byte_address, issued, returned):
        """Values a read issued at `issued` whose data came back at `returned` may see.

        Returns None when any value is allowed, otherwise the set of allowed values.
        """
        offset = byte_address % LINE_BYTES
        return self.beat_candidates(byte_address - offset, [offset], issued, returned)[0]

    def beat_candidates(self, line, offsets, issued, returned):
        """`candidates` of several bytes of one line, one entry per offset.

        Which write hides which does not depend on the byte, so we work it out
        once per beat.
        """
        versions = self.lines.get(line, ())
        committed = [v for v in versions if v.committed is not None and v.committed < issued]
        if not committed:
            return [None] * len(offsets)

        # Committed and still visible bytes
        written = 0
        for other in committed:
            written |= other.live
        visible = []
        for version in versions:
            if version.issued < returned:
                hidden = 0
                for other in committed:
                    if other is not version and other.after(version):
                        hidden |= other.live
                shown = version.live & ~hidden
                if shown:
                    visible.append((shown, version.data))

        results = []
        for offset in offsets:
            bit = 1 << offset
            if written & bit:
                results.append({data[offset] for shown, data in visible if shown & bit})
            else:
                results.append(None)
        return results

    def _oldest_read(self):
        oldest = self.sequence
        for queue in self.reads.values():
            for transaction in queue:
                oldest = min(oldest, transaction.issued)
        return oldest

    def _prune(self, line):
        """Hide bytes that no outstanding or later read can see any more."""
        versions = self.lines.get(line)
        if not versions:
            return
        floor = self._oldest_read()
        settled = [v for v in versions if v.committed is not None and v.committed < floor]
        for version in versions:
            for other in settled:
                if other is not version and other.after(version):
                    version.live &= ~other.mask
        self.lines[line] = [v for v in versions if v.live]

    # Writes

    def write_issued(self, port, ident, address, length, size, burst, payload, strobes=None,
                     lock=False, cycle=0):
        """A write burst about to go out on AW and W.

        `payload` holds the bytes of every beat in beat order, `strobes` one flag
        per payload byte (all set when omitted).
        """
        transaction = Transaction("write", port, ident, address, length, size, burst, lock,
                                  self._tick(), cycle)
        if len(payload) != transaction.payload_bytes:
            raise ValueError(f"{transaction}: payload {len(payload)} bytes, "
                             f"burst carries {transaction.payload_bytes}")
        if strobes is None:
            strobes = [1] * len(payload)

        position = 0
        for index, (first, count) in enumerate(transaction.beats):
            access = transaction.accesses[transaction.beat_access[index]]
            for byte in range(count):
                if strobes[position + byte]:
                    offset = (first + byte) % LINE_BYTES
                    access.mask |= 1 << offset
                    access.data[offset] = payload[position + byte]
            position += count
        transaction.payload = bytes(payload)
        transaction.strobes = list(strobes)

        statuses = []
        for access in transaction.accesses:
            access.status = self._write_status(access)
            statuses.append(access.status)
            if access.status != Resp.OKAY or not access.mask:
                continue
            if access.mask != FULL_LINE and access.line not in self.initialized:
                access.uncertain = True
                transaction.uncertain = True
            # A tick per line keeps repeated lines of one burst (FIXED) in beat order
            version = Version(access.mask, bytes(access.data), self._tick(), port)
            self.lines.setdefault(access.line, []).append(version)
            transaction.versions.append((access, version))
            if access.mask == FULL_LINE:
                self.initialized.add(access.line)
                self.poisoned.discard(access.line)

        if Resp.DECERR in statuses:
            transaction.response = Resp.DECERR
        elif Resp.SLVERR in statuses:
            transaction.response = Resp.SLVERR
        else:
            transaction.response = Resp.OKAY
        self.writes.setdefault((port, ident), deque()).append(transaction)
        return transaction

    def _write_status(self, access):
        if self.decodes_error(access.line):
            return Resp.DECERR
        if access.mask and access.mask != FULL_LINE and access.line in self.poisoned:
            return Resp.SLVERR
        return Resp.OKAY

    def write_response(self, port, ident, response, cycle=0):
        """A B beat seen on a port. Returns the write it completes."""
        stamp = self._tick()
        queue = self.writes.get((port, ident))
        if not queue:
            self.fail(f"port {port}: B with id {ident:#x} and no write outstanding")
        transaction = queue[0]
        oldest = min((q[0] for (owner, _), q in self.writes.items() if owner == port and q),
                     key=lambda t: t.issued)
        if oldest is not transaction:
            self.fail(f"port {port}: B for id {ident:#x} before the B of the older {oldest}")
        queue.popleft()
        allowed = {transaction.response}
        if transaction.uncertain and transaction.response == Resp.OKAY:
            allowed.add(Resp.SLVERR)
        if response not in allowed:
            self.fail(f"{transaction}: BRESP {Resp(response).name}, expected "
                      f"{transaction.response.name}")
        transaction.response = Resp(response)

        # An unwritten line may read as uncorrectable, so its partial write may be dropped
        for access, version in transaction.versions:
            if response == Resp.SLVERR and access.uncertain:
                version.live = 0
            version.committed = stamp
        for line in {access.line for access, _ in transaction.versions}:
            self._prune(line)

        stats = self.stats[port]
        stats.writes += 1
        stats.write_bytes += sum(transaction.strobes)
        stats.write_latency.add(cycle - transaction.issue_cycle)
        stats.responses[("B", Resp(response).name)] += 1
        return transaction

    # Reads

    def read_issued(self, port, ident, address, length, size, burst, lock=False, cycle=0):
        """A read burst about to go out on AR."""
        transaction = Transaction("read", port, ident, address, length, size, burst, lock,
                                  self._tick(), cycle)
        for access in transaction.accesses:
            if self.decodes_error(access.line):
                access.status = Resp.DECERR
        self.reads.setdefault((port, ident), deque()).append(transaction)
        return transaction

    def read_beat(self, port, ident, data, response, last, cycle=0):
        """An R beat seen on a port. Returns the read it completes, if it is the last beat."""
        stamp = self._tick()
        queue = self.reads.get((port, ident))
        if not queue:
            self.fail(f"port {port}: R beat with id {ident:#x} and no read outstanding")
        transaction = queue[0]
        beat = transaction.next_beat
        access_number = transaction.beat_access[beat]
        access = transaction.accesses[access_number]

        # Interleaving only at line granularity
        current = self.line_in_progress.get(port)
        if current is not None and current[0] is not transaction:
            self.fail(f"port {port}: beat of id {ident:#x} inside a line of {current[0]}")

        first, count = transaction.beats[beat]
        line = first - first % LINE_BYTES
        if beat == access.beats[0]:
            access.returned = stamp
        allowed = {Resp.OKAY}
        if access.status == Resp.DECERR:
            allowed = {Resp.DECERR}
        elif line in self.poisoned:
            allowed = {Resp.SLVERR}
        elif line not in self.initialized:
            allowed = {Resp.OKAY, Resp.SLVERR}
        if response not in allowed:
            names = "/".join(sorted(Resp(r).name for r in allowed))
            self.fail(f"{transaction}: beat {beat} RRESP {Resp(response).name}, "
                      f"expected {names}")

        received = bytearray()
        if response == Resp.OKAY:
            offsets = [(first + byte) % LINE_BYTES for byte in range(count)]
            allowed_values = self.beat_candidates(line, offsets, transaction.issued, access.returned)
        for byte in range(count):
            byte_address = first + byte
            value = (data >> (8 * (byte_address % BEAT_BYTES))) & 0xFF
            received.append(value)
            if response != Resp.OKAY:
                continue
            values = allowed_values[byte]
            if values is not None and value not in values:
                expected = "/".join(f"{v:02x}" for v in sorted(values)) or "none"
                self.fail(f"{transaction}: beat {beat} byte {byte_address:#x} is {value:02x}, "
                          f"expected {expected}")
        transaction.data += received
        transaction.responses.append(Resp(response))

        final = beat == transaction.length - 1
        if bool(last) != final:
            self.fail(f"{transaction}: RLAST {int(bool(last))} on beat {beat}")

        transaction.next_beat += 1
        if beat == access.beats[-1]:
            self.line_in_progress.pop(port, None)
        else:
            self.line_in_progress[port] = (transaction, access_number)
        if not final:
            return None

        queue.popleft()
        for line in {access.line for access in transaction.accesses}:
            self._prune(line)
        stats = self.stats[port]
        stats.reads += 1
        stats.read_bytes += transaction.payload_bytes
        stats.read_latency.add(cycle - transaction.issue_cycle)
        for item in transaction.responses:
            stats.responses[("R", item.name)] += 1
        return transaction

    # End of test

    def outstanding(self, port=None):
        """Requests still waiting for a response."""
        pending = []
        for table in (self.reads, self.writes):
            for (owner, _), queue in table.items():
                if port is None or owner == port:
                    pending += list(queue)
        return pending

    def drop_port(self, port):
        """Forget a port's outstanding requests, for example after the masters were reset."""
        for table in (self.reads, self.writes):
            for key in [key for key in table if key[0] == port]:
                del table[key]
        self.line_in_progress.pop(port, None)

    def check_idle(self):
        pending = self.outstanding()
        if pending:
            listing = "\n".join(str(t) for t in pending[:16])
            self.fail(f"{len(pending)} requests without a response:\n{listing}")
