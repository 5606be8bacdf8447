"""QoS register writes while every port keeps admission busy."""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch, PortProbe, clock_cycle, line_key
from tb.vt_traffic import Bench, RandomTraffic, Traffic, fill_lines, latency_report, named_seed
from top_abo import start_all, stop_all
from top_latency import TARGET_CYCLES, LatencyReads, abo_recovery_cycles, spread_lines
from top_qos import (ISSUE_SLACK, STARVED_PORT, STARVED_QUANTUM, WRITE_COMMIT, OneRequest, StarvedWatch,
                     admission_bound, read_issue_bound, row_hit_streams, starvation_settings, starved_targets,
                     wait_issued)
from top_queue import wait_for

# A QoS write is in force by the first clk cycle after its APB access
# completes, and its bounds count from there
APPLY_CYCLES = 1

BYTE_RATE_MAX = 0xFFFF
THROTTLE_EN = 1 << 24
FIGURES = "qos_writes.txt"


def report(dut, text):
    """Log the figures of a case and keep them in its run folder."""
    dut._log.info("%s", text)
    Path(FIGURES).write_text(text + "\n")


async def open_byte_rates(env, ports):
    for port in ports:
        await env.reg_write(f"QOS_BYTE_RATE({port})", BYTE_RATE_MAX)


# Long enough that no generator runs out before it is stopped
RUN_COUNT = 10 ** 7


def port_bytes(bench):
    return [stats.read_bytes + stats.write_bytes for stats in bench.model.stats]


async def window_shares(bench, cycles):
    """Each port's part of the bytes completed over the next `cycles` cycles."""
    before = port_bytes(bench)
    await ClockCycles(bench.dut.clk, cycles)
    moved = [after - start for after, start in zip(port_bytes(bench), before)]
    total = sum(moved) or 1
    return [value / total for value in moved], total / cycles


def weight_shares(quanta):
    return [quantum / sum(quanta) for quantum in quanta]


async def write_quanta(env, quanta):
    for port, quantum in enumerate(quanta):
        await env.reg_write(f"QOS_QUANTUM({port})", quantum)


# Weights. Every port walks row hits of its own bank with half its requests
# writes, so that no port is held by its own R or W channel at the share its
# weight gives it. The byte buckets are open. Shares are those of the bytes
# completed in a window that starts a settling time after the last write.
# Requests are four-line bursts with 48 outstanding. With two-line bursts and
# 24 outstanding every port saw about the same read latency, so each port's
# rate was set by its outstanding requests and not by admission, and the
# ports with the larger quanta had nothing waiting.

SHARE_WEIGHTS = {
    "large": ((256, 128, 256, 128, 256, 128, 256, 128), (128, 256, 128, 256, 128, 256, 128, 256)),
    "small": ((384, 128), (128, 384)),
}
SHARE_TOLERANCE = {"large": 0.03, "small": 0.05}
SHARE_SETTLE = 1000
SHARE_BURST_LINES = 4
SHARE_DEPTH = 48
SHARE_WINDOW = 3000


async def share_windows(dut, name, window=SHARE_WINDOW):
    """Run the load through the four groups of quantum writes and return the bench and the windows."""
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(200000 + 4 * window)
    first, second = SHARE_WEIGHTS[bench.build_name]
    ports = range(build.ports)

    await open_byte_rates(env, ports)
    await write_quanta(env, first)
    streams = row_hit_streams(bench, name, ports, burst_lines=SHARE_BURST_LINES, depth=SHARE_DEPTH)
    tasks = start_all(streams, RUN_COUNT)
    await ClockCycles(dut.clk, SHARE_SETTLE)

    windows = []

    async def measure(label, quanta):
        shares, rate = await window_shares(bench, window)
        windows.append((label, quanta, shares, rate))

    await measure("first weights", first)

    await write_quanta(env, second)
    await ClockCycles(dut.clk, SHARE_SETTLE)
    await measure("second weights", second)

    # Port 0 down to a quantum of zero and back, three writes back to back
    for quantum in (0, 64, second[0]):
        await env.reg_write("QOS_QUANTUM(0)", quantum)
    await ClockCycles(dut.clk, SHARE_SETTLE)
    await measure("port 0 through 0 and 64", second)

    # Every port to 64 and straight back to the first weights
    await write_quanta(env, [64] * build.ports)
    await write_quanta(env, first)
    await ClockCycles(dut.clk, SHARE_SETTLE)
    await measure("every port through 64", first)

    await stop_all(streams, tasks)
    rows = []
    for label, quanta, shares, rate in windows:
        expected = weight_shares(quanta)
        rows.append(f"{label}: {rate:.1f} bytes per cycle, " + ", ".join(
            f"{port}: {share:.1%} ({weight:.1%})" for port, (share, weight) in enumerate(zip(shares, expected))))
    report(dut, f"{name}: port shares (weight shares)\n" + "\n".join(rows) + "\n" + latency_report(bench.model))
    await bench.finish()
    return bench, windows


