"""Writes and timing-safe entry of a port whose ACT bucket holds only one to three tokens."""

import math
import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch, line_key
from tb.vt_traffic import Bench, answered_within, named_seed
from top_safe import SafeBench

PORT = 0
READS = 24
WRITES = 12
FULL_RATE = 0xFFFF
THROTTLED_RATE = 0x0625

FRONT_END = 6
INSERT = 1
ISSUE_SLACK = 320


# Bounds and end checks shared with the other token cases

async def admission_bound(bench, port):
    """Cycles from eligible to granted for `port` with LAT_EN and the scrubber off (E_n + 1)."""
    env = bench.env
    quanta = [(await env.reg_read(f"QOS_QUANTUM({other})")) & 0xFFFF for other in range(bench.build.ports)]
    others = sum(max(1, (quantum + 63) // 64) for other, quantum in enumerate(quanta) if other != port)
    waits = others + 1 if quanta[port] >= 128 else 2 * others + 1
    return waits + 1


async def write_issue_bound(bench, port):
    """Cycles from a full write's AW to its WR for a port that has its ACT tokens."""
    age_cap = (await bench.env.reg_read("WR_AGE_CAP")) & 0xFFFF
    return FRONT_END + await admission_bound(bench, port) + INSERT + age_cap + ISSUE_SLACK


def check_debt(env):
    over = [(device.index, index, rank.debt_max) for device in env.dev for index, rank in enumerate(device.ranks)
            if rank.debt_max > device.postpone]
    assert not over, f"refresh debt above REF_CFG.POSTPONE {env.dev[0].postpone} (subchannel, rank, debt): {over}"


async def end_checks(bench, what):
    """One response per request, no device or PHY violation and the debt within POSTPONE."""
    await answered_within(bench, 8000, what)
    await bench.finish()
    check_debt(bench.env)


async def restore_bucket(env, port):
    await env.reg_write(f"QOS_ACT_RATE({port})", env.regs["QOS_ACT_RATE_RESET"])
    await env.reg_write(f"QOS_ACT_BURST({port})", env.regs["QOS_ACT_BURST_RESET"])


class WriteLog:
    """First WR cycle of every line the device models write."""

    def __init__(self, env):
        self.first = {}
        self.watch = ColumnWatch(env, self._seen)

    def _seen(self, kind, cycle, key):
        if kind == "WR":
            self.first.setdefault(key, cycle)

    def written(self, env, address):
        return self.first.get(line_key(env, address))

    def stop(self):
        self.watch.stop()


def place(amap, line):
    where = amap.decode(line)
    return where.subchannel, where.rank, where.bank_group, where.bank, where.row


def random_lines(bench, rng, subchannel, count, used, span=1):
    """`count` bursts of `span` lines at random rows of random banks, every line at a bank and row of its own.

    A burst starts on a multiple of its size, so a burst of two lines in the
    large build puts one line on each subchannel.
    """
    amap = bench.model.map
    starts = []
    while len(starts) < count:
        line = amap.address(subchannel=subchannel, rank=rng.randrange(bench.build.ranks),
                            bank_group=rng.randrange(8), bank=rng.randrange(4), row=rng.randrange(0x40, 0x8000),
                            column=rng.randrange(64))
        line -= line % (span * LINE_BYTES)
        places = {place(amap, line + index * LINE_BYTES) for index in range(span)}
        if len(places) == span and not places & used:
            used |= places
            starts.append(line)
    return starts


def preload_zero(bench, lines, span=1):
    for line in lines:
        for index in range(span):
            bench.model.preload(line + index * LINE_BYTES, bytes(LINE_BYTES))


# Writes against a bucket of few tokens

async def writes_at_act_rate(dut, name, rate, burst):
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(40000)
    rng = random.Random(named_seed(name))
    driver = bench.ports[PORT]
    await env.reg_write(f"QOS_ACT_RATE({PORT})", rate)
    await env.reg_write(f"QOS_ACT_BURST({PORT})", burst)
    await ClockCycles(dut.clk, 16)

    # Every request may need an ACT, and the bucket earns them one by one, so
    # the last token comes at the latest acts / rate cycles after the start.
    # A write then keeps the issue bound of a port that has its tokens.
    acts = build.subchannels * (READS + WRITES)
    tokens = math.ceil(acts * 65536 / rate)
    bound = tokens + await write_issue_bound(bench, PORT)

    used = set()
    reads = [random_lines(bench, rng, subchannel, READS, used) for subchannel in range(build.subchannels)]
    writes = [random_lines(bench, rng, subchannel, WRITES, used) for subchannel in range(build.subchannels)]
    reads = [line for group in zip(*reads) for line in group]
    writes = [line for group in zip(*writes) for line in group]
    preload_zero(bench, reads)
    log = WriteLog(env)

    start = env.cycle
    write_requests = [driver.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=index % 4)
                      for index, line in enumerate(writes)]
    for index, line in enumerate(reads):
        driver.issue_read(line, length=2, ident=index % 4)
    while env.cycle - start <= bound:
        if all(log.written(env, line) is not None for line in writes):
            break
        await ClockCycles(dut.clk, 16)
    late = [(hex(line), log.written(env, line)) for line in writes
            if log.written(env, line) is None or log.written(env, line) - start > bound]
    unanswered = [hex(request.arguments["address"]) for request in write_requests
                  if request.answered is None or request.answered - start > bound]
    seen_at = env.cycle

    # Reset bucket, then read every written line back
    await restore_bucket(env, PORT)
    await answered_within(bench, 8000, f"{name}: after QOS_ACT_RATE and QOS_ACT_BURST went back to reset")
    for index, line in enumerate(writes):
        driver.issue_read(line, length=2, ident=index % 4)
    await end_checks(bench, f"{name}: read-back of the written lines")
    log.stop()

    last = max((log.written(env, line) or seen_at) for line in writes) - start
    dut._log.info("%s: QOS_ACT_RATE 0x%04x, QOS_ACT_BURST %d, %d writes, last WR %d cycles after the start, "
                  "bound %d (%d of token time)", name, rate, burst, len(writes), last, bound, tokens)
    assert not late and not unanswered, (
        f"QOS_ACT_RATE 0x{rate:04x}, QOS_ACT_BURST {burst}: {len(late)} of {len(writes)} writes not at the DRAM "
        f"and {len(unanswered)} without B within {bound} cycles of the start, first ones {late[:4]}")


@cocotb.test()
async def burst_one_writes_at_full_rate(dut):
    await writes_at_act_rate(dut, "act-burst-one-full", FULL_RATE, 1)


@cocotb.test()
async def burst_one_writes_at_throttled_rate(dut):
    await writes_at_act_rate(dut, "act-burst-one-throttled", THROTTLED_RATE, 1)


@cocotb.test()
async def burst_two_writes_at_full_rate(dut):
    await writes_at_act_rate(dut, "act-burst-two-full", FULL_RATE, 2)


@cocotb.test()
async def burst_three_writes_at_full_rate(dut):
    await writes_at_act_rate(dut, "act-burst-three-full", FULL_RATE, 3)


# Timing-safe entry over a throttled port's queue. The large build takes 32
# reads and 16 writes on each subchannel as two-line bursts, which fit the
# port's 32 reads and 16 writes outstanding. The small build's queues cannot
# hold that much for one port, so it takes the load of the writes cases.

ENTRY_LOAD = {"large": (32, 16), "small": (READS, WRITES)}


@cocotb.test()
async def burst_one_entry_at_throttled_rate(dut):
    name = "act-burst-one-entry"
    bench = SafeBench(dut, name)
    env = bench.env
    env.watchdog(40000)
    await bench.start(mode=False)
    await bench.configure()
    build = bench.build
    span = build.subchannels
    rng = random.Random(named_seed(name))
    driver = bench.ports[PORT]
    await env.reg_write(f"QOS_ACT_RATE({PORT})", THROTTLED_RATE)
    await env.reg_write(f"QOS_ACT_BURST({PORT})", 1)
    await ClockCycles(dut.clk, 16)

    reads, writes = ENTRY_LOAD[build.name]
    used = set()
    read_lines = random_lines(bench, rng, 0, reads, used, span)
    write_lines = random_lines(bench, rng, 0, writes, used, span)
    preload_zero(bench, read_lines, span)
    write_requests = [driver.issue_write(line, rng.randbytes(span * LINE_BYTES), length=2 * span, ident=index % 4)
                      for index, line in enumerate(write_lines)]
    read_requests = [driver.issue_read(line, length=2 * span, ident=index % 4) for index, line in enumerate(read_lines)]

    # Every write has its B once admitted, and the reads go in alongside them
    for request in write_requests:
        await request.wait()
    await ClockCycles(dut.clk, 100)
    queued = span * (reads + writes)
    bound = bench.entry_bound({PORT: queued}, {PORT: THROTTLED_RATE})

    await env.reg_write("CTRL", env.ctrl | env.regs["CTRL_TIMING_SAFE"])
    written = env.cycle
    on = await bench.poll_on(written, bound)
    status = await env.reg_read("SAFE_STATUS")
    entry = (await env.reg_read("SAFE_ENTRY")) & 0xFFFFFF
    open_reads = [hex(request.arguments["address"]) for request in read_requests
                  if request.answered is None or (on is not None and request.answered > on)]

    # Leave the mode, or give up the entry, and let everything finish
    if on is not None:
        await bench.leave()
    else:
        await env.reg_write("CTRL", env.ctrl & ~env.regs["CTRL_TIMING_SAFE"])
    await restore_bucket(env, PORT)
    await end_checks(bench, f"{name}: after the mode")

    dut._log.info("%s: %d entries queued at QOS_ACT_RATE 0x%04x, entry bound %d, state on at %s cycles after the "
                  "write, SAFE_ENTRY %d, SAFE_STATUS 0x%x", name, queued, THROTTLED_RATE, bound,
                  None if on is None else on - written, entry, status)
    assert on is not None, (
        f"SAFE_STATUS 0x{status:x} {env.cycle - written} cycles after CTRL.TIMING_SAFE with {queued} entries of a "
        f"port at QOS_ACT_RATE 0x{THROTTLED_RATE:04x} and QOS_ACT_BURST 1, entry bound {bound}; "
        f"{len(open_reads)} of {len(read_requests)} reads unanswered then")
    assert entry <= bound, f"SAFE_ENTRY {entry} cycles, entry bound {bound}"
    assert not (status >> 4) & 3, f"CONFIG_ERR set after entry: SAFE_STATUS 0x{status:x}"
    assert not open_reads, f"{len(open_reads)} reads answered after the mode read on, first ones {open_reads[:4]}"
