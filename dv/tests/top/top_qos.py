"""Per-port queue caps and the starvation bound, seen from the ports and the device model."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_cover import sample_starved_request, sample_write_queue_at_cap
from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch, PortProbe, line_key
from tb.vt_traffic import Bench, SequentialTraffic, fill_lines, latency_report, named_seed

CAP_WRITES = 64


# A single writer fills its share of the write queue and no more. Full writes
# are committed at admission, so each B marks one entry taken, and each WR at
# the device marks one about to be freed. Every write goes to another row of
# one bank, so they leave far slower than the port admits them.

@cocotb.test()
async def single_writer_fills_write_queue_to_cap(dut):
    name = "qos-wq-cap"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    # A port that holds entries leaves one free for every other port
    cap = min(bench.build.qcap_reset >> 8, bench.build.wq_depth - (bench.build.ports - 1))
    lines = [bench.model.map.address(bank_group=3, bank=2, row=0x40 + n, column=n % 64)
             for n in range(CAP_WRITES)]
    keys = {line_key(env, line) for line in lines}

    probe = PortProbe(dut, 0)
    written = []
    watch = ColumnWatch(env, lambda kind, cycle, key: written.append(cycle)
                        if kind == "WR" and key in keys else None)
    held = [0]

    def occupancy(kind, cycle, _):
        if kind == "b":
            held[0] = max(held[0], len(probe.b) - len(written))
            if held[0] == cap:
                sample_write_queue_at_cap(True)

    probe.listeners.append(occupancy)
    for line in lines:
        bench.ports[0].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=rng.randrange(4))
    await bench.ports[0].drain()
    for _ in range(100):
        if len(written) == CAP_WRITES:
            break
        await ClockCycles(dut.clk, 40)
    watch.stop()
    probe.stop()

    dut._log.info("%s: single writer held up to %d write-queue entries, WQ_CAP reset %d",
                  name, held[0], cap)
    for line in lines:
        bench.ports[0].issue_read(line, length=2)
    await bench.finish()
    assert len(written) == CAP_WRITES, f"{len(written)} WR of {CAP_WRITES} writes seen at the device"
    assert held[0] == cap, f"a single writer port held {held[0]} write-queue entries, WQ_CAP reset {cap}"


# Starvation: one port at the smallest quantum the bound covers, against ports
# that keep both queues full of row hits. Its requests are misses to the banks
# the others hold open, one at a time, so each one's wait is its own.

STARVED_PORT = 0
STARVED_QUANTUM = 64
STARVED_REQUESTS = 16

# Fixed parts of the bounds in the specification's starvation section
READ_FRONT_END = 6
READ_INSERT = 1
WRITE_COMMIT = 7
ISSUE_SLACK = 320


def admission_bound(quanta, port):
    """Cycles from the head of the port's FIFO to its grant, as the specification states them."""
    others = sum((quantum + 63) // 64 for other, quantum in enumerate(quanta) if other != port)
    return others + 2 if quanta[port] >= 128 else 2 * others + 2


def read_issue_bound(admission, age_cap):
    return READ_FRONT_END + admission + READ_INSERT + age_cap + ISSUE_SLACK


async def starvation_settings(env, ports):
    """Every port's quantum, AGE_CAP and WR_AGE_CAP as the registers read."""
    quanta = [(await env.reg_read(f"QOS_QUANTUM({port})")) & 0xFFFF for port in range(ports)]
    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    write_age_cap = (await env.reg_read("WR_AGE_CAP")) & 0xFFFF
    return quanta, age_cap, write_age_cap


class OneRequest:
    """Events of the single request the starved port has in flight."""

    def __init__(self, kind, line, key):
        self.kind = kind
        self.line = line
        self.key = key
        self.started = None
        self.last_beat = None
        self.response = None
        self.issued = None


class StarvedWatch:
    """AR, last W beat and B of the starved port's current request, and its RD or WR at the device."""

    def __init__(self, dut, env):
        self.current = None
        self.probe = PortProbe(dut, STARVED_PORT)
        self.probe.listeners.append(self._port_event)
        self.watch = ColumnWatch(env, self._column_event)

    def _port_event(self, kind, cycle, _):
        request = self.current
        if request is None:
            return
        if kind == "ar":
            request.started = cycle
        elif kind == "w":
            request.last_beat = cycle
        elif kind == "b":
            request.response = cycle

    def _column_event(self, kind, cycle, key):
        request = self.current
        if request is not None and request.issued is None and key == request.key:
            if kind == ("RD" if request.kind == "read" else "WR"):
                request.issued = cycle

    def stop(self):
        self.current = None
        self.watch.stop()
        self.probe.stop()


async def wait_issued(dut, request, bound):
    """Wait for the request's RD or WR at the device, up to `bound` cycles and some slack."""
    for _ in range(bound // 8 + 64):
        if request.issued is not None:
            return
        await ClockCycles(dut.clk, 8)
    assert request.issued is not None, f"{request.kind} of 0x{request.line:x} not seen at the device"


def row_hit_streams(bench, name, ports, write_fraction=0.5, burst_lines=2, depth=24):
    """Each port walks whole rows of its own bank, reads and writes mixed."""
    amap = bench.model.map
    build = bench.build
    span = 1 << amap.fields["bank"][0]
    streams = []
    for port in ports:
        base = amap.address(rank=port % build.ranks, bank=port % 4, row=0x60 + port)
        base -= base % span
        streams.append(SequentialTraffic(bench.ports[port], f"{name}-port{port}", base, span // LINE_BYTES,
                                         write_fraction=write_fraction, burst_lines=burst_lines, depth=depth,
                                         ids=8))
    return streams


def starved_targets(bench, rng, others):
    """Lines of the starved port in other rows of the banks the other ports stream through."""
    build = bench.build
    amap = bench.model.map
    targets = []
    for index in range(STARVED_REQUESTS):
        owner = others[index % len(others)]
        targets.append(amap.address(subchannel=index % build.subchannels, rank=owner % build.ranks,
                                    bank_group=rng.randrange(8), bank=owner % 4, row=0x400 + index,
                                    column=rng.randrange(64)))
    return targets


@cocotb.test()
async def starvation_bound_at_minimum_weight(dut):
    name = "qos-starvation"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    others = [port for port in range(build.ports) if port != STARVED_PORT]

    await env.reg_write(f"QOS_QUANTUM({STARVED_PORT})", STARVED_QUANTUM)
    quanta, age_cap, write_age_cap = await starvation_settings(env, build.ports)
    admission = admission_bound(quanta, STARVED_PORT)
    read_bound = read_issue_bound(admission, age_cap)
    commit_bound = admission + WRITE_COMMIT
    write_issue_bound = write_age_cap + ISSUE_SLACK

    # Every other port streams reads and writes through whole rows of its own bank
    streams = row_hit_streams(bench, name, others)
    for port, stream in zip(others, streams):
        await fill_lines(bench.ports[port], [stream.base + n * LINE_BYTES for n in range(64)],
                         f"{name}-fill-{port}")
        await env.reg_write(f"QOS_BYTE_RATE({port})", 0xFFFF)

    # The starved port's lines sit in other rows of those banks
    targets = starved_targets(bench, rng, others)
    await fill_lines(bench.ports[STARVED_PORT], targets, f"{name}-fill-starved")

    tasks = [cocotb.start_soon(stream.run(count=10 ** 6)) for stream in streams]
    await ClockCycles(dut.clk, 2000)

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
        sample_starved_request(kind)
        done.append(request)
    watch.stop()
    for stream in streams:
        stream.stop()
    for task in tasks:
        await task

    listing = "\n".join(
        f"{request.kind} 0x{request.line:x} {request.key}: " + (
            f"AR to RD {request.issued - request.started}" if request.kind == "read" else
            f"last W to B {request.response - request.last_beat}, B to WR {request.issued - request.response}")
        for request in done)
    dut._log.info("%s: starved requests\n%s", name, listing)
    reads = [request.issued - request.started for request in done if request.kind == "read"]
    commits = [request.response - request.last_beat for request in done if request.kind == "write"]
    write_issues = [request.issued - request.response for request in done if request.kind == "write"]
    dut._log.info("%s: starved port at quantum %d, read AR to RD worst %d (bound %d), write last W to B "
                  "worst %d (bound %d), B to WR worst %d (bound %d)\n%s",
                  name, STARVED_QUANTUM, max(reads), read_bound, max(commits), commit_bound,
                  max(write_issues), write_issue_bound, latency_report(bench.model))
    await bench.finish()
    assert max(reads) <= read_bound, f"starved read waited {max(reads)} cycles for its RD, bound {read_bound}"
    assert max(commits) <= commit_bound, f"starved write waited {max(commits)} cycles for B, bound {commit_bound}"
    assert max(write_issues) <= write_issue_bound, (
        f"starved write waited {max(write_issues)} cycles from B to its WR, bound {write_issue_bound}")