@cocotb.test()
async def quantum_writes_move_shares(dut):
    bench, windows = await share_windows(dut, "qos-writes-shares")
    tolerance = SHARE_TOLERANCE[bench.build_name]
    for label, quanta, shares, _ in windows:
        expected = weight_shares(quanta)
        off = [port for port in range(bench.build.ports) if abs(shares[port] - expected[port]) > tolerance]
        assert not off, (f"{label}: ports {off} more than {tolerance:.0%} from their weight's share, "
                         + ", ".join(f"{shares[port]:.1%} against {expected[port]:.1%}" for port in off))


# The same load checked against the rule for full queues: every share within
# 2 points of the quantum's share, never drawn toward an even split. Reads
# count at R, so the windows are three times as long to keep the reads a
# port has queued at either end well below those 2 points.

FULL_QUEUE_LIMIT = 0.02
FULL_QUEUE_WINDOW = 3 * SHARE_WINDOW


@cocotb.test()
async def quantum_writes_keep_shares_between_quanta_and_even_split(dut):
    bench, windows = await share_windows(dut, "qos-writes-split", window=FULL_QUEUE_WINDOW)
    for label, quanta, shares, _ in windows:
        expected = weight_shares(quanta)
        off = [port for port in range(bench.build.ports) if abs(shares[port] - expected[port]) > FULL_QUEUE_LIMIT]
        assert not off, (f"{label}: ports {off} more than {FULL_QUEUE_LIMIT:.0%} from their quantum's share, "
                         + ", ".join(f"{shares[port]:.1%} against {expected[port]:.1%}" for port in off))


# Starvation bound from quantum writes. Port 0 is written down to 64 bytes
# while its first request waits, and port 1 is moved between 256 and 512
# bytes while later ones wait. A wait that spans a write counts from the cycle
# the write is in force, with the quanta written.

RAISED_QUANTUM = 512


class QuantaRequest(OneRequest):
    """A starved request with the quanta in force at its start and the writes made while it waited."""

    def __init__(self, kind, line, key):
        super().__init__(kind, line, key)
        self.quanta = None
        self.writes = []

    @property
    def begin(self):
        return self.started if self.kind == "read" else self.last_beat

    @property
    def end(self):
        return self.issued if self.kind == "read" else self.response

    def last_write(self):
        """Cycle in force and quanta of the last write that was in force before the request was done."""
        earlier = [write for write in self.writes if write[0] <= self.end]
        return earlier[-1] if earlier else None

    def start(self):
        """AR handshake or last W beat, or the cycle the last write was in force if that came later."""
        write = self.last_write()
        return self.begin if write is None else max(self.begin, write[0])

    def quanta_in_force(self):
        write = self.last_write()
        return self.quanta if write is None else write[1]


