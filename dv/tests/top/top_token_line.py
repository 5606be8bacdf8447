"""A port with an empty ACT bucket sharing lines with ports that have tokens."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, RandomTraffic, answered_within, named_seed

HELD_PORT = 1
OTHER_PORT = 0

# Reset figures of the specification (Admission and scheduling, Starvation bound
# and Issue bound): the port front end, the admission bound with the scrubber
# off and the reset quanta, the insert, and the WR of a queued write counted
# from its insert (WR_AGE_CAP + 320).
FRONT_END = 6
ADMISSION = {"large": 30, "small": 6}
INSERT = 1
WRITTEN = 1024 + 320
# After its WR a write frees its entry at the WDB read-out, WRLAT - 2 cycles
# later (at most 13), and admission counts the release two cycles after that.
RELEASE = 13 + 2


async def empty_act_bucket(bench, port):
    await bench.env.reg_write(f"QOS_ACT_RATE({port})", 0)
    await bench.env.reg_write(f"QOS_ACT_BURST({port})", 0)
    await ClockCycles(bench.dut.clk, 16)


async def refill_act_bucket(bench, port):
    await bench.env.reg_write(f"QOS_ACT_RATE({port})", 0xFFFF)
    await bench.env.reg_write(f"QOS_ACT_BURST({port})", 32)


def preload_zero(bench, lines):
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))


def lines_at(bench, bank_group, bank, row, count):
    amap = bench.model.map
    return [amap.address(bank_group=bank_group, bank=bank, row=row, column=column) for column in range(count)]


def writes_bound(bench, count):
    """Cycles within which `count` one-line writes of a port are answered while another port
    fills the write queue. Each one after the first is admitted once the one before it has
    left the queue, because a port that holds an entry waits for room beyond the reserve."""
    first = FRONT_END + ADMISSION[bench.build_name] + INSERT
    return first + (count - 1) * (WRITTEN + RELEASE + ADMISSION[bench.build_name] + INSERT)


# Port 1 reads line X and waits for a token; port 0 writes X behind it, and
# port 1 fills the write queue with misses that wait for tokens as well.

OWN_WRITES = 8


async def shared_line_case(dut, name, shared):
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(60000)
    held = bench.ports[HELD_PORT]
    other = bench.ports[OTHER_PORT]
    rng = random.Random(named_seed(name))
    line_x = bench.model.map.address(bank_group=1, bank=2, row=0x120, column=5)
    preload_zero(bench, [line_x])
    misses = [bench.model.map.address(bank_group=2 + index % 6, bank=index % 4, row=0x400 + index, column=index % 64)
              for index in range(bench.build.wq_depth + 4)]
    own = lines_at(bench, 0, 3, 0x77, OWN_WRITES)
    await empty_act_bucket(bench, HELD_PORT)

    held_read = held.issue_read(line_x, length=2)
    await ClockCycles(dut.clk, 40)
    first = other.issue_write(line_x if shared else own[-1], rng.randbytes(LINE_BYTES), length=2)
    await first.wait()
    await ClockCycles(dut.clk, 40)
    for line in misses:
        held.issue_write(line, rng.randbytes(LINE_BYTES), length=2)
    await ClockCycles(dut.clk, 600)

    start = env.cycle
    writes = [other.issue_write(line, rng.randbytes(LINE_BYTES), length=2) for line in own]
    bound = writes_bound(bench, OWN_WRITES)
    for request in writes:
        left = bound - (env.cycle - start)
        if left <= 0 or not await _done_within(dut, request, left):
            answered = sum(write.done.is_set() for write in writes)
            raise AssertionError(f"{answered} of {OWN_WRITES} writes of port {OTHER_PORT} answered within "
                                 f"{bound} cycles while port {HELD_PORT} has no ACT token "
                                 f"(first write to {'line X' if shared else 'a line of its own'})")
    took = env.cycle - start
    held_acts = await env.reg_read(f"QOS_ACT_COUNT({HELD_PORT})")
    assert held_acts == 0, f"{held_acts} ACTs debited to port {HELD_PORT}, whose bucket is empty"
    if not shared:
        assert not held_read.done.is_set(), f"port {HELD_PORT}'s read of line X was answered without a token"

    await refill_act_bucket(bench, HELD_PORT)
    await answered_within(bench, 6000, f"port {HELD_PORT}'s requests after its bucket is refilled")
    await bench.finish()
    dut._log.info("%s: %d writes of port %d answered in %d cycles (bound %d)", name, OWN_WRITES, OTHER_PORT,
                  took, bound)


async def _done_within(dut, request, cycles):
    for _ in range(cycles):
        if request.done.is_set():
            return True
        await ClockCycles(dut.clk, 1)
    return request.done.is_set()


@cocotb.test()
async def held_read_shares_line_with_write(dut):
    await shared_line_case(dut, "token-line-shared", shared=True)


@cocotb.test()
async def held_port_fills_write_queue(dut):
    await shared_line_case(dut, "token-line-own", shared=False)


# Every port streams reads, partial writes and full writes over lines in
# shared rows. Once port 1's bucket is emptied its misses wait for good, and
# port 0 must keep being answered. Port 0's oldest request is then either a
# queued read, which keeps its issue bound with one bank cycle for each older
# aged read of its bank, or a write that is admitted once port 0's queued
# writes have been written. The specification gives no figure from a RD to
# its last R beat, so we allow RDLAT and 16 cycles for the ECC check and the
# return path.

SHARED_BANKS = [(0, 1), (1, 2), (2, 0), (3, 3)]
SHARED_ROWS = (0x31, 0x52)
MIXED_WARMUP = 1500
MIXED_WINDOW = 7500
MIXED_PARTS = 3
AGE_CAP = 512
ISSUE = 320
BANK_CYCLE = 24
RDLAT = 8
RETURN = 16


class AnswerLog:
    """Cycles in which a port's read count or write count went up."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.reads = []
        self.writes = []
        self.stopped = False
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        stats = self.bench.model.stats[self.port]
        reads = writes = 0
        while not self.stopped:
            await ClockCycles(self.bench.dut.clk, 1)
            if stats.reads != reads:
                self.reads.append(self.bench.env.cycle)
                reads = stats.reads
            if stats.writes != writes:
                self.writes.append(self.bench.env.cycle)
                writes = stats.writes

    def longest_gap(self, since, until):
        marks = [since] + sorted(cycle for cycle in self.reads + self.writes if since <= cycle <= until) + [until]
        return max(later - earlier for earlier, later in zip(marks, marks[1:]))

    @staticmethod
    def count(cycles, since, until):
        return sum(1 for cycle in cycles if since <= cycle < until)


