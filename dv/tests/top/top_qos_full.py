"""Admission with both queues full: shares, a throttled port at its cap, and reserve and interval writes."""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_model import LINE_BYTES, BurstType
from tb.vt_probe import ColumnWatch, PortProbe, clock_cycle, line_key
from tb.vt_traffic import Bench, RandomTraffic, Traffic, fill_lines, latency_report, named_seed
from top_abo import start_all, stop_all
from top_qos import (ISSUE_SLACK, STARVED_PORT, STARVED_QUANTUM, WRITE_COMMIT, OneRequest, StarvedWatch,
                     admission_bound, read_issue_bound, row_hit_streams, starvation_settings, starved_targets,
                     wait_issued)
from top_queue import hold_acts, miss_lines, preload_zero, probe_line, quiet_bench, release_acts

BYTE_RATE_MAX = 0xFFFF
THROTTLE_EN = 1 << 24
RUN_COUNT = 10 ** 7
SHARE_LIMIT = 0.02
FIGURES = "qos_full.txt"

# A register write is in force by the first clk cycle after its APB access
APPLY_CYCLES = 1


def report(dut, text):
    dut._log.info("%s", text)
    Path(FIGURES).write_text(text + "\n")


def port_bytes(bench):
    return [stats.read_bytes + stats.write_bytes for stats in bench.model.stats]


def quantum_shares(quanta, ports):
    total = sum(quanta[port] for port in ports)
    return {port: quanta[port] / total for port in ports}


def measured_shares(moved, ports):
    total = sum(moved[port] for port in ports) or 1
    return {port: moved[port] / total for port in ports}


def share_rows(quanta, moved, ports, cycles):
    expected = quantum_shares(quanta, ports)
    shares = measured_shares(moved, ports)
    rows = ["port  quantum  quantum share  bytes/cycle  share  off (points)"]
    for port in ports:
        rows.append(f"{port:>4} {quanta[port]:>8} {expected[port]:>14.1%} {moved[port] / cycles:>12.2f} "
                    f"{shares[port]:>6.1%} {100 * (shares[port] - expected[port]):>+13.1f}")
    return rows


def shares_off(quanta, moved, ports):
    expected = quantum_shares(quanta, ports)
    shares = measured_shares(moved, ports)
    return [port for port in ports if abs(shares[port] - expected[port]) > SHARE_LIMIT]


def occupancy_slack(bench, moved, ports):
    """Points a share can move by the reads a port has in the read queues at either end of the window."""
    build = bench.build
    held = build.rq_depth * build.subchannels * LINE_BYTES
    return 100 * held / (sum(moved[port] for port in ports) or 1)


async def open_byte_rates(env, ports):
    for port in ports:
        await env.reg_write(f"QOS_BYTE_RATE({port})", BYTE_RATE_MAX)


async def write_quanta(env, quanta):
    for port, quantum in enumerate(quanta):
        await env.reg_write(f"QOS_QUANTUM({port})", quantum)


# Shares with both queues full. Every port walks row hits of its own bank in
# four-line bursts, half of them writes, and keeps 48 requests outstanding.
# The AXI limits of 32 reads and 16 writes then leave even the port with the
# largest quantum more lines in flight than the queues hold. Reads count at their
# last R beat and writes at B, which comes at admission. A read sits in the
# queue between admission and R, so we measure over windows long enough that
# the read queues' whole depth is a small part of the bytes moved.

FULL_QUANTA = {
    "large": (384, 128, 256, 128, 384, 256, 128, 256),
    "small": (128, 320),
}
FULL_DEPTH = 48
FULL_BURST_LINES = 4
FULL_SETTLE = 2000
FULL_WINDOW = {"large": 12000, "small": 16000}


