"""Directed cases from the design review: hangs, refresh under row hits, page policies and QoS escapes."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_model import LINE_BYTES
from tb.vt_traffic import (Bench, HammerTraffic, LoopTraffic, RandomTraffic, SequentialTraffic,
                           fill_lines, latency_report, named_seed)

# Partial-write line rate against the same lines as a full read and a full write
PARTIAL_RATE_RATIO = 0.95


def bank_lines(bench, row, count, subchannel=0, rank=0, bank_group=0, bank=0):
    """`count` lines in one row of one bank, column by column."""
    amap = bench.model.map
    return [amap.address(subchannel=subchannel, rank=rank, bank_group=bank_group, bank=bank,
                         row=row, column=column % 64) for column in range(count)]


def spread_lines(bench, rng, count, rows):
    amap = bench.model.map
    return sorted({amap.address(subchannel=rng.randrange(bench.build.subchannels),
                                rank=rng.randrange(bench.build.ranks),
                                bank_group=rng.randrange(8), bank=rng.randrange(4),
                                row=rng.choice(rows), column=rng.randrange(64))
                   for _ in range(count)})


def start_all(generators, count):
    return [cocotb.start_soon(g.run(count=count)) for g in generators]


async def stop_all(generators, tasks):
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task


async def read_load(bench, ports, lines, name):
    """Reads only, as fast as the ports take them, from every listed port."""
    generators = [RandomTraffic(bench.ports[port], f"{name}-load{port}", lines,
                                write_fraction=0.0, narrow_fraction=0.0, depth=32, ids=8)
                  for port in ports]
    return generators, start_all(generators, 10 ** 6)


# DR1: a write then a read of the same line must finish under read load

async def write_then_read_under_load(dut, name, partial):
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    lines = spread_lines(bench, rng, 128, rows=(0x30, 0x31, 0x32))
    await fill_lines(bench.ports[0], lines, f"{name}-fill")
    load_ports = range(1, bench.build.ports)
    generators, tasks = await read_load(bench, load_ports, lines, name)
    await ClockCycles(dut.clk, 500)

    driver = bench.ports[0]
    worst = 0
    for _ in range(40):
        line = rng.choice(lines)
        strobes = [int(rng.random() < 0.5) for _ in range(LINE_BYTES)] if partial else None
        start = env.cycle
        await driver.write(line, rng.randbytes(LINE_BYTES), length=2, ident=3, strobes=strobes)
        await driver.read(line, length=2, ident=3)
        if env.cycle - start > worst:
            worst, slowest = env.cycle - start, line

    dut._log.info("%s: worst write+read %d cycles\n%s", name, worst, latency_report(bench.model))
    await stop_all(generators, tasks)
    await bench.finish()
    assert worst < 20000, f"hang: write then read of 0x{slowest:x} took {worst} cycles"


@cocotb.test()
async def dr1_full_write_then_read_under_read_load(dut):
    await write_then_read_under_load(dut, "dr1-full", partial=False)


@cocotb.test()
async def dr1_partial_write_then_read_under_read_load(dut):
    await write_then_read_under_load(dut, "dr1-partial", partial=True)


# DR16: a stream of partial writes moves data correctly, and nearly as fast as
# reading and rewriting each line whole

async def line_stream(bench, regions, rng, partial):
    """Lines per cycle per subchannel of one pass over every region."""
    env = bench.env
    start = env.cycle
    for port, lines in enumerate(regions):
        driver = bench.ports[port]
        for line in lines:
            data = rng.randbytes(LINE_BYTES)
            if partial:
                strobes = [int(rng.random() < 0.5) for _ in range(LINE_BYTES)]
                driver.issue_write(line, data, length=2, ident=rng.randrange(4), strobes=strobes)
            else:
                driver.issue_read(line, length=2, ident=rng.randrange(4))
                driver.issue_write(line, data, length=2, ident=rng.randrange(4))
    await bench.ports.drain()
    count = sum(len(lines) for lines in regions)
    return count / (env.cycle - start) / bench.build.subchannels


@cocotb.test()
async def dr16_partial_write_stream(dut):
    name = "dr16-partial-stream"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    writers = max(1, bench.build.ports // 2)
    regions = []
    for port in range(writers):
        await env.reg_write(f"QOS_BYTE_RATE({port})", 0xFFFF)
        base = bench.model.map.address(rank=port % bench.build.ranks, bank=port % 4,
                                       row=0x50 + port)
        lines = [base + n * LINE_BYTES for n in range(512)]
        await fill_lines(bench.ports[port], lines, f"{name}-fill-{port}")
        regions.append(lines)

    partial = await line_stream(bench, regions, rng, partial=True)
    whole = await line_stream(bench, regions, rng, partial=False)
    dut._log.info("%s: partial writes %.3f lines per cycle per subchannel, full read and "
                  "write of the same lines %.3f, ratio %.3f", name, partial, whole, partial / whole)

    for port, lines in enumerate(regions):
        for line in lines:
            bench.ports[port].issue_read(line, length=2)
    await bench.finish()
    assert partial >= PARTIAL_RATE_RATIO * whole, (
        f"partial writes moved {partial:.3f} lines per cycle per subchannel, "
        f"{partial / whole:.1%} of the {whole:.3f} of a full read and write per line, "
        f"target {PARTIAL_RATE_RATIO:.0%}")


# DR2: refresh and urgent refresh under a continuous row-hit stream

async def refresh_under_row_hits(dut, name, ctrl, postpone):
    bench = await Bench(dut, name).start(ctrl=ctrl)
    env = bench.env
    env.watchdog(600000)
    await env.reg_write("REF_CFG", postpone | 1 << 4)
    lines = bank_lines(bench, row=0x77, count=64, bank_group=3, bank=1)
    await fill_lines(bench.ports[0], lines, f"{name}-fill")

    # Every port hits the same open row, so the bank never idles
    generators = [LoopTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=32)
                  for port in range(bench.build.ports)]
    refreshes = [[len(rank.refresh_log) for rank in device.ranks] for device in env.dev]
    start = env.cycle
    tasks = start_all(generators, 10 ** 6)
    await ClockCycles(dut.clk, 24 * env.timing_shadow["T_REFI"])
    await stop_all(generators, tasks)
    elapsed = env.cycle - start

    interval = env.timing_shadow["T_REFISB" if ctrl.get("REFSB_MODE") else "T_REFI"]
    expected = elapsed // interval - postpone - 1
    issued = [[len(rank.refresh_log) - refreshes[subchannel][rank_number]
               for rank_number, rank in enumerate(device.ranks)] for subchannel, device in enumerate(env.dev)]
    await bench.finish()
    for subchannel, counts in enumerate(issued):
        for rank_number, count in enumerate(counts):
            assert count >= expected, (f"subchannel {subchannel} rank {rank_number}: {count} "
                                       f"refreshes in {elapsed} cycles, at least {expected} due")


@cocotb.test()
async def dr2_refab_under_row_hit_stream(dut):
    await refresh_under_row_hits(dut, "dr2-refab", {"REFSB_MODE": 0, "PAGE_POLICY": 0}, postpone=2)


@cocotb.test()
async def dr2_refsb_under_row_hit_stream(dut):
    await refresh_under_row_hits(dut, "dr2-refsb", {"REFSB_MODE": 1, "PAGE_POLICY": 0}, postpone=5)


# A read R1, a write W2 and a read R2 of one line, more of them than the high watermark

@cocotb.test()
async def read_write_read_same_line(dut):
    name = "hang-r1-w2-r2"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    ports = bench.build.ports
    lines = spread_lines(bench, rng, 3 * bench.build.watermark_high, rows=(0x60, 0x61))
    await fill_lines(bench.ports[0], lines, f"{name}-fill")
    first, writer, second = 0, 1, (2 if ports > 2 else 0)
    generators, tasks = await read_load(bench, range(3, ports), lines, name)

    rounds = []
    for _ in range(4):
        start = env.cycle
        for line in lines:
            bench.ports[first].issue_read(line, length=2, ident=1)
            bench.ports[writer].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=2)
            bench.ports[second].issue_read(line, length=2, ident=3)
        for port in {first, writer, second}:
            await bench.ports[port].drain()
        rounds.append(env.cycle - start)

    await stop_all(generators, tasks)
    await bench.finish()
    assert max(rounds) < 100000, f"hang: R1/W2/R2 round took {max(rounds)} cycles"


# Page policies with row hits, misses and conflicts

async def page_policy_traffic(dut, name, policy):
    bench = await Bench(dut, name).start(ctrl={"PAGE_POLICY": policy})
    env = bench.env
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    amap = bench.model.map
    generators = []
    for port in range(bench.build.ports):
        kind = port % 3
        if kind == 0:
            base = amap.address(bank=port % 4, rank=port % bench.build.ranks, row=0x90 + port)
            lines = [base + n * LINE_BYTES for n in range(128)]
            await fill_lines(bench.ports[port], lines, f"{name}-fill-{port}")
            generators.append(SequentialTraffic(bench.ports[port], f"{name}-hits{port}", base,
                                                128, write_fraction=0.3, burst_lines=2))
        elif kind == 1:
            first = amap.address(bank_group=port % 8, bank=2, row=0x100, column=port)
            second = amap.address(bank_group=port % 8, bank=2, row=0x1A3, column=port)
            await fill_lines(bench.ports[port], [first, second], f"{name}-fill-{port}")
            generators.append(HammerTraffic(bench.ports[port], f"{name}-conflict{port}", first,
                                            second, depth=4))
        else:
            lines = spread_lines(bench, rng, 64, rows=(0x200, 0x300, 0x400))
            await fill_lines(bench.ports[port], lines, f"{name}-fill-{port}")
            generators.append(RandomTraffic(bench.ports[port], f"{name}-miss{port}", lines,
                                            depth=8))
    tasks = start_all(generators, 600)
    for task in tasks:
        await task
    dut._log.info("%s\n%s", name, latency_report(bench.model))
    await bench.finish()


@cocotb.test()
async def page_policy_open(dut):
    await page_policy_traffic(dut, "page-open", 0)


@cocotb.test()
async def page_policy_closed(dut):
    await page_policy_traffic(dut, "page-closed", 1)


@cocotb.test()
async def page_policy_adaptive(dut):
    await page_policy_traffic(dut, "page-adaptive", 2)


# A latency-class read with no ACT token must not lock its bank or hang behind a write

@cocotb.test()
async def latency_read_without_act_token(dut):
    name = "lat-no-token"
    bench = await Bench(dut, name).start(ctrl={"LAT_EN": 1, "LAT_PORT": 0})
    env = bench.env
    # The small build finishes in under 4,000 cycles
    env.watchdog(100000)
    rng = random.Random(named_seed(name))
    other = bench.build.ports - 1
    target = bank_lines(bench, row=0x11, count=8, bank_group=4, bank=2)
    conflict = bank_lines(bench, row=0x12, count=64, bank_group=4, bank=2)
    await fill_lines(bench.ports[other], target + conflict, f"{name}-fill")

    # Port 0 gets one ACT token and then about one per 65536 cycles
    await env.reg_write("QOS_ACT_BURST(0)", 1)
    await env.reg_write("QOS_ACT_RATE(0)", 1)
    await bench.ports[0].read(target[0], length=2)

    # Same-line write from another port first, then the latency-class read behind it
    for line in target[1:4]:
        bench.ports[other].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=1)
        bench.ports[0].issue_read(line, length=2, ident=2)
        bench.ports[0].issue_read(conflict[rng.randrange(64)], length=2, ident=2)

    # Another port's row misses to the same bank must not wait for port 0's tokens
    start = env.cycle
    for index in range(32):
        await bench.ports[other].read(conflict[index] if index % 2 else target[5], length=2)
    elapsed = env.cycle - start

    await env.reg_write("QOS_ACT_RATE(0)", 0xFFFF)
    await bench.finish()
    assert elapsed < 30000, f"bank locked by a latency-class read without ACT token: {elapsed} cycles"


# REFsb mode: one ABO recovery with its catch-up keeps the debt bound and the latency bound

@cocotb.test()
async def refsb_alert_recovery(dut):
    name = "refsb-abo"
    lat_port = 1
    bench = await Bench(dut, name).start(ctrl={"REFSB_MODE": 1, "RFM_COUNT": 2, "LAT_EN": 1,
                                              "LAT_PORT": lat_port})
    env = bench.env
    env.watchdog(900000)
    rng = random.Random(named_seed(name))
    for device in env.dev:
        device.alert_threshold = 32

    first = bench.model.map.address(bank_group=1, bank=1, row=0x500)
    second = bench.model.map.address(bank_group=1, bank=1, row=0x9A0)
    lines = spread_lines(bench, rng, 96, rows=(0x700, 0x701))
    await fill_lines(bench.ports[0], [first, second] + lines, f"{name}-fill")

    generators = [HammerTraffic(bench.ports[0], f"{name}-hammer", first, second, depth=8)]
    generators.append(RandomTraffic(bench.ports[lat_port], f"{name}-lat", lines,
                                    write_fraction=0.0, narrow_fraction=0.0, depth=2))
    for port in range(2, bench.build.ports):
        generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=16))
    tasks = start_all(generators, 10 ** 6)
    await ClockCycles(dut.clk, 40000)
    await stop_all(generators, tasks)

    alerts = sum(len(device.alerts) for device in env.dev)
    ranks = bench.build.ranks
    recovery = -(-(env.timing_shadow["T_RFM"] * 4 * ranks) // 8) + 72
    worst = bench.model.stats[lat_port].read_latency.maximum
    dut._log.info("%s: %d alerts, latency-class worst read %d cycles, bound %d\n%s",
                  name, alerts, worst, 120 + recovery, latency_report(bench.model))
    await bench.finish()
    assert alerts > 0, "the hammer raised no alert"
    assert worst <= 120 + recovery, f"latency-class read took {worst} cycles"


# A throttled port reading back its own held writes stays within its ACT budget

@cocotb.test()
async def throttled_port_reading_own_writes(dut):
    name = "throttle-readback"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(900000)
    rng = random.Random(named_seed(name))
    rate = 0x0100
    burst = 4
    rows = [bench.model.map.address(bank_group=2, bank=3, row=0x800 + n) for n in range(64)]
    await fill_lines(bench.ports[0], rows, f"{name}-fill")
    others = spread_lines(bench, rng, 64, rows=(0x20, 0x21))
    load = [RandomTraffic(bench.ports[port], f"{name}-port{port}", others, depth=8)
            for port in range(1, bench.build.ports)]
    load_tasks = start_all(load, 10 ** 6)

    await env.reg_write("QOS_ACT_BURST(0)", burst)
    await env.reg_write("QOS_ACT_RATE(0)", rate)
    await ClockCycles(dut.clk, 2000)
    count_before = await env.reg_read("QOS_ACT_COUNT(0)")
    start = env.cycle

    # Each write goes to another row, and the read right behind it chains on it
    driver = bench.ports[0]
    for index in range(48):
        line = rows[index % len(rows)]
        driver.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=1)
        driver.issue_read(line, length=2, ident=2)
    await ClockCycles(dut.clk, 20000)
    count_after = await env.reg_read("QOS_ACT_COUNT(0)")
    elapsed = env.cycle - start

    allowed = burst + (elapsed * rate >> 16) + 1
    used = count_after - count_before
    await env.reg_write("QOS_ACT_RATE(0)", 0xFFFF)
    await stop_all(load, load_tasks)
    await bench.finish()
    assert used <= allowed, f"port 0 issued {used} ACTs in {elapsed} cycles, budget {allowed}"