@cocotb.test()
@only_on("small")
async def mixed_traffic_with_empty_bucket(dut):
    name = "token-line-mixed"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(60000)
    amap = bench.model.map
    lines = [amap.address(bank_group=group, bank=bank, row=row, column=column)
             for group, bank in SHARED_BANKS for row in SHARED_ROWS for column in range(0, 64, 4)]
    preload_zero(bench, lines)

    streams = [RandomTraffic(bench.ports[port], f"{name}-{port}", lines, write_fraction=0.5,
                             partial_fraction=0.2, narrow_fraction=0.0, depth=8)
               for port in range(bench.build.ports)]
    tasks = [cocotb.start_soon(stream.run(count=10 ** 6)) for stream in streams]
    logs = {port: AnswerLog(bench, port) for port in range(bench.build.ports) if port != HELD_PORT}
    await ClockCycles(dut.clk, MIXED_WARMUP)

    await empty_act_bucket(bench, HELD_PORT)
    held_acts = await env.reg_read(f"QOS_ACT_COUNT({HELD_PORT})")
    since = env.cycle
    await ClockCycles(dut.clk, MIXED_WINDOW)
    until = env.cycle
    held_after = await env.reg_read(f"QOS_ACT_COUNT({HELD_PORT})")

    for stream in streams:
        stream.stop()
    await refill_act_bucket(bench, HELD_PORT)
    await answered_within(bench, 8000, f"every port's requests after port {HELD_PORT}'s bucket is refilled")
    for task in tasks:
        await task
    for log in logs.values():
        log.stopped = True
    await bench.finish()

    reads_bound = AGE_CAP + ISSUE + (bench.build.rq_depth - 1) * BANK_CYCLE + RDLAT + RETURN
    writes_bound = FRONT_END + ADMISSION[bench.build_name] + INSERT + WRITTEN + RELEASE
    gap_bound = max(reads_bound, writes_bound)
    part = (until - since) // MIXED_PARTS
    for port, log in logs.items():
        gap = log.longest_gap(since, until)
        reads = [log.count(log.reads, since + n * part, since + (n + 1) * part) for n in range(MIXED_PARTS)]
        dut._log.info("%s: port %d got %d B and %d reads (%s per part) in %d cycles with port %d's bucket empty, "
                      "longest gap %d (bound %d)", name, port, log.count(log.writes, since, until), sum(reads),
                      reads, until - since, HELD_PORT, gap, gap_bound)
        assert gap <= gap_bound, (f"port {port} answered nothing for {gap} cycles while port {HELD_PORT}'s ACT "
                                  f"bucket was empty (bound {gap_bound})")
        assert all(reads), (f"port {port} had reads answered {reads} in parts of {part} cycles while port "
                            f"{HELD_PORT}'s ACT bucket was empty")
    assert held_after == held_acts, (f"{held_after - held_acts} ACTs debited to port {HELD_PORT} while its bucket "
                                     f"was empty")
