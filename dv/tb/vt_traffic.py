"""AXI port drivers and traffic generators, every response checked through the transaction model."""

import logging
import random
import zlib

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import Event, RisingEdge, SimTimeoutError, with_timeout

from tb.vt_env import CLK_PERIOD_NS, DmcEnv
from tb.vt_model import (BEAT_BYTES, LINE_BYTES, BurstType, TransactionModel, build_of,
                         burst_beats)


def named_seed(name):
    """A fixed seed derived from a readable name, so a run can be repeated by name."""
    return zlib.crc32(name.encode())


def stop(task):
    if task is not None and not task.done():
        task.cancel()


class Request:
    """A burst queued on a driver. `transaction` is the model's record once it is issued, and
    `answered` the cycle of its B or last R beat."""

    def __init__(self, kind, arguments):
        self.kind = kind
        self.arguments = arguments
        self.transaction = None
        self.dropped = False
        self.answered = None
        self.done = Event()

    async def wait(self):
        await self.done.wait()
        return self.transaction

    @property
    def response(self):
        return None if self.transaction is None else self.transaction.response


class PortDriver:
    """Drives one AXI port through the channel sources and sinks of the environment's AxiMaster.

    We take over the master's B and R processing, because the master cannot send
    WRAP bursts, splits at 4 KB and merges RRESP over a burst. Every AW and AR is
    reported to the model just before it is queued, and every B and R beat as it
    is received, so the model sees the order of events at the port.
    """

    def __init__(self, env, port, model, max_reads=32, max_writes=16):
        self.env = env
        self.port = port
        self.model = model
        self.master = env.axi[port]
        self.write_if = self.master.write_if
        self.read_if = self.master.read_if
        self.max_reads = max_reads
        self.max_writes = max_writes
        self.reads_in_flight = 0
        self.writes_in_flight = 0
        self.requests = []
        self.space = Event()
        self.write_queue = Queue()
        self.read_queue = Queue()
        self.tasks = []

        for log in (self.write_if.log, self.read_if.log):
            log.setLevel(logging.WARNING)
        for channel in (self.write_if.aw_channel, self.write_if.w_channel, self.write_if.b_channel,
                        self.read_if.ar_channel, self.read_if.r_channel):
            channel.log.setLevel(logging.WARNING)
        self._take_over()
        self._start()

    # Channel ownership

    def _take_over(self):
        # The master restarts its response tasks after each of its resets by
        # calling these attributes, so pointing them at our monitors keeps us in
        # charge across resets.
        self.write_if._process_write_resp = self._watch_b
        self.read_if._process_read_resp = self._watch_r
        if self.write_if._process_write_resp_cr is not None:
            stop(self.write_if._process_write_resp_cr)
            self.write_if._process_write_resp_cr = cocotb.start_soon(self._watch_b())
        if self.read_if._process_read_resp_cr is not None:
            stop(self.read_if._process_read_resp_cr)
            self.read_if._process_read_resp_cr = cocotb.start_soon(self._watch_r())

    def _start(self):
        self.tasks = [cocotb.start_soon(self._issue_writes()),
                      cocotb.start_soon(self._issue_reads())]

    def abandon(self):
        """Drop every queued and outstanding request, after the port and its master were reset."""
        for task in self.tasks:
            stop(task)
        for request in self.requests:
            if not request.done.is_set():
                request.dropped = True
                request.done.set()
        self.requests = []
        self.write_queue = Queue()
        self.read_queue = Queue()
        for channel in (self.write_if.aw_channel, self.write_if.w_channel,
                        self.read_if.ar_channel):
            channel.clear()
        self.reads_in_flight = 0
        self.writes_in_flight = 0
        self.model.drop_port(self.port)
        self._start()

    # Requests

    def issue_write(self, address, payload, length=None, size=5, burst=BurstType.INCR, ident=0,
                    strobes=None, lock=False):
        """Queue a write burst. Without `length`, enough beats for the payload are used."""
        if length is None:
            length = beats_for(address, len(payload), size)
        request = Request("write", dict(address=address, payload=bytes(payload), length=length,
                                        size=size, burst=BurstType(burst), ident=ident,
                                        strobes=strobes, lock=lock))
        self.requests.append(request)
        self.write_queue.put_nowait(request)
        return request

    def issue_read(self, address, length=2, size=5, burst=BurstType.INCR, ident=0, lock=False):
        request = Request("read", dict(address=address, length=length, size=size,
                                       burst=BurstType(burst), ident=ident, lock=lock))
        self.requests.append(request)
        self.read_queue.put_nowait(request)
        return request

    async def write(self, *args, **kwargs):
        return await self.issue_write(*args, **kwargs).wait()

    async def read(self, *args, **kwargs):
        return await self.issue_read(*args, **kwargs).wait()

    async def drain(self):
        """Wait until every request queued so far has its response."""
        for request in list(self.requests):
            await request.done.wait()
        self.requests = [r for r in self.requests if not r.done.is_set()]

    async def _wait_for_space(self, kind):
        while True:
            if kind == "read" and self.reads_in_flight < self.max_reads:
                return
            if kind == "write" and self.writes_in_flight < self.max_writes:
                return
            self.space.clear()
            await self.space.wait()

    # Issue

    async def _issue_writes(self):
        aw_channel = self.write_if.aw_channel
        w_channel = self.write_if.w_channel
        while True:
            request = await self.write_queue.get()
            await self._wait_for_space("write")
            arguments = request.arguments
            transaction = self.model.write_issued(
                self.port, arguments["ident"], arguments["address"], arguments["length"],
                arguments["size"], arguments["burst"], arguments["payload"],
                arguments["strobes"], arguments["lock"], self.env.cycle)
            transaction.context = request
            request.transaction = transaction
            self.writes_in_flight += 1

            aw = aw_channel._transaction_obj()
            aw.awid = arguments["ident"]
            aw.awaddr = arguments["address"]
            aw.awlen = arguments["length"] - 1
            aw.awsize = arguments["size"]
            aw.awburst = int(arguments["burst"])
            aw.awlock = int(arguments["lock"])
            await aw_channel.send(aw)

            strobes = transaction.strobes
            position = 0
            for index, (first, count) in enumerate(transaction.beats):
                data = 0
                mask = 0
                for byte in range(count):
                    lane = (first + byte) % BEAT_BYTES
                    data |= transaction.payload[position + byte] << (8 * lane)
                    if strobes[position + byte]:
                        mask |= 1 << lane
                position += count
                w = w_channel._transaction_obj()
                w.wdata = data
                w.wstrb = mask
                w.wlast = int(index == len(transaction.beats) - 1)
                await w_channel.send(w)

    async def _issue_reads(self):
        ar_channel = self.read_if.ar_channel
        while True:
            request = await self.read_queue.get()
            await self._wait_for_space("read")
            arguments = request.arguments
            transaction = self.model.read_issued(
                self.port, arguments["ident"], arguments["address"], arguments["length"],
                arguments["size"], arguments["burst"], arguments["lock"], self.env.cycle)
            transaction.context = request
            request.transaction = transaction
            self.reads_in_flight += 1

            ar = ar_channel._transaction_obj()
            ar.arid = arguments["ident"]
            ar.araddr = arguments["address"]
            ar.arlen = arguments["length"] - 1
            ar.arsize = arguments["size"]
            ar.arburst = int(arguments["burst"])
            ar.arlock = int(arguments["lock"])
            await ar_channel.send(ar)

    # Responses

    async def _watch_b(self):
        channel = self.write_if.b_channel
        while True:
            b = await channel.recv()
            transaction = self.model.write_response(self.port, int(b.bid), int(b.bresp),
                                                    self.env.cycle)
            self.writes_in_flight -= 1
            self.space.set()
            transaction.context.answered = self.env.cycle
            transaction.context.done.set()

    async def _watch_r(self):
        channel = self.read_if.r_channel
        while True:
            r = await channel.recv()
            transaction = self.model.read_beat(self.port, int(r.rid), int(r.rdata), int(r.rresp),
                                               int(r.rlast), self.env.cycle)
            if transaction is not None:
                self.reads_in_flight -= 1
                self.space.set()
                transaction.context.answered = self.env.cycle
                transaction.context.done.set()


