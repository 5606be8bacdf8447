"""A port without ACT tokens next to a port that shares a line or rows with it."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES, BurstType
from tb.vt_probe import PortProbe, clock_cycle
from tb.vt_traffic import Bench, RandomTraffic, named_seed
from top_act_burst_one import (FRONT_END, INSERT, ISSUE_SLACK, WriteLog, admission_bound, end_checks, place,
                               preload_zero, random_lines, restore_bucket, write_issue_bound)

SERVED = 0
EMPTY = 1
OWN_LINES = 8
EXTRA = 4
GAP = 600
FILL_LINES = 4

# The specification gives no figure from a RD to its R beats. We allow RDLAT
# and this many cycles for the ECC check and the return path.
RETURN_SLACK = 16


async def empty_bucket(env, port):
    await env.reg_write(f"QOS_ACT_RATE({port})", 0)
    await env.reg_write(f"QOS_ACT_BURST({port})", 0)
    await ClockCycles(env.dut.clk, 16)


async def read_return(env):
    return ((await env.reg_read("PHY_CFG")) >> 8) & 0x1F


async def read_issue_bound(bench, port):
    """Cycles from an AR to its RD with the reset settings."""
    age_cap = (await bench.env.reg_read("AGE_CAP")) & 0xFFFF
    return FRONT_END + await admission_bound(bench, port) + INSERT + age_cap + ISSUE_SLACK


async def one_at_a_time(bench, port):
    """Cycles one further request of `port` may take when the port only gets one entry in at a time.

    With no read eligible a drain starts at once, and with no other read
    eligible a read goes first, so each request is admitted and issued before
    the next one finds room: front end, admission, insert and the issue terms.
    """
    return FRONT_END + await admission_bound(bench, port) + INSERT + ISSUE_SLACK


def own_lines(bench, rng, line_x, used):
    """Port 0's own lines, the first in X's bank at another row."""
    amap = bench.model.map
    where = amap.decode(line_x)
    neighbour = amap.address(subchannel=where.subchannel, rank=where.rank, bank_group=where.bank_group,
                             bank=where.bank, row=where.row ^ 0x100, column=rng.randrange(64))
    used.add(place(amap, neighbour))
    return [neighbour] + random_lines(bench, rng, where.subchannel, OWN_LINES - 1, used)


def late(requests, start, bound):
    return [(hex(request.arguments["address"]), None if request.answered is None else request.answered - start)
            for request in requests if request.answered is None or request.answered - start > bound]


async def wait_answered(bench, requests, until):
    while bench.env.cycle < until and not all(request.answered is not None for request in requests):
        await ClockCycles(bench.dut.clk, 16)


# Port 1 holds line X with a read that cannot take its ACT, port 0 queues
# behind it on X, and port 1 fills the queue with misses of its own. Port 0
# must still be served: X once its turn comes, then its own lines, one of
# them in X's bank.

@cocotb.test()
async def held_read_line_shared_with_writes(dut):
    name = "token-share-writes"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(40000)
    rng = random.Random(named_seed(name))
    served, empty = bench.ports[SERVED], bench.ports[EMPTY]
    await empty_bucket(env, EMPTY)

    used = set()
    line_x = random_lines(bench, rng, 0, 1, used)[0]
    fill = random_lines(bench, rng, 0, build.wq_depth + EXTRA, used)
    own = own_lines(bench, rng, line_x, used)
    preload_zero(bench, [line_x])
    log = WriteLog(env)

    empty.issue_read(line_x, length=2, ident=0)
    await ClockCycles(dut.clk, 50)
    start = env.cycle
    shared = served.issue_write(line_x, rng.randbytes(LINE_BYTES), length=2, ident=0)
    await shared.wait()
    for index, line in enumerate(fill):
        empty.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=index % 4)
    while env.cycle < start + GAP:
        await ClockCycles(dut.clk, 8)
    writes = [served.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=index % 4)
              for index, line in enumerate(own)]

    # Line X within the write issue bound, then one write at a time
    shared_bound = await write_issue_bound(bench, SERVED)
    bound = shared_bound + OWN_LINES * await one_at_a_time(bench, SERVED)
    await wait_answered(bench, writes, start + bound + 1)
    while env.cycle <= start + shared_bound and log.written(env, line_x) is None:
        await ClockCycles(dut.clk, 16)
    shared_written = log.written(env, line_x)
    slow = late(writes, start, bound)

    await restore_bucket(env, EMPTY)
    await end_checks(bench, f"{name}: after port {EMPTY}'s ACT bucket went back to reset")
    log.stop()

    dut._log.info("%s: port %d's write of X at cycle %d, its WR %s cycles later (bound %d), its own writes "
                  "answered after %s cycles (bound %d)", name, SERVED, start,
                  None if shared_written is None else shared_written - start, shared_bound,
                  [request.answered - start for request in writes], bound)
    assert not slow, (
        f"port {SERVED} behind port {EMPTY}'s held read of 0x{line_x:x} with {len(fill)} held writes of port {EMPTY}: "
        f"{len(slow)} of {OWN_LINES} own writes without B within {bound} cycles, (line, cycles) {slow[:4]}")
    assert shared_written is not None and shared_written - start <= shared_bound, (
        f"port {SERVED}'s write of 0x{line_x:x} behind port {EMPTY}'s held read not at the DRAM within "
        f"{shared_bound} cycles")


@cocotb.test()
async def held_read_line_shared_with_reads(dut):
    name = "token-share-reads"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(40000)
    rng = random.Random(named_seed(name))
    served, empty = bench.ports[SERVED], bench.ports[EMPTY]
    await empty_bucket(env, EMPTY)

    # Port 1 fills the RQ of subchannel 0 with FIXED bursts, each FILL_LINES
    # reads of one line, because its reorder buffer takes fewer lines than a
    # large-build RQ holds when INCR bursts spread them over both subchannels
    used = set()
    line_x = random_lines(bench, rng, 0, 1, used)[0]
    fill = random_lines(bench, rng, 0, -(-(build.rq_depth + EXTRA) // FILL_LINES), used)
    own = own_lines(bench, rng, line_x, used)
    preload_zero(bench, [line_x] + own + fill)

    empty.issue_read(line_x, length=2, ident=0)
    await ClockCycles(dut.clk, 50)
    start = env.cycle
    shared = served.issue_read(line_x, length=2, ident=0)
    for index, line in enumerate(fill):
        empty.issue_read(line, length=FILL_LINES, burst=BurstType.FIXED, ident=index % 4)
    while env.cycle < start + GAP:
        await ClockCycles(dut.clk, 8)
    reads = [served.issue_read(line, length=2, ident=1 + index % 3) for index, line in enumerate(own)]

    # Line X within the read issue bound, then one read at a time
    returned = await read_return(env) + RETURN_SLACK
    shared_bound = await read_issue_bound(bench, SERVED) + returned
    bound = shared_bound + OWN_LINES * await one_at_a_time(bench, SERVED)
    await wait_answered(bench, reads + [shared], start + bound + 1)
    slow = late(reads, start, bound)
    shared_late = late([shared], start, shared_bound)

    await restore_bucket(env, EMPTY)
    await end_checks(bench, f"{name}: after port {EMPTY}'s ACT bucket went back to reset")

    dut._log.info("%s: port %d's read of X at cycle %d answered %d cycles later (bound %d), its own reads "
                  "after %s cycles (bound %d)", name, SERVED, start, shared.answered - start, shared_bound,
                  [request.answered - start for request in reads], bound)
    assert not slow, (
        f"port {SERVED} behind port {EMPTY}'s held read of 0x{line_x:x} with {len(fill) * FILL_LINES} held reads of "
        f"port {EMPTY}: {len(slow)} of {OWN_LINES} own reads unanswered within {bound} cycles, "
        f"(line, cycles) {slow[:4]}")
    assert not shared_late, (
        f"port {SERVED}'s read of 0x{line_x:x} behind port {EMPTY}'s held read unanswered within {shared_bound} "
        f"cycles: {shared_late}")


# Both ports stream reads and full writes over the same rows, and port 1's
# bucket is emptied under way. Port 0's oldest request is then a queued read,
# which keeps the read issue bound (one bank cycle more for each older aged
# read of its bank, at most RQ depth - 1 of them), or a write waiting for
# room, which gets it once port 0's queued writes are written (write issue
# bound) and is then admitted. Port 0 is answered at least that often.

MIXED_WARMUP = 1000
MIXED_BANKS = 4
MIXED_ROWS = 4
MIXED_COLUMNS = 4
MIXED_WRITES = (0.5, 0.7)
MIXED_DEPTH = (8, 16)
MIXED_WINDOW = 5000
BANK_CYCLE = 24


@cocotb.test()
@only_on("small")
async def mixed_streams_with_emptied_bucket(dut):
    name = "token-share-mixed"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(40000)
    amap = bench.model.map
    lines = [amap.address(bank_group=group, bank=1, row=row, column=column)
             for group in range(MIXED_BANKS) for row in range(0x210, 0x210 + MIXED_ROWS)
             for column in range(0, 64, 64 // MIXED_COLUMNS)]
    preload_zero(bench, lines)

    probe = PortProbe(dut, SERVED)
    streams = [RandomTraffic(bench.ports[port], f"{name}-{port}", lines, write_fraction=MIXED_WRITES[port],
                             partial_fraction=0.0, narrow_fraction=0.0, depth=MIXED_DEPTH[port])
               for port in range(build.ports)]
    tasks = [cocotb.start_soon(stream.run(count=10 ** 6)) for stream in streams]
    await ClockCycles(dut.clk, MIXED_WARMUP)
    await empty_bucket(env, EMPTY)
    start = clock_cycle()
    await ClockCycles(dut.clk, MIXED_WINDOW)
    until = clock_cycle()

    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    reads = age_cap + ISSUE_SLACK + (build.rq_depth - 1) * BANK_CYCLE + await read_return(env) + RETURN_SLACK
    bound = max(reads, await write_issue_bound(bench, SERVED))

    await restore_bucket(env, EMPTY)
    for stream in streams:
        stream.stop()
    for task in tasks:
        await task
    await end_checks(bench, f"{name}: after the streams stopped")

    probe.stop()
    answers = sorted(cycle for cycle in probe.b + [end for _, end, _ in probe.read_log] if start <= cycle <= until)
    marks = [start] + answers + [until]
    gap, at = max((later - earlier, earlier) for earlier, later in zip(marks, marks[1:]))
    dut._log.info("%s: port %d answered %d requests in the %d cycles after port %d's bucket was emptied, longest "
                  "gap %d cycles from cycle %d, bound %d", name, SERVED, len(answers), MIXED_WINDOW, EMPTY, gap, at,
                  bound)
    assert gap <= bound, (
        f"port {SERVED} answered no request for {gap} cycles from cycle {at}, {at - start} cycles after port "
        f"{EMPTY}'s ACT bucket was emptied under shared rows (bound {bound})")