@cocotb.test()
async def starvation_bound_from_quantum_write(dut):
    name = "qos-writes-starved"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    others = [port for port in range(build.ports) if port != STARVED_PORT]
    flipped = others[0]

    quanta, age_cap, write_age_cap = await starvation_settings(env, build.ports)
    reset_quantum = quanta[flipped]
    write_issue_bound = write_age_cap + ISSUE_SLACK

    def bounds(request):
        admission = admission_bound(request.quanta_in_force(), STARVED_PORT)
        if request.kind == "read":
            return read_issue_bound(admission, age_cap)
        return admission + WRITE_COMMIT

    await open_byte_rates(env, others)
    streams = row_hit_streams(bench, name, others)
    targets = starved_targets(bench, rng, others)
    await fill_lines(bench.ports[STARVED_PORT], targets, f"{name}-fill")
    tasks = start_all(streams, RUN_COUNT)
    await ClockCycles(dut.clk, 2000)

    watch = StarvedWatch(dut, env)

    async def write_quantum(request, port, quantum):
        await env.reg_write(f"QOS_QUANTUM({port})", quantum)
        quanta[port] = quantum
        request.writes.append((clock_cycle() + APPLY_CYCLES, list(quanta)))

    done = []
    driver = bench.ports[STARVED_PORT]
    for index, line in enumerate(targets):
        kind = "read" if index % 2 == 0 else "write"
        request = QuantaRequest(kind, line, line_key(env, line))
        request.quanta = list(quanta)
        watch.current = request
        if kind == "read":
            pending = driver.issue_read(line, length=2, ident=index % 4)
        else:
            pending = driver.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=index % 4)

        # Quantum writes right behind the request
        if index == 0:
            await write_quantum(request, STARVED_PORT, STARVED_QUANTUM)
        elif index % 4 == 1:
            await write_quantum(request, flipped, RAISED_QUANTUM)
            await write_quantum(request, flipped, reset_quantum)
        elif index % 4 == 3:
            await write_quantum(request, flipped, RAISED_QUANTUM)
        await pending.wait()
        await wait_issued(dut, request, write_issue_bound)
        done.append(request)
    watch.stop()
    await stop_all(streams, tasks)

    def wait(request):
        return request.end - request.start()

    def written(request):
        write = request.last_write()
        return "" if write is None else f", written and in force {write[0] - request.begin:+d}"

    listing = "\n".join(
        f"{request.kind} 0x{request.line:x}, quanta {request.quanta_in_force()[STARVED_PORT]} and "
        f"{request.quanta_in_force()[flipped]}" + written(request)
        + (f": to RD {wait(request)} (bound {bounds(request)})" if request.kind == "read" else
           f": to B {wait(request)} (bound {bounds(request)}), B to WR {request.issued - request.response}")
        for request in done)
    over = [request for request in done if wait(request) > bounds(request)]
    write_issues = [request.issued - request.response for request in done if request.kind == "write"]
    report(dut, f"{name}: port {STARVED_PORT}'s requests, counted from the AR or last W beat, or from the last "
                f"write in force if later, quanta of ports {STARVED_PORT} and {flipped}\n{listing}\n"
                + latency_report(bench.model))
    await bench.finish()
    assert not over, "requests over the bound: " + ", ".join(
        f"{request.kind} 0x{request.line:x} {wait(request)} against {bounds(request)}" for request in over)
    assert max(write_issues) <= write_issue_bound, (
        f"write waited {max(write_issues)} cycles from B to its WR, bound {write_issue_bound}")


# Caps. Port 0 writes full lines to a new row of one bank each time, so its
# writes pile up in the write queue, and reads back one line in four. B
# comes at admission and the WR at the device comes before the entry is
# freed, so B less WR at each B never exceeds the port's true occupancy.

CAP_BANK = 3
CAP_WQ = 3
CAP_RQ = 4
CAP_WINDOW = 3000