def beats_for(address, count, size):
    """Beats an INCR burst needs to carry `count` bytes from `address`."""
    width = 1 << size
    return (address % width + count + width - 1) // width


def payload_size(address, length, size, burst):
    return sum(count for _, count in burst_beats(address, length, size, burst))


class PortSet:
    """A driver for every port of the build, sharing one model and one cycle counter."""

    def __init__(self, env, model):
        self.model = model
        self.drivers = [PortDriver(env, port, model) for port in range(model.build.ports)]

    def __getitem__(self, port):
        return self.drivers[port]

    def __len__(self):
        return len(self.drivers)

    def __iter__(self):
        return iter(self.drivers)

    async def drain(self):
        for driver in self.drivers:
            await driver.drain()

    def abandon(self):
        for driver in self.drivers:
            driver.abandon()


async def fill_lines(driver, lines, name):
    """Write random full-line data to every line, merging runs of adjacent lines into bursts."""
    rng = random.Random(named_seed(name))
    lines = sorted(set(lines))
    start = 0
    while start < len(lines):
        end = start + 1
        while (end < len(lines) and lines[end] == lines[end - 1] + LINE_BYTES
               and end - start < 64 and (lines[end] % 4096) != 0):
            end += 1
        count = end - start
        data = rng.randbytes(count * LINE_BYTES)
        driver.issue_write(lines[start], data, length=2 * count, ident=rng.randrange(4))
        start = end
    await driver.drain()


