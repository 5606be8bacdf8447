"""Queue caps, the admission reserve and the write-drain watermarks, seen from the ports and the device."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES, BurstType
from tb.vt_probe import ColumnWatch, PortProbe, clock_cycle, line_key
from tb.vt_traffic import Bench, LoopTraffic, named_seed

# Refresh would close the probe rows and break up drains, so we push T_REFI
# out of reach of every case and let the pulled-in refreshes go first.
QUIET_TIMING = {"T_REFI": 0xFFFF}
PULL_IN_SETTLE = 1200

# Front end and insert cycles around the admission bound
FRONT_END = 6
INSERT = 1
ISSUE_SLACK = 320

# Rows of the probe bank and of the held misses
PROBE_ROW = 0x20
MISS_ROW = 0x100


async def quiet_bench(dut, name):
    bench = await Bench(dut, name).start(timing=QUIET_TIMING)
    await ClockCycles(dut.clk, PULL_IN_SETTLE)
    return bench


def admission_bound(quanta, port):
    """Cycles from the head of a FIFO to its grant at these quanta, grant included, LAT_EN clear."""
    others = sum((quantum + 63) // 64 for other, quantum in enumerate(quanta) if other != port)
    return others + 2 if quanta[port] >= 128 else 2 * others + 2


async def bounds(bench, port):
    """(AR to RD, last W to B) bounds of the specification for a lone request of `port`."""
    env = bench.env
    quanta = [(await env.reg_read(f"QOS_QUANTUM({other})")) & 0xFFFF for other in range(bench.build.ports)]
    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    admission = admission_bound(quanta, port)
    return FRONT_END + admission + INSERT + age_cap + ISSUE_SLACK, FRONT_END + admission + INSERT


async def hold_acts(env, port):
    """No ACT token for the port from now on, so its row misses stay queued."""
    # A zero bucket depth holds the tokens
    await env.reg_write(f"QOS_ACT_BURST({port})", 0)
    await ClockCycles(env.dut.clk, 16)


async def release_acts(env, port):
    await env.reg_write(f"QOS_ACT_BURST({port})", env.regs["QOS_ACT_BURST_RESET"])


def miss_lines(bench, subchannel, count, first_row=MISS_ROW):
    """One line per closed bank, away from the probe bank, wrapping to further rows."""
    amap = bench.model.map
    banks = [(rank, group, bank) for rank in range(bench.build.ranks)
             for group in range(8) for bank in range(4) if (rank, group, bank) != (0, 0, 0)]
    lines = []
    for index in range(count):
        rank, group, bank = banks[index % len(banks)]
        lines.append(amap.address(subchannel=subchannel, rank=rank, bank_group=group, bank=bank,
                                  row=first_row + index // len(banks), column=index % 64))
    return lines


def probe_line(bench, subchannel, column):
    return bench.model.map.address(subchannel=subchannel, row=PROBE_ROW, column=column)


def preload_zero(bench, lines):
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))


class ColumnLog:
    """Cycle of the first RD and WR of every line key, and every column command in order."""

    def __init__(self, env):
        self.first = {}
        self.commands = []
        self.watch = ColumnWatch(env, self._seen)

    def _seen(self, kind, cycle, key):
        self.first.setdefault((kind, key), cycle)
        self.commands.append((cycle, kind, key))

    def cycle(self, kind, key):
        return self.first.get((kind, key))

    def stop(self):
        self.watch.stop()


async def wait_for(dut, condition, cycles, step=4):
    for _ in range(0, cycles, step):
        if condition():
            return True
        await ClockCycles(dut.clk, step)
    return condition()


# Read caps. The port gets no ACT token, so its row misses stay in the read
# queue. A read of the row that another port left open is a hit and goes at
# once if it is admitted. Admission is in AR order per subchannel, so when
# that hit issues every earlier miss is queued, and the port holds its cap.
# With the cap full, a further hit must never be admitted.

async def read_cap(bench, cap, subchannels, pairs=False):
    env = bench.env
    dut = bench.dut
    port, opener = 0, 1
    read_bound, _ = await bounds(bench, port)

    # Open the probe rows
    openers = [probe_line(bench, subchannel, 0) for subchannel in subchannels]
    preload_zero(bench, openers)
    for line in openers:
        await bench.ports[opener].read(line, length=2)

    # Misses up to one below the cap, then a hit
    misses = {subchannel: miss_lines(bench, subchannel, cap) for subchannel in subchannels}
    first_hits = {subchannel: probe_line(bench, subchannel, 1) for subchannel in subchannels}
    second_hits = {subchannel: probe_line(bench, subchannel, 2) for subchannel in subchannels}
    for subchannel in subchannels:
        preload_zero(bench, misses[subchannel] + [first_hits[subchannel], second_hits[subchannel]])
    miss_keys = {line_key(env, line) for lines in misses.values() for line in lines}

    log = ColumnLog(env)
    await hold_acts(env, port)
    driver = bench.ports[port]
    start = clock_cycle()
    if pairs:
        # Two reads of one line per FIXED burst, so one port can ask for more
        # entries than it may have AXI reads outstanding
        for index in range(0, cap - 1, 2):
            for subchannel in subchannels:
                count = min(2, cap - 1 - index)
                driver.issue_read(misses[subchannel][index], length=count, burst=BurstType.FIXED)
    else:
        for index in range(cap - 1):
            for subchannel in subchannels:
                driver.issue_read(misses[subchannel][index], length=2)
    for subchannel in subchannels:
        driver.issue_read(first_hits[subchannel], length=2)

    first_keys = [line_key(env, first_hits[subchannel]) for subchannel in subchannels]
    arrived = await wait_for(dut, lambda: all(log.cycle("RD", key) is not None for key in first_keys),
                             read_bound + 200)
    reached = max(log.cycle("RD", key) or 0 for key in first_keys) - start
    early = [key for key in miss_keys if log.cycle("RD", key) is not None]
    assert not early, f"misses of a port without ACT tokens issued: {sorted(early)[:4]}"
    assert arrived, (f"RQ_CAP {cap}: the hit behind {cap - 1} queued misses was not served within "
                     f"{read_bound} cycles, so admission stopped below the cap")

    # The last miss fills the cap, and the hit behind it must wait
    for subchannel in subchannels:
        driver.issue_read(misses[subchannel][cap - 1], length=2)
        driver.issue_read(second_hits[subchannel], length=2)
    second_keys = [line_key(env, second_hits[subchannel]) for subchannel in subchannels]
    await ClockCycles(dut.clk, read_bound + 200)
    leaked = [key for key in second_keys if log.cycle("RD", key) is not None]
    early = [key for key in miss_keys if log.cycle("RD", key) is not None]
    assert not early, f"misses of a port without ACT tokens issued: {sorted(early)[:4]}"
    assert not leaked, f"RQ_CAP {cap}: a hit was admitted while the port held {cap} queued misses"

    await release_acts(env, port)
    await bench.ports.drain()
    log.stop()
    dut._log.info("%s: RQ_CAP %d on subchannels %s, last first hit served %d cycles after the first read was "
                  "issued, the next hits not served in %d cycles",
                  bench.name, cap, list(subchannels), reached, read_bound + 200)


def reserve_limit(build, depth):
    """Entries one busy port can hold, the others holding none."""
    return depth - (build.ports - 1)


@cocotb.test()
async def read_cap_below_reserve(dut):
    bench = await quiet_bench(dut, "queue-read-cap")
    bench.env.watchdog(60000)
    cap = 6
    await bench.env.reg_write("QOS_QCAP(0)", cap | (bench.build.wq_depth << 8))
    await ClockCycles(dut.clk, 4)
    await read_cap(bench, cap, range(bench.build.subchannels))
    await bench.finish()


@cocotb.test()
async def read_cap_at_reset(dut):
    bench = await quiet_bench(dut, "queue-read-cap-reset")
    bench.env.watchdog(60000)
    build = bench.build
    cap = min(build.qcap_reset & 0x7F, reserve_limit(build, build.rq_depth))
    # One subchannel only, because the port has a reorder line per read line
    await read_cap(bench, cap, [0], pairs=cap > 31)
    await bench.finish()


# Write caps. A full write is answered with B at admission, so the B count
# of a port whose writes are all held misses is its write-queue occupancy.

async def settled_count(dut, probes, quiet=200, limit=4000):
    """B count of the probes once no new B has come for `quiet` cycles."""

    def total():
        return sum(len(probe.b) for probe in probes)

    count = total()
    still = 0
    for _ in range(0, limit, 8):
        await ClockCycles(dut.clk, 8)
        if total() == count:
            still += 8
            if still >= quiet:
                break
        else:
            count = total()
            still = 0
    return total()


@cocotb.test()
async def write_cap_below_reserve(dut):
    name = "queue-write-cap"
    bench = await quiet_bench(dut, name)
    env = bench.env
    build = bench.build
    env.watchdog(60000)
    rng = random.Random(named_seed(name))
    port = 0
    cap = 5
    extra = 2
    subchannels = range(build.subchannels)
    await env.reg_write(f"QOS_QCAP({port})", build.rq_depth | (cap << 8))
    await hold_acts(env, port)

    probe = PortProbe(dut, port)
    lines = {subchannel: miss_lines(bench, subchannel, cap + extra) for subchannel in subchannels}
    for index in range(cap + extra):
        for subchannel in subchannels:
            bench.ports[port].issue_write(lines[subchannel][index], rng.randbytes(LINE_BYTES), length=2,
                                          ident=rng.randrange(4))
    held = await settled_count(dut, [probe])
    await ClockCycles(dut.clk, 1000)
    later = len(probe.b)
    probe.stop()

    await release_acts(env, port)
    await bench.finish()
    expected = cap * build.subchannels
    dut._log.info("%s: WQ_CAP %d, %d writes acknowledged with the cap full, %d after 1000 more cycles",
                  name, cap, held, later)
    assert held == expected, f"WQ_CAP {cap} on {build.subchannels} subchannels: {held} writes admitted"
    assert later == held, f"WQ_CAP {cap}: {later - held} more writes admitted with the cap full"


# The reserve. Every port but the last holds write misses that cannot
# issue, so together they fill the write queue until one entry per other
# port is left. The last port starts late: its first write must be admitted
# within the admission bound, and its second must wait, because a port that
# holds an entry needs P - 1 free entries on top of its own.

@cocotb.test()
async def reserve_for_late_writer(dut):
    name = "queue-reserve-writes"
    bench = await quiet_bench(dut, name)
    env = bench.env
    build = bench.build
    env.watchdog(80000)
    rng = random.Random(named_seed(name))
    late = build.ports - 1
    holders = list(range(late))
    _, commit_bound = await bounds(bench, late)
    for port in holders + [late]:
        await hold_acts(env, port)

    # Enough writes for the holders to fill the queue, spread over them
    limit = reserve_limit(build, build.wq_depth)
    per_port = min(16, limit // len(holders) + 3)
    lines = miss_lines(bench, 0, per_port * len(holders) + 2)
    probes = {port: PortProbe(dut, port) for port in holders + [late]}
    for index in range(per_port):
        for port in holders:
            line = lines[index * len(holders) + port]
            bench.ports[port].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=rng.randrange(4))
    held = await settled_count(dut, [probes[port] for port in holders])
    counts = [len(probes[port].b) for port in holders]

    # The late port's first write, then a second one that must wait
    late_lines = lines[-2:]
    probe = probes[late]
    bench.ports[late].issue_write(late_lines[0], rng.randbytes(LINE_BYTES), length=2)
    admitted = await wait_for(dut, lambda: len(probe.b) > 0, commit_bound + 1000)
    assert admitted, f"late port's first write not admitted with {build.wq_depth - held} WQ entries free"
    waited = probe.b[0] - probe.w_last[0]
    bench.ports[late].issue_write(late_lines[1], rng.randbytes(LINE_BYTES), length=2)
    await ClockCycles(dut.clk, 1000)
    second = len(probe.b) - 1
    after = sum(len(probes[port].b) for port in holders)
    for found in probes.values():
        found.stop()

    for port in holders + [late]:
        await release_acts(env, port)
    await bench.finish()
    dut._log.info("%s: holders %s acknowledged %s (%d of %d WQ entries), late port last W to B %d cycles "
                  "(bound %d), its second write admitted: %s", name, holders, counts, held, build.wq_depth,
                  waited, commit_bound, bool(second))
    assert held == limit, (
        f"ports holding entries filled {held} WQ entries, {build.ports - 1} of {build.wq_depth} must stay free")
    assert waited <= commit_bound, (
        f"late port's first write took {waited} cycles from last W to B, bound {commit_bound}")
    assert after == held, f"holders got {after - held} more entries once the late port held one"
    assert not second, "late port's second write was admitted with only P - 2 entries free"


# The same for the read queue. The holders' misses fill it until one entry
# per other port is left. The late port's first hit must be admitted and
# served, and once its own held miss is queued, a second hit must wait.

@cocotb.test()
async def reserve_for_late_reader(dut):
    bench = await quiet_bench(dut, "queue-reserve-reads")
    env = bench.env
    build = bench.build
    env.watchdog(80000)
    late = build.ports - 1
    holders = list(range(late))
    read_bound, _ = await bounds(bench, late)

    opener, first_hit, second_hit = (probe_line(bench, 0, column) for column in range(3))
    limit = reserve_limit(build, build.rq_depth)
    per_port = min(32, limit // len(holders) + 3)
    lines = miss_lines(bench, 0, per_port * len(holders))
    late_miss = miss_lines(bench, 0, 1, first_row=MISS_ROW + 0x40)[0]
    preload_zero(bench, lines + [opener, first_hit, second_hit, late_miss])
    await bench.ports[late].read(opener, length=2)
    for port in holders + [late]:
        await hold_acts(env, port)

    log = ColumnLog(env)
    for index in range(per_port):
        for port in holders:
            bench.ports[port].issue_read(lines[index * len(holders) + port], length=2)
    await ClockCycles(dut.clk, 400)

    start = clock_cycle()
    bench.ports[late].issue_read(first_hit, length=2)
    first_key = line_key(env, first_hit)
    served = await wait_for(dut, lambda: log.cycle("RD", first_key) is not None, read_bound + 200)
    assert served, f"late port's hit not served within {read_bound} cycles with the holders at the reserve"
    waited = log.cycle("RD", first_key) - start

    bench.ports[late].issue_read(late_miss, length=2)
    bench.ports[late].issue_read(second_hit, length=2)
    await ClockCycles(dut.clk, read_bound + 200)
    leaked = log.cycle("RD", line_key(env, second_hit))
    miss_keys = {line_key(env, line) for line in lines + [late_miss]}
    early = [key for key in miss_keys if log.cycle("RD", key) is not None]

    for port in holders + [late]:
        await release_acts(env, port)
    await bench.ports.drain()
    log.stop()
    await bench.finish()
    dut._log.info("%s: late port's first hit served %d cycles after it was issued (bound %d), "
                  "its second hit served while its miss was queued: %s", bench.name, waited, read_bound,
                  leaked is not None)
    assert not early, f"misses of ports without ACT tokens issued: {sorted(early)[:4]}"
    assert leaked is None, "late port's second read was admitted while it held an entry and P - 2 were free"


# Write-drain watermarks. One port reads row hits of one bank all the time,
# so a read is always eligible, and another port writes full lines into
# open rows of the other bank groups. Each batch of writes tops the write
# queue up to exactly HIGH, counted as B less WR, and then waits until the
# drain it started is over. WR_AGE_CAP is pushed out of reach, so HIGH is
# the only cause of a drain.

READ_DEPTH = 16
DRAIN_ROUNDS = 6
WRITE_ROW = 0x40
READ_ROW = 0x30


def bursts(commands):
    """[first cycle, last cycle, count] of every run of WR without a RD in between."""
    runs = []
    open_run = False
    for cycle, kind, _ in commands:
        if kind == "WR":
            if open_run:
                runs[-1][1] = cycle
                runs[-1][2] += 1
            else:
                runs.append([cycle, cycle, 1])
                open_run = True
        else:
            open_run = False
    return runs


async def start_reads(bench, name, port):
    """Row hits of one row of bank group 0, kept queued at the port's full byte rate."""
    env = bench.env
    lines = [bench.model.map.address(row=READ_ROW, column=column) for column in range(64)]
    preload_zero(bench, lines)
    await env.reg_write(f"QOS_BYTE_RATE({port})", 0xFFFF)
    reads = LoopTraffic(bench.ports[port], f"{name}-reads", lines, depth=READ_DEPTH, ids=8)
    task = cocotb.start_soon(reads.run(count=10 ** 6))
    await ClockCycles(env.dut.clk, 300)
    return reads, task