@cocotb.test()
async def shares_under_full_queues(dut):
    name = "qos-full-shares"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    quanta = FULL_QUANTA[bench.build_name]
    window = FULL_WINDOW[bench.build_name]
    env.watchdog(FULL_SETTLE + 2 * window + 60000)
    ports = list(range(build.ports))

    await open_byte_rates(env, ports)
    await write_quanta(env, quanta)
    streams = row_hit_streams(bench, name, ports, burst_lines=FULL_BURST_LINES, depth=FULL_DEPTH)
    tasks = start_all(streams, RUN_COUNT)
    await ClockCycles(dut.clk, FULL_SETTLE)

    halves = []
    for _ in range(2):
        before = port_bytes(bench)
        await ClockCycles(dut.clk, window)
        halves.append([after - start for after, start in zip(port_bytes(bench), before)])
    await stop_all(streams, tasks)
    moved = [first + second for first, second in zip(*halves)]

    rows = share_rows(quanta, moved, ports, 2 * window)
    for index, half in enumerate(halves):
        shares = measured_shares(half, ports)
        rows.append(f"window {index + 1} of {window} cycles: " + ", ".join(
            f"{port}: {shares[port]:.1%}" for port in ports))
    slack = occupancy_slack(bench, moved, ports)
    report(dut, f"{name}: shares of the bytes admitted in {2 * window} cycles, "
                f"{sum(moved) / (2 * window):.1f} bytes per cycle, read-queue depth {slack:.2f} points\n"
                + "\n".join(rows) + "\n" + latency_report(bench.model))
    await bench.finish()
    off = shares_off(quanta, moved, ports)
    shares = measured_shares(moved, ports)
    expected = quantum_shares(quanta, ports)
    assert not off, (f"ports {off} more than {SHARE_LIMIT:.0%} from their quantum's share: " + ", ".join(
        f"{shares[port]:.1%} against {expected[port]:.1%}" for port in off))


# A throttled port at a small read-queue cap among backlogged ports. Port 1
# reads lines in rows of its own, nearly every read a miss, with ACT tokens
# for one ACT in 256 cycles and RQ_CAP 8, so it sits at its cap with misses
# it cannot issue while its turns come round at a large quantum. It sends no
# writes, because a held write past WR_AGE_CAP would start write drains that
# wait for its tokens, and the issue bound does not cover that.
# Port 0 sends one request at a time at quantum 64 and measures its waits as
# top_qos::starvation_bound_at_minimum_weight does. The other ports stream
# row hits at unequal quanta, and their shares are taken over their own
# bytes, since the throttled and the starved port get far less than their
# quanta. The shares are counted over the starved requests and at least the
# window of the share case.

THROTTLED_PORT = 1
THROTTLED_QUANTUM = 512
THROTTLED_RQ_CAP = 8
THROTTLED_ACT_RATE = 0x0100
THROTTLED_ACT_BURST = 2
BACKLOGGED_QUANTA = (384, 128, 256, 128, 384, 256)