class Traffic:
    """A generator that keeps up to `depth` requests of one port in flight."""

    def __init__(self, driver, name, depth=8, ids=4):
        self.driver = driver
        self.name = name
        self.rng = random.Random(named_seed(name))
        self.depth = depth
        self.ids = ids
        self.issued = 0
        self.in_flight = []
        self.stopped = False

    async def _room(self):
        while True:
            self.in_flight = [r for r in self.in_flight if not r.done.is_set()]
            if len(self.in_flight) < self.depth:
                return
            await self.in_flight[0].done.wait()

    async def run(self, count):
        """Issue `count` requests, or fewer if stop() is called, and wait for their responses."""
        while not self.stopped and self.issued < count:
            await self._room()
            if self.stopped:
                break
            request = self.next_request()
            self.in_flight.append(request)
            self.issued += 1
        await self.drain()

    def stop(self):
        self.stopped = True

    async def drain(self):
        for request in list(self.in_flight):
            await request.done.wait()
        self.in_flight = []

    def ident(self):
        return self.rng.randrange(self.ids)

    def random_line_data(self):
        return self.rng.randbytes(LINE_BYTES)

    def next_request(self):
        raise NotImplementedError


class SequentialTraffic(Traffic):
    """Walks lines in address order with bursts of `burst_lines` lines, reads and writes mixed."""

    def __init__(self, driver, name, base, lines, write_fraction=0.5, burst_lines=1, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.base = base
        self.lines = lines
        self.write_fraction = write_fraction
        self.burst_lines = burst_lines
        self.position = 0

    def next_request(self):
        address = self.base + self.position * LINE_BYTES
        self.position = (self.position + self.burst_lines) % self.lines
        beats = 2 * self.burst_lines
        if self.rng.random() < self.write_fraction:
            data = self.rng.randbytes(beats * BEAT_BYTES)
            return self.driver.issue_write(address, data, length=beats, ident=self.ident())
        return self.driver.issue_read(address, length=beats, ident=self.ident())


class RandomTraffic(Traffic):
    """Random reads and writes over a set of lines: full, partial and narrow, every burst type."""

    def __init__(self, driver, name, lines, write_fraction=0.5, partial_fraction=0.25,
                 narrow_fraction=0.25, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.lines = list(lines)
        self.write_fraction = write_fraction
        self.partial_fraction = partial_fraction
        self.narrow_fraction = narrow_fraction

    def _shape(self, line):
        """Address, length, size and burst type of a random burst within one line."""
        rng = self.rng
        if rng.random() >= self.narrow_fraction:
            return line, 2, 5, BurstType.INCR
        size = rng.randrange(6)
        width = 1 << size
        kind = rng.choice((BurstType.INCR, BurstType.WRAP, BurstType.FIXED))
        if kind == BurstType.WRAP:
            length = rng.choice([n for n in (2, 4, 8, 16) if n * width <= LINE_BYTES] or [2])
            if length * width > LINE_BYTES:
                return line, 2, 5, BurstType.INCR
            address = line + rng.randrange(LINE_BYTES // width) * width
            return address, length, size, kind
        if kind == BurstType.FIXED:
            address = line + rng.randrange(LINE_BYTES)
            return address, rng.randint(1, 4), size, kind
        offset = rng.randrange(LINE_BYTES)
        room = (LINE_BYTES - offset + offset % width) // width
        return line + offset, rng.randint(1, room), size, kind

    def next_request(self):
        line = self.rng.choice(self.lines)
        address, length, size, burst = self._shape(line)
        if self.rng.random() < self.write_fraction:
            count = payload_size(address, length, size, burst)
            data = self.rng.randbytes(count)
            strobes = None
            if self.rng.random() < self.partial_fraction:
                strobes = [int(self.rng.random() < 0.7) for _ in range(count)]
            return self.driver.issue_write(address, data, length=length, size=size, burst=burst,
                                           ident=self.ident(), strobes=strobes)
        return self.driver.issue_read(address, length=length, size=size, burst=burst,
                                      ident=self.ident())


class HammerTraffic(Traffic):
    """Reads alternating between two rows of one bank, one line each."""

    def __init__(self, driver, name, first, second, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.addresses = (first, second)

    def next_request(self):
        address = self.addresses[self.issued % 2]
        return self.driver.issue_read(address, length=2, ident=self.ident())


class LoopTraffic(Traffic):
    """Whole-line reads cycling through a fixed list of lines, for example one open row."""

    def __init__(self, driver, name, lines, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.lines = list(lines)

    def next_request(self):
        line = self.lines[self.issued % len(self.lines)]
        return self.driver.issue_read(line, length=2, ident=self.ident())


class SameLineTraffic(Traffic):
    """Full writes, partial writes and reads of one line from one port."""

    def __init__(self, driver, name, line, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.line = line

    def next_request(self):
        choice = self.rng.random()
        data = self.random_line_data()
        if choice < 0.3:
            return self.driver.issue_write(self.line, data, length=2, ident=self.ident())
        if choice < 0.6:
            strobes = [int(self.rng.random() < 0.5) for _ in range(LINE_BYTES)]
            return self.driver.issue_write(self.line, data, length=2, ident=self.ident(),
                                           strobes=strobes)
        return self.driver.issue_read(self.line, length=2, ident=self.ident())


class StreamTraffic(Traffic):
    """Long INCR reads or writes over consecutive addresses, for row-hit throughput."""

    def __init__(self, driver, name, base, size_bytes, beats=64, write=False, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.base = base
        self.size_bytes = size_bytes
        self.beats = beats
        self.write = write
        self.offset = 0

    def next_request(self):
        address = self.base + self.offset
        self.offset = (self.offset + self.beats * BEAT_BYTES) % self.size_bytes
        if self.write:
            data = self.rng.randbytes(self.beats * BEAT_BYTES)
            return self.driver.issue_write(address, data, length=self.beats, ident=self.ident())
        return self.driver.issue_read(address, length=self.beats, ident=self.ident())


class PacedTraffic(Traffic):
    """Whole-line reads cycling through a list of lines, started at a fixed rate in requests per cycle."""

    def __init__(self, driver, name, lines, rate, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.lines = list(lines)
        self.rate = rate
        self.credit = 0.0

    async def _room(self):
        clock = self.driver.env.dut.clk
        while self.credit < 1.0:
            await RisingEdge(clock)
            self.credit += self.rate
        self.credit -= 1.0
        await super()._room()

    def next_request(self):
        line = self.lines[self.issued % len(self.lines)]
        return self.driver.issue_read(line, length=2, ident=self.ident())

class LineWrites:
    """Full one-line writes of one port cycling over a list of lines, `depth` kept in flight."""

    def __init__(self, driver, name, lines, depth=8):
        self.driver = driver
        self.lines = list(lines)
        self.depth = depth
        self.rng = random.Random(named_seed(name))
        self.stopped = False
        self.issued = 0

    async def run(self):
        in_flight = []
        while not self.stopped:
            in_flight = [request for request in in_flight if not request.done.is_set()]
            if len(in_flight) >= self.depth:
                await in_flight[0].done.wait()
                continue
            line = self.lines[self.issued % len(self.lines)]
            in_flight.append(self.driver.issue_write(line, self.rng.randbytes(LINE_BYTES), length=2,
                                                     ident=self.rng.randrange(4)))
            self.issued += 1
        for request in in_flight:
            await request.done.wait()


async def answered_within(bench, cycles, what):
    """Wait for every response so far; fail naming the open requests if `cycles` pass first."""
    try:
        await with_timeout(cocotb.start_soon(bench.ports.drain()), cycles * CLK_PERIOD_NS, "ns")
    except SimTimeoutError:
        pending = bench.model.outstanding()
        listing = "\n  ".join(f"{request} (issued at cycle {request.issue_cycle})" for request in pending[:8])
        raise AssertionError(f"{what}: {len(pending)} requests still unanswered after {cycles} cycles "
                             f"(cycle {bench.env.cycle}):\n  {listing}") from None


def latency_report(model, ports=None):
    """Text table of per-port request counts, bytes and latency figures in cycles."""
    rows = ["port  reads  writes  rd_bytes  wr_bytes  rd_mean  rd_p99  rd_max  wr_mean  wr_max"]
    for port, stats in enumerate(model.stats):
        if ports is not None and port not in ports:
            continue
        rows.append(
            f"{port:>4} {stats.reads:>6} {stats.writes:>7} {stats.read_bytes:>9} "
            f"{stats.write_bytes:>9} {stats.read_latency.mean:>8.1f} "
            f"{stats.read_latency.percentile(0.99):>7} {stats.read_latency.maximum:>7} "
            f"{stats.write_latency.mean:>8.1f} {stats.write_latency.maximum:>7}")
    return "\n".join(rows)


class Bench:
    """The environment, the model and a driver per port, brought up for one top-level test."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.build_name = build_of(dut._name)
        self.env = DmcEnv(dut, self.build_name)
        self.model = TransactionModel(self.build_name)
        self.ports = None

    @property
    def build(self):
        return self.model.build

    async def start(self, ctrl=None, timing=None, traffic=True):
        await self.env.start(seed=named_seed(self.name))
        await self.init(ctrl=ctrl, timing=timing, traffic=traffic)
        self.ports = PortSet(self.env, self.model)
        return self

    async def init(self, ctrl=None, timing=None, traffic=True):
        """Run the init sequence and read back the settings that the model depends on."""
        await self.env.init(traffic=traffic, ctrl=ctrl, timing=timing)
        control = await self.env.reg_read("CTRL")
        self.model.hashing = bool(control & self.env.regs["CTRL_HASH_EN"])
        self.model.capacity_mb = (await self.env.reg_read("CAPACITY")) & 0xFFFFF

    async def finish(self):
        """Wait for every response, then run the model's and the environment's end checks."""
        await self.ports.drain()
        self.model.check_idle()
        self.env.check()
        await self.env.finish()

    def cycles(self):
        return self.env.cycle