class PileUp(Traffic):
    """One-line writes, each to a row of its own, and a read of an earlier line every fourth request."""

    def __init__(self, driver, name, amap, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.amap = amap
        self.written = []

    def line(self, number):
        return self.amap.address(bank_group=number % 8, bank=CAP_BANK, row=0x300 + number // 8)

    def next_request(self):
        if self.issued % 4 == 3 and self.written:
            address = self.rng.choice(self.written[-32:])
            return self.driver.issue_read(address, length=2, ident=4 + self.issued % 4)
        address = self.line(len(self.written))
        self.written.append(address)
        return self.driver.issue_write(address, self.random_line_data(), length=2, ident=self.issued % 4)


class Occupancy:
    """B less WR of port 0's writes at every B, with the cycle of the B."""

    def __init__(self, env, probe, keys):
        self.samples = []
        self.b = 0
        self.wr = 0
        self.keys = keys
        probe.listeners.append(self._port)
        self.watch = ColumnWatch(env, self._column)

    def _port(self, kind, cycle, _):
        if kind == "b":
            self.b += 1
            self.samples.append((cycle, self.b - self.wr))

    def _column(self, kind, cycle, key):
        if kind == "WR" and key in self.keys:
            self.wr += 1

    def worst(self, start, end=None):
        held = [count for cycle, count in self.samples if cycle >= start and (end is None or cycle <= end)]
        return max(held, default=0)


@cocotb.test()
async def queue_caps_rewritten_under_traffic(dut):
    name = "qos-writes-caps"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(200000)
    others = list(range(1, build.ports))
    reset_caps = build.qcap_reset

    await open_byte_rates(env, range(build.ports))
    await env.reg_write("QOS_QUANTUM(0)", 1024)
    pile = PileUp(bench.ports[0], f"{name}-port0", bench.model.map, depth=24, ids=8)
    keys = {line_key(env, pile.line(number)) for number in range(4096)}
    probe = PortProbe(dut, 0)
    occupancy = Occupancy(env, probe, keys)
    generators = [pile] + row_hit_streams(bench, name, others)
    tasks = start_all(generators, RUN_COUNT)
    await ClockCycles(dut.clk, 2000)
    piled = occupancy.worst(0)

    offset = clock_cycle() - env.cycle
    await env.reg_write("QOS_QCAP(0)", CAP_WQ << 8 | CAP_RQ)
    capped = env.cycle + offset + APPLY_CYCLES
    await ClockCycles(dut.clk, CAP_WINDOW)
    held = occupancy.worst(capped)

    await env.reg_write("QOS_QCAP(0)", reset_caps)
    opened = env.cycle + offset + APPLY_CYCLES
    await ClockCycles(dut.clk, CAP_WINDOW)
    reopened = occupancy.worst(opened)

    # Cap to zero, up to 8 and back to the reset caps, back to back
    for caps in (0, 8 << 8 | 8, reset_caps):
        await env.reg_write("QOS_QCAP(0)", caps)
    await ClockCycles(dut.clk, CAP_WINDOW)
    await stop_all(generators, tasks)
    occupancy.watch.stop()
    probe.stop()

    report(dut, "%s: port 0 held up to %d write-queue entries at the reset caps, %d under WQ_CAP %d, "
                "%d after the caps were reset; %d B in all\n%s" % (name, piled, held, CAP_WQ, reopened,
                occupancy.b, latency_report(bench.model)))
    await bench.finish()
    assert piled > CAP_WQ, f"port 0 held only {piled} write-queue entries before the cap, so the cap was not tested"
    assert held <= CAP_WQ, f"port 0 held {held} write-queue entries after WQ_CAP {CAP_WQ} was written"
    assert reopened > CAP_WQ, f"port 0 held at most {reopened} write-queue entries after the caps were reset"


# Byte bucket. Port 0 walks row hits with one-line requests. A read is
# admitted between its AR and its last R beat and a write between its last W
# beat and its B, so the requests that lie wholly in a window are a lower
# count of the lines admitted in it.

BUCKET_WINDOW = 3000
LOW_BYTE_RATE = 0x0200
LOW_BYTE_BURST = 256


def lines_within(probe, start, end):
    reads = sum(1 for begin, finish, _ in probe.read_log if begin >= start and finish <= end)
    writes = sum(1 for last, response in zip(probe.w_last, probe.b) if last >= start and response <= end)
    return reads + writes


def byte_bound(level, rate, cycles, subchannels):
    """Lines a port may be admitted in `cycles` cycles from a bucket level of `level` bytes."""
    return (level + 64 * (subchannels - 1) + rate / 256 * cycles) / 64


async def bucket_window(env, offset, apply=APPLY_CYCLES):
    """First and last cycle of a window that starts once the last write is in force."""
    start = env.cycle + offset + apply
    await ClockCycles(env.dut.clk, BUCKET_WINDOW + apply)
    return start, env.cycle + offset


@cocotb.test()
async def byte_bucket_rewritten_under_traffic(dut):
    name = "qos-writes-bytes"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(200000)
    reset_burst = (await env.reg_read("QOS_BYTE_BURST(0)")) & 0xFFFF

    await open_byte_rates(env, range(build.ports))
    streams = row_hit_streams(bench, name, range(build.ports), burst_lines=1)
    probe = PortProbe(dut, 0)
    offset = clock_cycle() - env.cycle
    tasks = start_all(streams, RUN_COUNT)
    await ClockCycles(dut.clk, 2000)
    start, end = await bucket_window(env, offset, apply=0)
    open_lines = lines_within(probe, start, end)

    await env.reg_write("QOS_BYTE_BURST(0)", LOW_BYTE_BURST)
    await env.reg_write("QOS_BYTE_RATE(0)", LOW_BYTE_RATE)
    start, end = await bucket_window(env, offset)
    low_lines = lines_within(probe, start, end)
    low_bound = byte_bound(LOW_BYTE_BURST, LOW_BYTE_RATE, end - start + 1, build.subchannels)

    await env.reg_write("QOS_BYTE_RATE(0)", BYTE_RATE_MAX)
    await env.reg_write("QOS_BYTE_BURST(0)", reset_burst)
    start, end = await bucket_window(env, offset)
    raised_lines = lines_within(probe, start, end)
    raised_floor = byte_bound(reset_burst, LOW_BYTE_RATE, end - start + 1, build.subchannels)

    # Burst and rate to zero and back, back to back
    for register, value in (("QOS_BYTE_BURST(0)", 0), ("QOS_BYTE_RATE(0)", 0), ("QOS_BYTE_RATE(0)", LOW_BYTE_RATE),
                            ("QOS_BYTE_BURST(0)", reset_burst), ("QOS_BYTE_RATE(0)", BYTE_RATE_MAX)):
        await env.reg_write(register, value)
    await ClockCycles(dut.clk, BUCKET_WINDOW)
    await stop_all(streams, tasks)
    probe.stop()

    report(dut, "%s: port 0 lines per %d-cycle window: %d open, %d at rate 0x%04x and burst %d (bound %.1f), "
                "%d after the reset burst and open rate\n%s" % (name, BUCKET_WINDOW, open_lines, low_lines,
                LOW_BYTE_RATE, LOW_BYTE_BURST, low_bound, raised_lines, latency_report(bench.model)))
    await bench.finish()
    assert open_lines > low_bound, f"port 0 completed only {open_lines} lines with an open bucket"
    assert low_lines <= low_bound, f"port 0 was admitted at least {low_lines} lines, bound {low_bound:.1f}"
    assert raised_lines > raised_floor, (
        f"port 0 completed only {raised_lines} lines after its rate was raised, no more than the low rate allows")


# ACT bucket. Port 0 reads lines that alternate between two rows of each bank
# it uses, so every read takes an ACT. Its rows are its own, so the device's
# ACTs to them are the port's ACTs.

LOW_ACT_RATE = 0x0100
LOW_ACT_BURST = 2
ACT_ROWS = (0x200, 0x201)
ACT_BANK = 2


class Misses(Traffic):
    def __init__(self, driver, name, amap, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.amap = amap

    def next_request(self):
        return self.driver.issue_read(miss_line(self.amap, self.issued), length=2, ident=self.ident())


def miss_line(amap, number):
    row = ACT_ROWS[(number // 8) % 2]
    return amap.address(bank_group=number % 8, bank=ACT_BANK, row=row, column=(number // 16) % 4)


@cocotb.test()
async def act_bucket_rewritten_under_traffic(dut):
    name = "qos-writes-acts"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(300000)
    others = list(range(1, build.ports))
    reset_burst = (await env.reg_read("QOS_ACT_BURST(0)")) & 0xFF
    reset_rate = (await env.reg_read("QOS_ACT_RATE(0)")) & 0xFFFF
    throttle = await env.reg_read("THROTTLE")
    await env.reg_write("THROTTLE", throttle & ~THROTTLE_EN)

    acts = []

    def row_event(kind, cycle, key):
        if kind == "ACT" and key[3] == ACT_BANK and key[4] in ACT_ROWS and key[1] == 0:
            acts.append(cycle)

    await open_byte_rates(env, range(build.ports))
    count_before = await env.reg_read("QOS_ACT_COUNT(0)")
    watch = ColumnWatch(env, row_event, rows=True)
    await fill_lines(bench.ports[0], [miss_line(bench.model.map, number) for number in range(64)], f"{name}-fill")
    misses = Misses(bench.ports[0], f"{name}-port0", bench.model.map, depth=8, ids=8)
    generators = [misses] + row_hit_streams(bench, name, others)
    offset = clock_cycle() - env.cycle
    tasks = start_all(generators, RUN_COUNT)
    await ClockCycles(dut.clk, 2000)

    def acts_within(start, end):
        return sum(1 for cycle in acts if start <= cycle <= end)

    start, end = await bucket_window(env, offset, apply=0)
    open_acts = acts_within(start, end)

    await env.reg_write("QOS_ACT_BURST(0)", LOW_ACT_BURST)
    await env.reg_write("QOS_ACT_RATE(0)", LOW_ACT_RATE)
    start, end = await bucket_window(env, offset)
    low_acts = acts_within(start, end)
    # ACTs past the pick when the write lands are still debited
    low_bound = max(LOW_ACT_BURST, 3 * build.subchannels) + LOW_ACT_RATE / 65536 * (end - start + 1)

    await env.reg_write("QOS_ACT_RATE(0)", reset_rate)
    await env.reg_write("QOS_ACT_BURST(0)", reset_burst)
    start, end = await bucket_window(env, offset)
    raised_acts = acts_within(start, end)
    raised_floor = max(LOW_ACT_BURST, 3 * build.subchannels) + LOW_ACT_RATE / 65536 * (end - start + 1)

    # Rate and burst to zero and back, back to back
    for register, value in (("QOS_ACT_RATE(0)", 0), ("QOS_ACT_BURST(0)", 0), ("QOS_ACT_RATE(0)", LOW_ACT_RATE),
                            ("QOS_ACT_BURST(0)", reset_burst), ("QOS_ACT_RATE(0)", reset_rate)):
        await env.reg_write(register, value)
    await ClockCycles(dut.clk, BUCKET_WINDOW)
    await stop_all(generators, tasks)
    await bench.finish()
    watch.stop()
    counted = (await env.reg_read("QOS_ACT_COUNT(0)")) - count_before

    report(dut, "%s: port 0 ACTs per %d-cycle window: %d open, %d at rate 0x%04x and burst %d (bound %.1f), "
                "%d after the reset rate and burst; QOS_ACT_COUNT %d, device %d\n%s" % (name, BUCKET_WINDOW,
                open_acts, low_acts, LOW_ACT_RATE, LOW_ACT_BURST, low_bound, raised_acts, counted, len(acts),
                latency_report(bench.model)))
    assert open_acts > low_bound, f"port 0 took only {open_acts} ACTs with the reset bucket"
    assert low_acts <= low_bound, f"port 0 took {low_acts} ACTs, bound {low_bound:.1f}"
    assert raised_acts > raised_floor, (
        f"port 0 took only {raised_acts} ACTs after its rate was raised, no more than the low rate allows")
    assert counted == len(acts), f"QOS_ACT_COUNT(0) rose by {counted}, the device saw {len(acts)} ACTs of port 0"


# Latency class. Port 1 starts as the latency-class port and port 0 carries
# load. With 16 of port 1's reads queued, LAT_PORT moves to port 0 and the two
# swap roles. Then LAT_EN is cleared and set again with nothing between the
# writes. The target holds for reads that start once the new setting is in
# force and the port has nothing else outstanding.

FIRST_LAT_PORT = 1
SECOND_LAT_PORT = 0
LAT_WINDOW = 6000
QUEUED_READS = 16
MIN_LAT_READS = 30


class LatencyWindow:
    """The latency-class reads of one port that start at or after a cycle."""

    def __init__(self, probe, label):
        self.probe = probe
        self.label = label
        self.start = None
        self.end = None

    def reads(self):
        return [(finish - begin, address) for begin, finish, address in self.probe.read_log
                if begin >= self.start and finish <= self.end]


def load_traffic(bench, name, port, lines):
    return RandomTraffic(bench.ports[port], f"{name}-load{port}", lines, depth=16, ids=8)


def latency_traffic(bench, name, port, lines):
    return LatencyReads(bench.ports[port], f"{name}-lat{port}", lines, write_fraction=0.0, narrow_fraction=0.0,
                        depth=2)


class LatencyLoad:
    """Random load on the load ports and on port 0, and port 1's latency-class reads, all started."""

    def __init__(self, bench, name, lines, load_ports):
        self.generators = [load_traffic(bench, name, port, lines) for port in load_ports]
        self.tasks = start_all(self.generators, RUN_COUNT)
        self.shifting = load_traffic(bench, name, SECOND_LAT_PORT, lines)
        self.shifting_task = cocotb.start_soon(self.shifting.run(count=RUN_COUNT))
        self.first_reads = latency_traffic(bench, name, FIRST_LAT_PORT, lines)
        self.first_task = cocotb.start_soon(self.first_reads.run(count=RUN_COUNT))


@cocotb.test()
async def latency_class_moved_and_toggled(dut):
    name = "qos-writes-latency"
    bench = await Bench(dut, name).start(ctrl={"LAT_EN": 1, "LAT_PORT": FIRST_LAT_PORT})
    env = bench.env
    build = bench.build
    env.watchdog(300000)
    rng = random.Random(named_seed(name))
    load_ports = [port for port in range(build.ports) if port not in (FIRST_LAT_PORT, SECOND_LAT_PORT)]

    lines = spread_lines(bench, rng, 192, rows=(0x700, 0x701, 0x702, 0x703))
    queued = [bench.model.map.address(subchannel=number % build.subchannels, bank_group=number % 8, bank=2,
                                      row=0x780 + number) for number in range(QUEUED_READS)]
    await fill_lines(bench.ports[0], lines + queued, f"{name}-fill")
    await open_byte_rates(env, load_ports + [SECOND_LAT_PORT])

    traffic = LatencyLoad(bench, name, lines, load_ports)
    probes = {port: PortProbe(dut, port) for port in (FIRST_LAT_PORT, SECOND_LAT_PORT)}
    offset = clock_cycle() - env.cycle
    await ClockCycles(dut.clk, 1000)

    windows = []
    first = LatencyWindow(probes[FIRST_LAT_PORT], f"port {FIRST_LAT_PORT} from the start")
    first.start = env.cycle + offset
    await ClockCycles(dut.clk, LAT_WINDOW)
    first.end = env.cycle + offset
    windows.append(first)

    # Port 1 queues misses behind its latency-class reads, then loses the class
    traffic.first_reads.stop()
    pile = [bench.ports[FIRST_LAT_PORT].issue_read(line, ident=8 + number % 8)
            for number, line in enumerate(queued)]
    await ClockCycles(dut.clk, 24)
    await env.reg_write("CTRL", env.ctrl_value({"LAT_EN": 1, "LAT_PORT": SECOND_LAT_PORT}))
    moved = env.cycle
    traffic.shifting.stop()
    await traffic.first_task
    for request in pile:
        await request.wait()
    pile_cycles = env.cycle - moved
    await traffic.shifting_task
    await open_byte_rates(env, [FIRST_LAT_PORT])
    swapped = load_traffic(bench, name, FIRST_LAT_PORT, lines)
    swapped_task = cocotb.start_soon(swapped.run(count=RUN_COUNT))

    second_reads = latency_traffic(bench, name, SECOND_LAT_PORT, lines)
    second = LatencyWindow(probes[SECOND_LAT_PORT], f"port {SECOND_LAT_PORT} after the move")
    second.start = max(env.cycle, moved + APPLY_CYCLES) + offset
    second_task = cocotb.start_soon(second_reads.run(count=RUN_COUNT))
    await ClockCycles(dut.clk, LAT_WINDOW)
    second.end = env.cycle + offset
    windows.append(second)

    # LAT_EN off and on again, two writes back to back
    await env.reg_write("CTRL", env.ctrl_value({"LAT_EN": 0, "LAT_PORT": SECOND_LAT_PORT}))
    cleared = env.cycle
    await env.reg_write("CTRL", env.ctrl_value({"LAT_EN": 1, "LAT_PORT": SECOND_LAT_PORT}))
    toggled = env.cycle
    third = LatencyWindow(probes[SECOND_LAT_PORT], f"port {SECOND_LAT_PORT} after LAT_EN off and on")
    # Reads started while the class was off may still be queued as ordinary ones
    await ClockCycles(dut.clk, APPLY_CYCLES)
    outstanding = [request for request in bench.ports[SECOND_LAT_PORT].requests if not request.done.is_set()]
    for request in outstanding:
        await request.wait()
    third.start = env.cycle + offset
    await ClockCycles(dut.clk, LAT_WINDOW)
    third.end = env.cycle + offset
    windows.append(third)

    second_reads.stop()
    await second_task
    swapped.stop()
    await swapped_task
    await stop_all(traffic.generators, traffic.tasks)
    for probe in probes.values():
        probe.stop()

    bound = TARGET_CYCLES + abo_recovery_cycles(env)
    alerts = sum(len(device.alerts) for device in env.dev)
    rows = []
    for window in windows:
        reads = window.reads()
        worst = max(reads, default=(0, 0))
        rows.append(f"{window.label}: {len(reads)} reads, worst {worst[0]} cycles (0x{worst[1]:x})")
    report(dut, "%s: bound %d, %d alerts, port %d's %d queued misses done %d cycles after the move, "
                "LAT_EN cleared and set within %d cycles\n%s\n%s" % (
                    name, bound, alerts, FIRST_LAT_PORT, QUEUED_READS, pile_cycles, toggled - cleared,
                    "\n".join(rows), latency_report(bench.model)))
    await bench.finish()
    for window in windows:
        reads = window.reads()
        assert len(reads) >= MIN_LAT_READS, f"{window.label}: only {len(reads)} latency-class reads measured"
        worst, address = max(reads)
        assert worst <= bound, f"{window.label}: read of 0x{address:x} took {worst} cycles, bound {bound}"


# The latency class leaves a port that has no ACT token while its misses are
# queued. Those reads keep their class, but a read that misses reserves its
# bank only while its own port has a token, so the new latency-class port
# must still get ACTs into the same banks, within the latency-class target.

HELD_READS = 4
HELD_BANK = 1
HELD_WINDOW = 3000
DRAIN_LIMIT = 20000


def where(bench, transaction):
    place = bench.model.map.decode(transaction.address)
    return (f"{transaction.kind} 0x{transaction.address:x} (sc{place.subchannel} r{place.rank} "
            f"bg{place.bank_group} b{place.bank} row 0x{place.row:x})")


@cocotb.test()
async def latency_class_leaves_port_without_act_tokens(dut):
    name = "qos-writes-latency-tokens"
    bench = await Bench(dut, name).start(ctrl={"LAT_EN": 1, "LAT_PORT": FIRST_LAT_PORT})
    env = bench.env
    build = bench.build
    env.watchdog(300000)
    rng = random.Random(named_seed(name))
    amap = bench.model.map
    load_ports = [port for port in range(build.ports) if port not in (FIRST_LAT_PORT, SECOND_LAT_PORT)]
    reset_burst = (await env.reg_read(f"QOS_ACT_BURST({FIRST_LAT_PORT})")) & 0xFF
    reset_rate = (await env.reg_read(f"QOS_ACT_RATE({FIRST_LAT_PORT})")) & 0xFFFF

    lines = spread_lines(bench, rng, 192, rows=(0x700, 0x701, 0x702, 0x703))
    held = [amap.address(bank_group=group, bank=HELD_BANK, row=0x780) for group in range(HELD_READS)]
    victims = [amap.address(bank_group=group, bank=HELD_BANK, row=0x7C0 + number % 2, column=number // 2)
               for group in range(HELD_READS) for number in range(16)]
    await fill_lines(bench.ports[0], lines + held + victims, f"{name}-fill")
    await open_byte_rates(env, load_ports + [SECOND_LAT_PORT])

    traffic = LatencyLoad(bench, name, lines, load_ports)
    probe = PortProbe(dut, SECOND_LAT_PORT)
    offset = clock_cycle() - env.cycle
    await ClockCycles(dut.clk, 1000)
    traffic.first_reads.stop()
    await traffic.first_task

    # Port 1 loses its ACT tokens, queues misses as the latency class, then loses the class
    await env.reg_write(f"QOS_ACT_BURST({FIRST_LAT_PORT})", 0)
    await env.reg_write(f"QOS_ACT_RATE({FIRST_LAT_PORT})", 0)
    pending = [bench.ports[FIRST_LAT_PORT].issue_read(line, ident=8 + number) for number, line in enumerate(held)]
    await ClockCycles(dut.clk, 48)
    await env.reg_write("CTRL", env.ctrl_value({"LAT_EN": 1, "LAT_PORT": SECOND_LAT_PORT}))
    moved = env.cycle

    # Port 0's load must drain before its reads are measured as the latency class
    traffic.shifting.stop()
    drained = await wait_for(dut, traffic.shifting_task.done, DRAIN_LIMIT, step=100)
    stuck = [] if drained else [where(bench, item) for item in bench.model.outstanding(SECOND_LAT_PORT)]
    window = LatencyWindow(probe, f"port {SECOND_LAT_PORT} in the banks of port {FIRST_LAT_PORT}'s held misses")
    reads = None
    if drained:
        reads = latency_traffic(bench, name, SECOND_LAT_PORT, victims)
        window.start = max(env.cycle, moved + APPLY_CYCLES) + offset
        reads_task = cocotb.start_soon(reads.run(count=RUN_COUNT))
        await ClockCycles(dut.clk, HELD_WINDOW)
        window.end = env.cycle + offset
    answered_early = sum(1 for request in pending if request.done.is_set())

    await env.reg_write(f"QOS_ACT_RATE({FIRST_LAT_PORT})", reset_rate)
    await env.reg_write(f"QOS_ACT_BURST({FIRST_LAT_PORT})", reset_burst)
    restored = env.cycle
    for request in pending:
        await request.wait()
    held_cycles = env.cycle - restored
    await traffic.shifting_task
    released_cycles = env.cycle - restored
    if reads is not None:
        reads.stop()
        await reads_task
    await stop_all(traffic.generators, traffic.tasks)
    probe.stop()

    bound = TARGET_CYCLES + abo_recovery_cycles(env)
    measured = window.reads() if drained else []
    worst = max(measured, default=(0, 0))
    figures = [f"{name}: {answered_early} of port {FIRST_LAT_PORT}'s {HELD_READS} held misses answered before "
               f"its tokens came back, the rest {held_cycles} cycles after"]
    if drained:
        figures.append(f"{window.label}: {len(measured)} reads, worst {worst[0]} cycles (0x{worst[1]:x}), "
                       f"bound {bound}")
    else:
        figures.append(f"port {SECOND_LAT_PORT}'s load not answered {DRAIN_LIMIT} cycles after the move, "
                       f"all answered {released_cycles} cycles after port {FIRST_LAT_PORT}'s tokens came back; "
                       f"outstanding then: " + ", ".join(stuck))
    report(dut, "\n".join(figures) + "\n" + latency_report(bench.model))
    await bench.finish()
    assert drained, (f"port {SECOND_LAT_PORT}'s requests waited on port {FIRST_LAT_PORT}'s held misses: "
                     + ", ".join(stuck))
    assert answered_early == 0, f"{answered_early} of port {FIRST_LAT_PORT}'s misses were served without ACT tokens"
    assert len(measured) >= MIN_LAT_READS, f"{window.label}: only {len(measured)} latency-class reads measured"
    assert worst[0] <= bound, f"{window.label}: read of 0x{worst[1]:x} took {worst[0]} cycles, bound {bound}"