class RowMisses(Traffic):
    """One-line reads, sixteen to a row in one bank, so nearly every read is a miss."""

    def __init__(self, driver, name, amap, subchannels, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.amap = amap
        self.subchannels = subchannels

    def line(self, number):
        return self.amap.address(subchannel=number % self.subchannels, bank_group=(number // 2) % 8, bank=1,
                                 row=0x500 + number // 16, column=number % 64)

    def next_request(self):
        return self.driver.issue_read(self.line(self.issued), length=2, ident=self.ident())


@cocotb.test()
async def throttled_port_at_cap_keeps_bound_and_shares(dut):
    name = "qos-full-throttled"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(900000)
    rng = random.Random(named_seed(name))
    backlogged = [port for port in range(build.ports) if port not in (STARVED_PORT, THROTTLED_PORT)]
    throttle = await env.reg_read("THROTTLE")
    await env.reg_write("THROTTLE", throttle & ~THROTTLE_EN)

    # Quanta, caps and buckets
    await env.reg_write(f"QOS_QUANTUM({STARVED_PORT})", STARVED_QUANTUM)
    await env.reg_write(f"QOS_QUANTUM({THROTTLED_PORT})", THROTTLED_QUANTUM)
    quanta = {}
    for port, quantum in zip(backlogged, BACKLOGGED_QUANTA):
        await env.reg_write(f"QOS_QUANTUM({port})", quantum)
        quanta[port] = quantum
    await open_byte_rates(env, backlogged + [THROTTLED_PORT])
    await env.reg_write(f"QOS_QCAP({THROTTLED_PORT})", (build.qcap_reset & ~0x7F) | THROTTLED_RQ_CAP)
    await env.reg_write(f"QOS_ACT_BURST({THROTTLED_PORT})", THROTTLED_ACT_BURST)
    await env.reg_write(f"QOS_ACT_RATE({THROTTLED_PORT})", THROTTLED_ACT_RATE)
    all_quanta, age_cap, write_age_cap = await starvation_settings(env, build.ports)
    admission = admission_bound(all_quanta, STARVED_PORT)
    read_bound = read_issue_bound(admission, age_cap)
    commit_bound = admission + WRITE_COMMIT
    write_issue_bound = write_age_cap + ISSUE_SLACK

    # Load
    streams = (row_hit_streams(bench, name, backlogged, burst_lines=FULL_BURST_LINES, depth=FULL_DEPTH)
               if backlogged else [])
    misses = RowMisses(bench.ports[THROTTLED_PORT], f"{name}-throttled", bench.model.map, build.subchannels,
                       depth=FULL_DEPTH, ids=8)
    hosts = backlogged or [THROTTLED_PORT]
    targets = starved_targets(bench, rng, hosts)
    await fill_lines(bench.ports[STARVED_PORT], targets, f"{name}-fill-starved")
    generators = streams + [misses]
    tasks = start_all(generators, RUN_COUNT)
    await ClockCycles(dut.clk, FULL_SETTLE)

    # Starved requests, with the shares measured over the same time
    before = port_bytes(bench)
    started = env.cycle
    watch = StarvedWatch(dut, env)
    done = []
    driver = bench.ports[STARVED_PORT]
    for index, line in enumerate(targets):
        kind = "read" if index % 2 == 0 else "write"
        request = OneRequest(kind, line, line_key(env, line))
        watch.current = request
        if kind == "read":
            await driver.read(line, length=2, ident=index % 4)
        else:
            await driver.write(line, rng.randbytes(LINE_BYTES), length=2, ident=index % 4)
        await wait_issued(dut, request, write_issue_bound)
        done.append(request)
    watch.stop()
    window = FULL_WINDOW[bench.build_name]
    if env.cycle - started < window:
        await ClockCycles(dut.clk, window - (env.cycle - started))
    elapsed = env.cycle - started
    moved = [after - start for after, start in zip(port_bytes(bench), before)]
    await stop_all(generators, tasks)

    reads = [request.issued - request.started for request in done if request.kind == "read"]
    commits = [request.response - request.last_beat for request in done if request.kind == "write"]
    write_issues = [request.issued - request.response for request in done if request.kind == "write"]
    rows = share_rows(quanta, moved, backlogged, elapsed) if backlogged else []
    slack = occupancy_slack(bench, moved, backlogged) if backlogged else 0.0
    report(dut, f"{name}: port {THROTTLED_PORT} at quantum {THROTTLED_QUANTUM}, RQ_CAP {THROTTLED_RQ_CAP}, ACT rate "
                f"0x{THROTTLED_ACT_RATE:04x} and burst {THROTTLED_ACT_BURST}, {moved[THROTTLED_PORT] / elapsed:.2f} "
                f"bytes per cycle; port {STARVED_PORT} at quantum {STARVED_QUANTUM}: read AR to RD worst "
                f"{max(reads)} (bound {read_bound}), last W to B worst {max(commits)} (bound {commit_bound}), "
                f"B to WR worst {max(write_issues)} (bound {write_issue_bound}); shares of the backlogged "
                f"ports over {elapsed} cycles, read-queue depth {slack:.2f} points\n"
                + "\n".join(rows) + "\n" + latency_report(bench.model))
    await bench.finish()
    assert max(reads) <= read_bound, f"starved read waited {max(reads)} cycles for its RD, bound {read_bound}"
    assert max(commits) <= commit_bound, f"starved write waited {max(commits)} cycles for B, bound {commit_bound}"
    assert max(write_issues) <= write_issue_bound, (
        f"starved write waited {max(write_issues)} cycles from B to its WR, bound {write_issue_bound}")
    if backlogged:
        off = shares_off(quanta, moved, backlogged)
        shares = measured_shares(moved, backlogged)
        expected = quantum_shares(quanta, backlogged)
        assert not off, (f"ports {off} more than {SHARE_LIMIT:.0%} from their quantum's share of the backlogged "
                         "ports: " + ", ".join(f"{shares[port]:.1%} against {expected[port]:.1%}" for port in off))


# Read-queue limits seen from AR and R. Port 0 has no ACT token, so its
# misses stay in the read queue of subchannel 0, and behind them it reads
# hits to a row that port 1 opened, one at a time. A hit comes back only if
# it was admitted, so each write of the limit shows as hits that return or
# stop. The other ports write into subchannel 0 and read and write in
# subchannel 1, which leaves the free count of the read queue of subchannel 0
# to port 0 alone. Refresh is pushed out so the row stays open.

PHASE_CYCLES = 2500
HIT_IDS = 4


class HitReads:
    """Port 0's hits to the probe row, one outstanding at a time, with their AR and R cycles."""

    def __init__(self, bench, port, lines):
        self.driver = bench.ports[port]
        self.lines = lines
        self.probe = PortProbe(bench.dut, port)
        self.stopped = False
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        number = 0
        while not self.stopped:
            await self.driver.read(self.lines[number % len(self.lines)], length=2, ident=number % HIT_IDS)
            number += 1

    def returned(self, first, last):
        """(AR, R) of the hits whose last R beat came in [first, last]."""
        hits = {line - line % LINE_BYTES for line in self.lines}
        return [(begin, finish) for begin, finish, address in self.probe.read_log
                if first <= finish <= last and address - address % LINE_BYTES in hits]


def side_load(bench, name, ports):
    """Writes into the banks port 0 does not use in subchannel 0, reads and writes in subchannel 1."""
    amap = bench.model.map
    build = bench.build
    generators = []
    for port in ports:
        writes = [amap.address(subchannel=0, rank=port % build.ranks, bank_group=group, bank=3,
                               row=0x600 + port, column=column) for group in range(8) for column in range(0, 64, 8)]
        generators.append(RandomTraffic(bench.ports[port], f"{name}-writes{port}", writes, write_fraction=1.0,
                                        partial_fraction=0.0, narrow_fraction=0.0, depth=4, ids=4))
        if build.subchannels > 1:
            mixed = [amap.address(subchannel=1, rank=port % build.ranks, bank_group=group, bank=port % 4,
                                  row=0x600 + port, column=column)
                     for group in range(8) for column in range(0, 64, 8)]
            generators.append(RandomTraffic(bench.ports[port], f"{name}-mixed{port}", mixed, write_fraction=0.5,
                                            partial_fraction=0.0, narrow_fraction=0.0, depth=8, ids=4))
    return generators


def stuck_lines(bench, count):
    """Misses in subchannel 0, each in another bank than the probe row and the side load's writes."""
    return [line for line in miss_lines(bench, 0, count + count // 3 + 8)
            if bench.model.map.decode(line).bank != 3][:count]


def queue_misses(bench, port, lines, count):
    """Queue `count` read-queue entries, two reads of one line per FIXED burst, so the AXI read limit is no bound."""
    driver = bench.ports[port]
    for index, line in enumerate(lines[:(count + 1) // 2]):
        beats = min(2, count - 2 * index)
        driver.issue_read(line, length=beats, burst=BurstType.FIXED, ident=8 + index % 8)


class Phase:
    def __init__(self, label, start, flows):
        self.label = label
        self.start = start
        self.end = None
        self.flows = flows
        self.hits = []


async def limit_phases(bench, name, held, steps, ctrl=None):
    """Run the stuck misses, the hit reads and each step's register write, one phase per step.

    `steps` is a list of (label, register, value, flows), where flows tells
    whether port 0's hits must come back once the write is in force.
    """
    env = bench.env
    dut = bench.dut
    build = bench.build
    port, opener = 0, 1
    quanta, age_cap, _ = await starvation_settings(env, build.ports)
    read_bound = read_issue_bound(admission_bound(quanta, port), age_cap)

    opened = probe_line(bench, 0, 0)
    hits = [probe_line(bench, 0, column) for column in range(1, 9)]
    misses = stuck_lines(bench, (held + 1) // 2)
    preload_zero(bench, [opened] + hits + misses)
    await bench.ports[opener].read(opened, length=2)
    await hold_acts(env, port)

    load_ports = [other for other in range(build.ports) if other != port]
    generators = side_load(bench, name, load_ports)
    tasks = start_all(generators, RUN_COUNT)
    queue_misses(bench, port, misses, held)
    await ClockCycles(dut.clk, 400)

    hit_keys = {line_key(env, line) for line in hits}
    issued = []
    column_watch = ColumnWatch(env, lambda kind, cycle, key: issued.append(cycle)
                               if kind == "RD" and key in hit_keys else None)
    reads = HitReads(bench, port, hits)
    reads.start()
    offset = clock_cycle() - env.cycle
    phases = []
    for label, register, value, flows in steps:
        if register is not None:
            await env.reg_write(register, value)
        phase = Phase(label, env.cycle + offset + APPLY_CYCLES, flows)
        await ClockCycles(dut.clk, PHASE_CYCLES)
        phase.end = env.cycle + offset
        phases.append(phase)
    for phase in phases:
        phase.hits = reads.returned(phase.start, phase.end)
    column_watch.stop()
    dut._log.info("%s: phases before the held misses are released, %d RD of the hits at the device\n%s", name,
                  len(issued), "\n".join(phase_rows(phases)))

    # The probe stops before the held misses return, because it never saw their AR
    reads.probe.stop()
    reads.stopped = True
    await release_acts(env, port)
    await reads.task
    await stop_all(generators, tasks)
    await bench.finish()
    return phases, read_bound


def check_phases(phases, read_bound):
    """A flowing phase has hits back, each within the read bound of its AR or of the write in force.

    A stopped phase has at most the one hit that may have been admitted before
    the write, and none once that hit has had its read bound.
    """
    faults = []
    for phase in phases:
        if phase.flows:
            slow = [finish - max(begin, phase.start) for begin, finish in phase.hits
                    if finish - max(begin, phase.start) > read_bound]
            if not phase.hits:
                faults.append(f"{phase.label}: no hit came back")
            if slow:
                faults.append(f"{phase.label}: hits took {slow[:4]} cycles, bound {read_bound}")
        else:
            late = [finish for _, finish in phase.hits if finish > phase.start + read_bound]
            if len(phase.hits) > 1 or late:
                faults.append(f"{phase.label}: {len(phase.hits)} hits came back, {len(late)} of them more than "
                              f"{read_bound} cycles after the write")
    return faults


def phase_rows(phases):
    rows = []
    for phase in phases:
        waits = [finish - max(begin, phase.start) for begin, finish in phase.hits]
        rows.append(f"{phase.label}: {len(phase.hits)} hits back in {phase.end - phase.start} cycles"
                    + (f", worst {max(waits)} cycles" if waits else "") + (" (must flow)" if phase.flows
                                                                          else " (must stop)"))
    return rows


CAP_HELD = 5


@cocotb.test()
async def read_cap_written_under_traffic(dut):
    name = "qos-full-read-cap"
    bench = await quiet_bench(dut, name)
    env = bench.env
    build = bench.build
    env.watchdog(80000)
    caps = build.qcap_reset & ~0x7F

    def cap(value):
        return caps | value

    steps = [
        (f"RQ_CAP {CAP_HELD + 1}", "QOS_QCAP(0)", cap(CAP_HELD + 1), True),
        (f"RQ_CAP {CAP_HELD}", "QOS_QCAP(0)", cap(CAP_HELD), False),
        (f"RQ_CAP {CAP_HELD + 2}", "QOS_QCAP(0)", cap(CAP_HELD + 2), True),
        ("RQ_CAP 0", "QOS_QCAP(0)", cap(0), False),
        (f"RQ_CAP {CAP_HELD + 1} again", "QOS_QCAP(0)", cap(CAP_HELD + 1), True),
    ]
    await env.reg_write("QOS_QCAP(0)", cap(CAP_HELD + 1))
    phases, read_bound = await limit_phases(bench, name, CAP_HELD, steps)
    report(dut, f"{name}: port 0 holds {CAP_HELD} misses it cannot issue in the read queue of subchannel 0, "
                f"read bound {read_bound}\n" + "\n".join(phase_rows(phases)) + "\n" + latency_report(bench.model))
    faults = check_phases(phases, read_bound)
    assert not faults, "; ".join(faults)


# LAT_RESERVE. With LAT_EN set a read of a port other than the latency-class
# port needs more than LAT_RESERVE free entries, and P - 1 more if the port
# already holds one. Port 0 holds D - LAT_RESERVE - P misses (D the queue
# depth, P the ports), so it has room for exactly one hit at the reset
# reserve and none once the reserve is one higher. Port 1, the latency-class
# port, only opens the probe row and writes.

LAT_PORT = 1


@cocotb.test()
async def lat_reserve_written_under_traffic(dut):
    name = "qos-full-lat-reserve"
    bench = await quiet_bench(dut, name)
    env = bench.env
    build = bench.build
    env.watchdog(80000)
    await env.reg_write("CTRL", env.ctrl_value({"LAT_EN": 1, "LAT_PORT": LAT_PORT}))
    sched = await env.reg_read("SCHED_CFG")
    reserve = (sched >> 8) & 0xF
    held = build.rq_depth - reserve - build.ports

    def with_reserve(value):
        return (sched & ~0xF00) | value << 8

    steps = [
        (f"LAT_RESERVE {reserve}", None, None, True),
        (f"LAT_RESERVE {reserve + 1}", "SCHED_CFG", with_reserve(reserve + 1), False),
        (f"LAT_RESERVE {reserve - 1}", "SCHED_CFG", with_reserve(reserve - 1), True),
        (f"LAT_RESERVE {reserve + 3}", "SCHED_CFG", with_reserve(reserve + 3), False),
        (f"LAT_RESERVE {reserve} again", "SCHED_CFG", with_reserve(reserve), True),
    ]
    phases, read_bound = await limit_phases(bench, name, held, steps)
    report(dut, f"{name}: port 0 holds {held} misses it cannot issue in the read queue of subchannel 0 "
                f"(depth {build.rq_depth}, {build.ports} ports), read bound {read_bound}\n"
                + "\n".join(phase_rows(phases)) + "\n" + latency_report(bench.model))
    faults = check_phases(phases, read_bound)
    assert not faults, "; ".join(faults)


# SCRUB_INTERVAL. Every port reads and writes at random with a few requests
# outstanding, so admission is busy but the queues have room and the
# scrubber mostly finds a free cycle. A line is offered SCRUB_INTERVAL cycles
# after the previous admission, and a new interval takes effect at the next
# admission. So over a window that starts at the first step of SCRUB_ADDR
# after a write, the lines admitted are at most one per interval, and at
# least one per interval plus the scrub bound.

INTERVALS = (64, 8, 4096)
INTERVAL_WINDOW = 3000
INTERVAL_START_LIMIT = 6000


class AddressPoll:
    """SCRUB_ADDR0 read back to back, with the cycle each read completed."""

    def __init__(self, env, subchannels):
        self.env = env
        self.subchannels = subchannels
        self.seen = []
        self.task = None
        self.stopped = False

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while not self.stopped:
            value = await self.env.reg_read("SCRUB_ADDR(0)")
            self.seen.append((self.env.cycle, value))

    async def stop(self):
        self.stopped = True
        await self.task

    def value_at(self, cycle):
        earlier = [value for seen, value in self.seen if seen <= cycle]
        return earlier[-1] if earlier else None

    def first_step_after(self, cycle):
        before = self.value_at(cycle)
        for seen, value in self.seen:
            if seen > cycle and value != before:
                return seen
        return None

    def lines(self, first, last):
        return (self.value_at(last) - self.value_at(first)) // self.subchannels

    def gap(self):
        cycles = [seen for seen, _ in self.seen]
        return max((second - first for first, second in zip(cycles, cycles[1:])), default=0)


@cocotb.test()
async def scrub_interval_written_under_traffic(dut):
    name = "qos-full-scrub-interval"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(200000)
    rng = random.Random(named_seed(name))
    regs = env.regs
    wr_age_cap = (await env.reg_read("WR_AGE_CAP")) & 0xFFFF
    write_latency = (await env.reg_read("PHY_CFG")) & 0xF
    amap = bench.model.map

    lines = [amap.address(subchannel=number % build.subchannels, rank=rng.randrange(build.ranks),
                          bank_group=rng.randrange(8), bank=rng.randrange(4), row=0x700 + rng.randrange(4),
                          column=rng.randrange(64)) for number in range(256)]
    await fill_lines(bench.ports[0], lines, f"{name}-fill")
    generators = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, write_fraction=0.3,
                                partial_fraction=0.0, narrow_fraction=0.0, depth=3, ids=4)
                  for port in range(build.ports)]
    tasks = start_all(generators, RUN_COUNT)
    await ClockCycles(dut.clk, 500)

    poll = AddressPoll(env, build.subchannels)
    poll.start()
    await env.reg_write("CTRL", env.ctrl | regs["CTRL_SCRUB_EN"])
    await ClockCycles(dut.clk, INTERVAL_WINDOW)
    reset_interval = (await env.reg_read("SCRUB_INTERVAL")) & 0xFFFFFF
    windows = [("reset interval from SCRUB_EN", reset_interval, env.cycle - INTERVAL_WINDOW, env.cycle)]

    for interval in INTERVALS:
        await env.reg_write("SCRUB_INTERVAL", interval)
        written = env.cycle
        for _ in range(0, INTERVAL_START_LIMIT, 100):
            if poll.first_step_after(written) is not None:
                break
            await ClockCycles(dut.clk, 100)
        first = poll.first_step_after(written)
        assert first is not None, f"SCRUB_ADDR0 did not move within {INTERVAL_START_LIMIT} cycles of interval {interval}"
        await ClockCycles(dut.clk, max(0, first + INTERVAL_WINDOW - env.cycle))
        windows.append((f"interval {interval} from its first step", interval, first, env.cycle))

    await env.reg_write("CTRL", env.ctrl & ~regs["CTRL_SCRUB_EN"])
    await poll.stop()
    await stop_all(generators, tasks)

    gap = poll.gap()
    rows = []
    faults = []
    for label, interval, first, last in windows:
        count = poll.lines(first, last)
        cycles = last - first
        spacing = max(interval, 2)
        bound = interval + wr_age_cap + ISSUE_SLACK + write_latency
        most = (cycles + 2 * gap) // spacing + 1
        least = max(0, (cycles - 2 * gap) // (spacing + bound) - 1)
        rows.append(f"{label}: {count} lines in {cycles} cycles, allowed {least} to {most}")
        if not least <= count <= most:
            faults.append(f"{label}: {count} lines, allowed {least} to {most}")
    report(dut, f"{name}: SCRUB_ADDR0 polled up to {gap} cycles apart\n" + "\n".join(rows) + "\n"
                + latency_report(bench.model))
    await bench.finish()
    assert not faults, "; ".join(faults)
