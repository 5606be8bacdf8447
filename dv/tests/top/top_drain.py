"""Write drains that hold writes they cannot issue, and reads that must still keep the issue bound."""

import random

import cocotb
from cocotb.triggers import ClockCycles, SimTimeoutError, with_timeout

from tb.vt_env import CLK_PERIOD_NS, only_on
from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch, PortProbe, line_key
from tb.vt_traffic import Bench, LineWrites, RandomTraffic, answered_within, named_seed

FRONT_END = 6
INSERT = 1
ISSUE_SLACK = 320


def preload_zero(bench, lines):
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))


async def read_bound(bench, port):
    """AR to RD bound of the specification for a read of `port` with its earlier reads issued."""
    env = bench.env
    quanta = [(await env.reg_read(f"QOS_QUANTUM({other})")) & 0xFFFF for other in range(bench.build.ports)]
    others = sum((quantum + 63) // 64 for other, quantum in enumerate(quanta) if other != port)
    admission = others + 2 if quanta[port] >= 128 else 2 * others + 2
    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    return FRONT_END + admission + INSERT + age_cap + ISSUE_SLACK


class CommandLog:
    """Every column and row command the device models execute, and the AR of every read of some ports."""

    def __init__(self, bench, ports):
        self.env = bench.env
        self.commands = []
        self.watch = ColumnWatch(bench.env, self._command, rows=True)
        self.ars = {port: [] for port in ports}
        self.probes = []
        for port in ports:
            probe = PortProbe(bench.dut, port)
            probe.listeners.append(self._port_event(port))
            self.probes.append(probe)

    def _command(self, kind, cycle, key):
        self.commands.append((cycle, kind, key))

    def _port_event(self, port):
        def seen(kind, cycle, value):
            if kind == "ar":
                self.ars[port].append((cycle, value))
        return seen

    def read_waits(self, port):
        """(AR cycle, address, RD cycle or None) of every read of the port, each to its first RD after the AR."""
        rds = {}
        for cycle, kind, key in self.commands:
            if kind == "RD":
                rds.setdefault(key, []).append(cycle)
        waits = []
        for ar, address in self.ars[port]:
            later = [cycle for cycle in rds.get(line_key(self.env, address), []) if cycle > ar]
            waits.append((ar, address, min(later) if later else None))
        return waits

    def columns(self, subchannel, since=0, until=None):
        return [(cycle, kind) for cycle, kind, key in self.commands
                if kind in ("RD", "WR") and key[0] == subchannel and cycle >= since
                and (until is None or cycle <= until)]

    def stop(self):
        self.watch.stop()
        for probe in self.probes:
            probe.stop()


def insert_bound(bound, age_cap):
    """Cycles from AR to insert within a read bound: front end, admission and the insert."""
    return bound - (age_cap & 0xFFFF) - ISSUE_SLACK


def late_reads(waits, bound):
    return [(rd - ar if rd is not None else None, ar, address) for ar, address, rd in waits
            if rd is None or rd - ar > bound]


def describe_late(late, bound):
    return ", ".join(f"AR at {ar} of 0x{address:x} {'never issued' if wait is None else f'RD after {wait}'}"
                     for wait, ar, address in late[:6]) + f" (bound {bound})"


# One port's writes cannot take an ACT: its bucket is empty, or it runs at the
# throttle floor. They are row misses and fill the write queue past HIGH.
# Another port then reads one line at a time, each a row miss too, and its
# reads must keep the issue bound although the queue stays above LOW.

HELD_WRITES_ROW = 0x200
READ_ROW = 0x90
PROBE_READS = 4


async def reads_past_unwritable_drain(dut, name, act_rate, act_burst):
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(30000)
    rng = random.Random(named_seed(name))
    writer, reader = 0, 1
    amap = bench.model.map
    bound = await read_bound(bench, reader)
    await env.reg_write(f"QOS_ACT_RATE({writer})", act_rate)
    await env.reg_write(f"QOS_ACT_BURST({writer})", act_burst)
    await ClockCycles(dut.clk, 16)

    writes = [amap.address(bank_group=index % 8, bank=(index // 8) % 4, row=HELD_WRITES_ROW + index, column=index % 64)
              for index in range(2 * build.wq_depth)]
    reads = [amap.address(bank_group=index % 8, bank=3, row=READ_ROW + index, column=7) for index in range(PROBE_READS)]
    preload_zero(bench, reads)
    log = CommandLog(bench, [reader])
    for line in writes:
        bench.ports[writer].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=rng.randrange(4))
    await ClockCycles(dut.clk, 300)

    # One read at a time, each given twice its bound before the next
    for line in reads:
        request = bench.ports[reader].issue_read(line, length=2, ident=1)
        try:
            await with_timeout(request.wait(), 2 * bound * CLK_PERIOD_NS, "ns")
        except SimTimeoutError:
            break
    waits = log.read_waits(reader)
    dut._log.info("%s: QOS_ACT_RATE 0x%04x, QOS_ACT_BURST %d for port %d; port %d reads (AR, address, RD) %s",
                  name, act_rate, act_burst, writer, reader,
                  [(ar, hex(address), rd) for ar, address, rd in waits])

    # The writer gets its tokens back, so every write can finish
    await env.reg_write(f"QOS_ACT_RATE({writer})", 0xFFFF)
    await env.reg_write(f"QOS_ACT_BURST({writer})", env.regs["QOS_ACT_BURST_RESET"])
    await answered_within(bench, 6000, f"{name}: after port {writer}'s ACT tokens were restored")
    log.stop()
    await bench.finish()

    waits = log.read_waits(reader)
    late = late_reads(waits, bound)
    assert len(waits) == PROBE_READS and not late, (
        f"port {reader} reads behind port {writer}'s row-miss writes at QOS_ACT_RATE 0x{act_rate:04x} and "
        f"QOS_ACT_BURST {act_burst}: {len(waits)} of {PROBE_READS} sent, late {describe_late(late, bound)}")


@cocotb.test()
@only_on("small")
async def drain_passes_writes_without_act_tokens(dut):
    await reads_past_unwritable_drain(dut, "drain-no-act-tokens", 0, 0)


@cocotb.test()
@only_on("small")
async def drain_passes_writes_at_throttle_floor(dut):
    await reads_past_unwritable_drain(dut, "drain-throttle-floor", 0x0480, 2)


def start_writes(streams):
    return [cocotb.start_soon(stream.run()) for stream in streams]


async def stop_writes(streams, tasks):
    for stream in streams:
        stream.stopped = True
    for task in tasks:
        await task


async def reads_one_at_a_time(bench, port, lines, bound, gap=0):
    """Read each line after the previous answer, giving each twice its bound; stop at the first that overruns it."""
    for line in lines:
        request = bench.ports[port].issue_read(line, length=2, ident=1)
        try:
            await with_timeout(request.wait(), 2 * bound * CLK_PERIOD_NS, "ns")
        except SimTimeoutError:
            return
        if gap:
            await ClockCycles(bench.dut.clk, gap)


def write_runs(columns):
    """Count of WRs in every run without a RD between them."""
    runs = []
    previous = None
    for _, kind in columns:
        if kind == "WR":
            if previous == "WR":
                runs[-1] += 1
            else:
                runs.append(1)
        previous = kind
    return runs


# Every other port of the large build keeps 8 full writes in flight, all
# row hits of one row over every bank of both subchannels, so the write
# queues refill as fast as they drain. Port 0 then reads lines of the same
# row one at a time, and every read must keep the issue bound.

STREAM_ROW = 0x120
STREAM_WARMUP = 1200
VICTIM_READS = 12


@cocotb.test()
@only_on("large")
async def reads_keep_bound_under_write_streams(dut):
    name = "drain-write-streams"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(40000)
    amap = bench.model.map
    victim = 0
    bound = await read_bound(bench, victim)
    banks = [(subchannel, rank, group, bank) for subchannel in range(build.subchannels)
             for rank in range(build.ranks) for group in range(8) for bank in range(4)]

    def row_line(where, column):
        subchannel, rank, group, bank = where
        return amap.address(subchannel=subchannel, rank=rank, bank_group=group, bank=bank, row=STREAM_ROW,
                            column=column)

    streams = [LineWrites(bench.ports[port], f"{name}-{port}",
                          [row_line(where, 8 * port + round_index) for round_index in range(8) for where in banks])
               for port in range(1, build.ports)]
    reads = [row_line(banks[(index % 2) * len(banks) // 2 + 5 * index], 63) for index in range(VICTIM_READS)]
    preload_zero(bench, reads)
    log = CommandLog(bench, [victim])
    tasks = start_writes(streams)
    await ClockCycles(dut.clk, STREAM_WARMUP)
    await reads_one_at_a_time(bench, victim, reads, bound)
    stopped_at = env.cycle
    await stop_writes(streams, tasks)
    await answered_within(bench, 6000, f"{name}: after the write streams stopped")
    log.stop()
    await bench.finish()

    # WRs on the read's subchannel between its AR and its RD. The issue bound
    # allows one drain of at most HIGH - LOW writes in front of each of its
    # PRE, ACT and RD, whether the read hits or not. Before its insert the
    # read cannot end a drain, so we allow one WR a cycle for that time too.
    watermark = await env.reg_read("WATERMARK")
    drain = (watermark & 0x3F) - ((watermark >> 8) & 0x3F)
    allowed = insert_bound(bound, await env.reg_read("AGE_CAP")) + 3 * drain
    waits = log.read_waits(victim)
    passed = []
    for ar, address, rd in waits:
        subchannel = amap.decode(address).subchannel
        until = rd if rd is not None else stopped_at
        passed.append(sum(1 for _, kind in log.columns(subchannel, ar, until) if kind == "WR"))
    dut._log.info("%s: WATERMARK 0x%04x, streams stopped at cycle %d; port %d reads (AR, address, RD, WRs "
                  "between) %s", name, watermark, stopped_at, victim,
                  [(ar, hex(address), rd, count) for (ar, address, rd), count in zip(waits, passed)])
    late = late_reads(waits, bound)
    assert len(waits) == VICTIM_READS and not late, (
        f"port {victim} row hits behind write streams of every other port: {len(waits)} of {VICTIM_READS} "
        f"sent, late {describe_late(late, bound)}")
    assert max(passed) <= allowed, (
        f"port {victim} row hits behind write streams: up to {max(passed)} WRs on the subchannel between a "
        f"read's AR and its RD (WRs per read {passed}), the insert and three drains of HIGH - LOW allow {allowed}")


# A ZQ run claims rank 0 of every subchannel for its WAIT. Port 0 streams
# full writes to rank 0 of subchannel 0, which the drain cannot write while
# the rank is claimed, and port 1 reads rank 1 of that subchannel one line at
# a time. Those reads must keep the issue bound during the run.

ZQ_WAIT = 1500
ZQ_INTERVAL = 2500
ZQ_READS = 4


@cocotb.test()
@only_on("large")
async def reads_keep_bound_while_zq_holds_written_rank(dut):
    name = "drain-zq-claim"
    bench = await Bench(dut, name).start()
    env = bench.env
    regs = env.regs
    env.watchdog(40000)
    amap = bench.model.map
    writer, reader = 0, 1
    bound = await read_bound(bench, reader)

    table = [(regs["TBL_CMD_MRW"], 1, 0x0B, 0x4B, ZQ_WAIT), (regs["TBL_CMD_END"], 0, 0, 0, 0)]
    for index, (command, mask, ma, op, wait) in enumerate(table):
        word = command | mask << regs["TBL_RANK_MASK_SHIFT"] | ma << regs["TBL_MA_SHIFT"] | op << regs["TBL_OP_SHIFT"]
        await env.reg_write(regs["ZQ_TABLE"](index), word)
        await env.reg_write(regs["ZQ_TABLE"](index) + 4, wait)
    await env.reg_write("ZQ_INTERVAL", ZQ_INTERVAL)
    await env.reg_write("INIT_CTRL", regs["INIT_CTRL_ZQ_EN"])

    writes = [amap.address(rank=0, bank_group=group, bank=bank, row=STREAM_ROW, column=column)
              for column in range(16) for group in range(8) for bank in range(4)]
    reads = [amap.address(rank=1, bank_group=index % 8, bank=index % 4, row=STREAM_ROW + 1, column=index)
             for index in range(ZQ_READS)]
    preload_zero(bench, reads)
    log = CommandLog(bench, [reader])
    stream = LineWrites(bench.ports[writer], f"{name}-writes", writes)
    tasks = start_writes([stream])

    # Wait for the run to claim rank 0
    rank = env.dev[0].ranks[0]
    before = len(rank.mrw_log)
    for _ in range(ZQ_INTERVAL // 8 + 64):
        if len(rank.mrw_log) > before:
            break
        await ClockCycles(dut.clk, 8)
    run_start = env.cycle
    await ClockCycles(dut.clk, 100)
    await reads_one_at_a_time(bench, reader, reads, bound, gap=50)
    await stop_writes([stream], tasks)
    await env.reg_write("INIT_CTRL", 0)
    await answered_within(bench, ZQ_WAIT + 4000, f"{name}: after the write stream stopped")
    log.stop()
    await bench.finish()

    waits = log.read_waits(reader)
    dut._log.info("%s: ZQ MRW to rank 0 seen by cycle %d (%d MRWs), WAIT %d; port %d reads (AR, address, RD) %s",
                  name, run_start, len(rank.mrw_log) - before, ZQ_WAIT, reader,
                  [(ar, hex(address), rd) for ar, address, rd in waits])
    assert len(rank.mrw_log) > before, f"no ZQ run within {ZQ_INTERVAL} cycles"
    late = late_reads(waits, bound)
    assert len(waits) == ZQ_READS and not late, (
        f"port {reader} reads of rank 1 while a ZQ run holds rank 0 and port {writer} writes it: "
        f"{len(waits)} of {ZQ_READS} sent, late {describe_late(late, bound)}")


async def run_within(bench, traffic, count, cycles, what):
    """Run a generator to the end of its requests; fail naming the open requests if `cycles` pass first."""
    task = cocotb.start_soon(traffic.run(count=count))
    try:
        await with_timeout(task, cycles * CLK_PERIOD_NS, "ns")
    except SimTimeoutError:
        traffic.stop()
        pending = bench.model.outstanding()
        listing = "\n  ".join(f"{request} (issued at cycle {request.issue_cycle})" for request in pending[:8])
        raise AssertionError(f"{what}: {traffic.issued} of {count} requests sent, {len(pending)} still "
                             f"unanswered at cycle {bench.env.cycle}:\n  {listing}") from None


# Patrol scrubs with closed pages and a small drain window. The partial
# writes of one port and the scrubs wait in the write queue for their merge
# reads, which wait behind aged reads while the queue sits above LOW.

SCRUB_CTRL = 0x20157
SCRUB_PHY_CFG = 0x0002180A
SCRUB_CAPACITY_MB = 2
SCRUB_LINES = 48
SCRUB_REQUESTS = 400
SCRUB_INTERVAL = 2


@cocotb.test()
@only_on("small")
async def drain_ends_with_scrubs_waiting_for_reads(dut):
    name = "drain-scrub-merges"
    bench = await Bench(dut, name).start(ctrl=SCRUB_CTRL)
    env = bench.env
    env.watchdog(60000)
    rng = random.Random(named_seed(name))
    await env.reg_write("PHY_CFG", SCRUB_PHY_CFG)
    await env.reg_write("AGE_CAP", 795)
    await env.reg_write("WR_AGE_CAP", 1625)
    await env.reg_write("WATERMARK", 7 | 1 << 8)
    await env.reg_write("CAPACITY", SCRUB_CAPACITY_MB)
    await env.reg_write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    bench.model.capacity_mb = SCRUB_CAPACITY_MB

    span = SCRUB_CAPACITY_MB << 20
    lines = sorted({rng.randrange(span // LINE_BYTES) * LINE_BYTES for _ in range(4 * SCRUB_LINES)})
    lines = rng.sample(lines, SCRUB_LINES)
    preload_zero(bench, lines)
    traffic = RandomTraffic(bench.ports[0], f"{name}-port0", lines, write_fraction=0.5,
                            partial_fraction=0.4, narrow_fraction=0.5, depth=8)
    await run_within(bench, traffic, SCRUB_REQUESTS, 14000, f"{name}: one port's random traffic with scrubs")
    await answered_within(bench, 4000, name)
    await bench.finish()
    dut._log.info("%s: %d requests answered by cycle %d", name, traffic.issued, env.cycle)


# A slower DDR5-6400 bin: tRCD 66 tCK against tRAS 33 tCK. Two ports read and
# write lines of three rows in each of three banks, with low age caps so that
# drain writes age and miss in one bank. A row opened for an entry must not
# be closed before that entry's column command could go.

SLOW_RCD_TIMING = {"T_RCD": 66, "T_RAS": 33, "T_RC": 167}
SLOW_RCD_BANKS = ((2, 3), (5, 1), (7, 0))
SLOW_RCD_ROWS = (0x8ACE, 0x6139, 0x2F04)
SLOW_RCD_REQUESTS = 250


def empty_opens(commands):
    """(bank, ACT cycle, PRE cycle) of every row closed by a PRE with no column command since its ACT."""
    opened = {}
    found = []
    for cycle, kind, key in commands:
        bank = key[:4]
        if kind == "ACT":
            opened[bank] = cycle
        elif kind in ("RD", "WR"):
            opened.pop(bank, None)
        elif kind == "PRE" and bank in opened:
            found.append((bank, opened.pop(bank), cycle))
        elif kind in ("PREab", "REFab", "RFMab"):
            for other in [other for other in opened if other[:2] == bank[:2]]:
                del opened[other]
    return found


async def slow_rcd_traffic(dut, name, write_fraction):
    bench = await Bench(dut, name).start(timing=SLOW_RCD_TIMING)
    env = bench.env
    env.watchdog(60000)
    amap = bench.model.map
    await env.reg_write("AGE_CAP", 100)
    await env.reg_write("WR_AGE_CAP", 200)

    lines = [amap.address(bank_group=group, bank=bank, row=row, column=column)
             for group, bank in SLOW_RCD_BANKS for row in SLOW_RCD_ROWS for column in range(0, 64, 12)]
    preload_zero(bench, lines)
    log = CommandLog(bench, [])
    generators = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, write_fraction=write_fraction,
                                partial_fraction=0.0, narrow_fraction=0.0, depth=8)
                  for port in range(bench.build.ports)]
    tasks = [cocotb.start_soon(run_within(bench, generator, SLOW_RCD_REQUESTS, 12000,
                                          f"{name}: port {port}'s random traffic at T_RCD 66, T_RAS 33"))
             for port, generator in enumerate(generators)]
    try:
        for task in tasks:
            await task
        await answered_within(bench, 4000, name)
    finally:
        empty = empty_opens(log.commands)
        dut._log.info("%s: %d rows closed with no column command, first (bank, ACT, PRE) %s, last %s",
                      name, len(empty), empty[:6], empty[-2:])
    log.stop()
    await bench.finish()

    assert not empty, (f"{len(empty)} rows closed before a column command with T_RCD 66 and T_RAS 33, "
                       f"first (subchannel, rank, bg, bank), ACT and PRE cycles {empty[:4]}")


@cocotb.test()
@only_on("small")
async def slow_rcd_rows_stay_open_for_their_writes(dut):
    await slow_rcd_traffic(dut, "drain-slow-rcd", 0.5)


@cocotb.test()
@only_on("small")
async def slow_rcd_rows_stay_open_for_aged_reads(dut):
    await slow_rcd_traffic(dut, "drain-slow-rcd-reads", 0.0)