async def drain_bursts(dut, name, watermark=None):
    bench = await quiet_bench(dut, name)
    env = bench.env
    build = bench.build
    env.watchdog(100000)
    rng = random.Random(named_seed(name))
    writer, reader = 0, 1
    amap = bench.model.map
    if watermark is not None:
        await env.reg_write("WATERMARK", watermark[0] | watermark[1] << 8)
    value = await env.reg_read("WATERMARK")
    high, low = value & 0x3F, (value >> 8) & 0x3F
    assert 0 < low < high <= reserve_limit(build, build.wq_depth)
    await env.reg_write("WR_AGE_CAP", 0xFFFF)
    reads, read_task = await start_reads(bench, name, reader)

    write_lines = [amap.address(bank_group=1 + index % 7, row=WRITE_ROW, column=(index // 7) % 64)
                   for index in range(DRAIN_ROUNDS * high)]
    probe = PortProbe(dut, writer)
    log = ColumnLog(env)

    def wr_count():
        return sum(1 for _, kind, _ in log.commands if kind == "WR")

    written = 0
    batch_ends = []
    queued = []
    for round_index in range(DRAIN_ROUNDS):
        held = len(probe.b) - wr_count()
        queued.append(held)
        assert held < high, f"round {round_index}: {held} writes queued after a drain, HIGH is {high}"
        for line in write_lines[written:written + high - held]:
            bench.ports[writer].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=rng.randrange(4))
        written += high - held
        await bench.ports[writer].drain()
        batch_ends.append(probe.w_last[-1])

        # Over once a RD follows the last WR of the new burst
        def drained():
            runs = bursts(log.commands)
            return len(runs) > round_index and log.commands[-1][1] == "RD" and log.commands[-1][0] > runs[-1][1]

        assert await wait_for(dut, drained, 3000), (
            f"round {round_index}: no drain with the write queue at HIGH {high}")
        await ClockCycles(dut.clk, 100)

    runs = bursts(log.commands)
    commands = list(log.commands)
    reads.stop()
    await read_task
    log.stop()
    probe.stop()
    await bench.finish()

    spans = []
    for first, last, _ in runs:
        before = max(cycle for cycle, kind, _ in commands if kind == "RD" and cycle < first)
        after = min(cycle for cycle, kind, _ in commands if kind == "RD" and cycle > last)
        spans.append(after - before)
    counts = [count for _, _, count in runs]
    dut._log.info("%s: HIGH %d, LOW %d, queued before each batch %s, WR per drain %s, "
                  "RD to RD across each drain %s cycles, last W of each batch %s, first WR of each drain %s",
                  name, high, low, queued, counts, spans, batch_ends, [run[0] for run in runs])
    assert len(runs) == DRAIN_ROUNDS, f"{len(runs)} write bursts for {DRAIN_ROUNDS} drains: {counts}"
    for (first, _, _), end in zip(runs, batch_ends):
        assert first > end, f"drain started in cycle {first}, before the write that reached HIGH (last W {end})"

    # The issue bound's cost of one drain. The first drain opens its rows, so
    # it is left out.
    timing = env.timing_shadow
    turnarounds = -(-timing["T_WTR_L"] // 8) - (-timing["T_RTW"] // 8)
    assert max(spans[1:]) <= high - low + turnarounds, (
        f"RD to RD across a drain took up to {max(spans[1:])} cycles, HIGH - LOW writes and the "
        f"turnarounds take {high - low + turnarounds}")
    assert all(count == high - low for count in counts), (
        f"WR per drain {counts}, each drain should take the queue from HIGH {high} to LOW {low}")


@cocotb.test()
async def drain_bursts_at_reset_watermarks(dut):
    await drain_bursts(dut, "queue-drain-reset")


@cocotb.test()
async def drain_bursts_at_other_watermarks(dut):
    build = "large" if "large" in dut._name else "small"
    await drain_bursts(dut, "queue-drain-set", (16, 5) if build == "large" else (9, 2))


# A lone write below the watermark waits while reads flow and goes once it
# is older than WR_AGE_CAP, within the issue bound after that.

AGED_CAP = 400
AGED_WRITES = 4


@cocotb.test()
async def aged_write_starts_drain(dut):
    name = "queue-aged-write"
    bench = await quiet_bench(dut, name)
    env = bench.env
    env.watchdog(100000)
    rng = random.Random(named_seed(name))
    writer, reader = 0, 1
    amap = bench.model.map
    await env.reg_write("WR_AGE_CAP", AGED_CAP)

    reads, read_task = await start_reads(bench, name, reader)

    probe = PortProbe(dut, writer)
    log = ColumnLog(env)
    ages = []
    for index in range(AGED_WRITES):
        line = amap.address(bank_group=1 + index, row=WRITE_ROW, column=index)
        await bench.ports[writer].write(line, rng.randbytes(LINE_BYTES), length=2)
        key = line_key(env, line)
        assert await wait_for(dut, lambda: log.cycle("WR", key) is not None, AGED_CAP + ISSUE_SLACK + 400), (
            f"aged write {index} not written")
        issued = log.cycle("WR", key)
        ages.append((issued - probe.w_last[-1], issued - probe.b[-1]))
        await ClockCycles(dut.clk, 50)

    reads.stop()
    await read_task
    log.stop()
    probe.stop()
    await bench.finish()
    dut._log.info("%s: WR_AGE_CAP %d, WR after last W and after B %s", name, AGED_CAP, ages)
    for since_data, since_commit in ages:
        # The insert lies between the last W beat and the cycle after B
        assert since_data > AGED_CAP, f"write issued {since_data} cycles after its data, before WR_AGE_CAP"
        assert since_commit <= AGED_CAP + ISSUE_SLACK + 1, (
            f"write issued {since_commit} cycles after B, bound WR_AGE_CAP + {ISSUE_SLACK}")


# A drain in front of an aged read. Port 1 keeps reading row hits of one
# row of bank B, and port 0 fills the write queue above HIGH with writes to
# another row of B, so the drain that HIGH starts has to close the row that
# port 1's queued hits still want. Port 0 then reads a third row of B. By
# the issue bound every read and write goes within the bound of its own
# insert, with at most one drain of HIGH - LOW writes in front of each of
# the read's PRE, ACT and RD.

HELD_BANK = {"bank_group": 2, "bank": 1}
HELD_ROWS = {"hits": 0x30, "writes": 0x40, "aged": 0x50}
HIT_DEPTH = 4
BANK_CYCLE = 24


class PortLog:
    """AR cycle and address of every read of a port, last W and B cycles of its writes."""

    def __init__(self, dut, port):
        self.reads = []
        self.probe = PortProbe(dut, port)
        self.probe.listeners.append(self._seen)

    def _seen(self, kind, cycle, value):
        if kind == "ar":
            self.reads.append((cycle, value))

    def stop(self):
        self.probe.stop()


def first_after(cycles, start):
    later = [cycle for cycle in cycles if cycle > start]
    return min(later) if later else None


def read_issues(env, port_logs, commands):
    """(port, AR cycle, key, RD cycle) of every read, in AR order per port."""
    rds = {}
    for cycle, kind, key in commands:
        if kind == "RD":
            rds.setdefault(key, []).append(cycle)
    issued = []
    for port, log in port_logs.items():
        for ar, address in log.reads:
            key = line_key(env, address)
            issued.append((port, ar, key, first_after(rds.get(key, []), ar)))
    taken = [(key, rd) for _, _, key, rd in issued if rd is not None]
    assert len(taken) == len(set(taken)), "two reads of one line were outstanding together"
    return issued


def older_aged(reads, read, start, admitted, age_cap):
    """Reads to the bank of `read` that can be older than it and were still queued once it was aged.

    Counted generously: older when the AR came before the read's latest
    possible insert, still queued when the RD came after the read's AR plus
    AGE_CAP and before the read's own RD.
    """
    port, ar, key, rd = read
    return sum(1 for other in reads if other is not read and other[2][:4] == key[:4]
               and other[1] <= start + admitted and other[3] is not None and ar + age_cap < other[3] < rd)


@cocotb.test()
@only_on("small")
async def aged_read_behind_drain_of_row_misses(dut):
    name = "queue-drain-held-row"
    bench = await quiet_bench(dut, name)
    env = bench.env
    build = bench.build
    env.watchdog(40000)
    rng = random.Random(named_seed(name))
    writer, reader = 0, 1
    amap = bench.model.map

    quanta = [(await env.reg_read(f"QOS_QUANTUM({port})")) & 0xFFFF for port in range(build.ports)]
    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    write_age_cap = (await env.reg_read("WR_AGE_CAP")) & 0xFFFF
    watermark = await env.reg_read("WATERMARK")
    high, low = watermark & 0x3F, (watermark >> 8) & 0x3F
    admitted = {port: FRONT_END + admission_bound(quanta, port) + INSERT for port in range(build.ports)}
    write_issue_bound = write_age_cap + ISSUE_SLACK
    writes = min(high + 2, reserve_limit(build, build.wq_depth))

    hit_lines = [amap.address(row=HELD_ROWS["hits"], column=column, **HELD_BANK) for column in range(64)]
    write_lines = [amap.address(row=HELD_ROWS["writes"], column=column, **HELD_BANK) for column in range(writes)]
    aged_line = amap.address(row=HELD_ROWS["aged"], column=5, **HELD_BANK)
    preload_zero(bench, hit_lines + [aged_line])

    logs = {port: PortLog(dut, port) for port in (writer, reader)}
    commands = []
    watch = ColumnWatch(env, lambda kind, cycle, key: commands.append((cycle, kind, key)), rows=True)

    # Row hits of port 1 keep the held row open and some of them queued
    await env.reg_write(f"QOS_BYTE_RATE({reader})", 0xFFFF)
    hits = LoopTraffic(bench.ports[reader], f"{name}-hits", hit_lines, depth=HIT_DEPTH, ids=4)
    hit_task = cocotb.start_soon(hits.run(count=10 ** 6))
    await ClockCycles(dut.clk, 300)

    # Writes above HIGH to another row of the bank, then the read of a third row
    for line in write_lines:
        bench.ports[writer].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=0)
    await bench.ports[writer].drain()
    aged = bench.ports[writer].issue_read(aged_line, length=2, ident=1)
    aged_key = line_key(env, aged_line)
    write_keys = [line_key(env, line) for line in write_lines]

    def settled():
        issued = {key for _, kind, key in commands if kind in ("RD", "WR")}
        return aged_key in issued and all(key in issued for key in write_keys)

    finished = await wait_for(dut, settled, write_issue_bound + 4000)
    hits.stop()
    await hit_task
    await aged.wait()
    await ClockCycles(dut.clk, 50)
    watch.stop()
    for log in logs.values():
        log.stop()
    await bench.finish()
    assert finished, f"the aged read or a write of the drain was not issued in {write_issue_bound + 4000} cycles"

    # Read bounds, from the AR or from the port's previous RD, whichever is later
    reads = read_issues(env, logs, commands)
    late_reads = []
    last_rd = {}
    for read in reads:
        port, ar, key, rd = read
        assert rd is not None, f"port {port}: no RD for the read of {key} (AR in cycle {ar})"
        start = max(ar, last_rd.get(port, ar))
        last_rd[port] = max(rd, last_rd.get(port, rd))
        older = older_aged(reads, read, start, admitted[port], age_cap)
        bound = admitted[port] + age_cap + ISSUE_SLACK + BANK_CYCLE * older
        if rd - start > bound:
            late_reads.append((rd - start, bound, port, key, older))

    # Write bounds: B after the last W beat, WR after B
    probe = logs[writer].probe
    wrs = {key: cycle for cycle, kind, key in reversed(commands) if kind == "WR"}
    late_commits = []
    late_writes = []
    last_wr = 0
    for index, key in enumerate(write_keys):
        start = max(probe.w_last[index], last_wr)
        if probe.b[index] - start > admitted[writer]:
            late_commits.append((probe.b[index] - start, key))
        if wrs[key] - probe.b[index] > write_issue_bound:
            late_writes.append((wrs[key] - probe.b[index], key))
        last_wr = max(last_wr, wrs[key])

    aged_read = [read for read in reads if read[2] == aged_key][0]
    row_commands = [(cycle, kind, hex(key[4]) if kind == "ACT" else "") for cycle, kind, key in commands
                    if kind in ("ACT", "PRE") and key[1:4] == aged_key[1:4]]
    columns = [command for command in commands if command[1] in ("RD", "WR")]
    runs = bursts(columns)
    reached = probe.b[high - 1]
    idle = sum(1 for cycle, _, _ in columns if reached < cycle < runs[0][0])
    dut._log.info("%s: HIGH %d, LOW %d, %d writes, B of write %d in cycle %d, %d RD between it and the first WR "
                  "in cycle %d, aged read AR %d, RD %d (%d cycles); WR runs [first, last, count] %s; "
                  "PRE and ACT of the bank %s; %d reads, worst %s",
                  name, high, low, writes, high, reached, idle, runs[0][0], aged_read[1],
                  aged_read[3], aged_read[3] - aged_read[1], runs, row_commands[:12], len(reads),
                  max(late_reads, default=None))
    queued_hits = [read for read in reads if read[0] == reader and read[1] < reached < read[3]]
    failures = []
    if not queued_hits:
        failures.append(f"no hit of port {reader} was queued when the write queue reached HIGH in cycle {reached}")
    if late_reads:
        late = ", ".join(f"port {port} row 0x{key[4]:x} {wait} against {bound}"
                         for wait, bound, port, key, _ in sorted(late_reads, reverse=True))
        failures.append(f"{len(late_reads)} of {len(reads)} reads over their issue bound: {late}")
    if late_commits:
        failures.append(f"writes answered late: {late_commits}")
    if late_writes:
        failures.append(f"writes issued over WR_AGE_CAP + {ISSUE_SLACK} after B: {late_writes}")
    assert not failures, "\n".join(failures)
