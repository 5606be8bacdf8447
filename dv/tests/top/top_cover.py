"""Directed stimulus for cover points that the other top-level tests leave open."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb.vt_env import BUILDS, DmcEnv, build_of
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, HammerTraffic, RandomTraffic, fill_lines, named_seed

READ_LIMIT = 32
WRITE_LIMIT = 16
SR_IDLE = 256
RECOVERY_WAIT = 4096
HAMMER_READS = 48


def lines_of(bench, rng, count, rows):
    amap = bench.model.map
    found = set()
    while len(found) < count:
        found.add(amap.address(subchannel=rng.randrange(bench.build.subchannels),
                               rank=rng.randrange(bench.build.ranks),
                               bank_group=rng.randrange(8), bank=rng.randrange(4),
                               row=rng.choice(rows), column=rng.randrange(64)))
    return sorted(found)


async def count_handshakes(dut, valid, ready, counter):
    # Sampled mid-cycle, where both sides hold what the next rising edge takes
    while True:
        await FallingEdge(dut.clk)
        if int(valid.value) and int(ready.value):
            counter[0] += 1


# Outstanding limits: with R and B held, the port takes 32 reads and 16 writes
# and then holds ARREADY and AWREADY low

@cocotb.test()
async def outstanding_limits(dut):
    name = "cover-outstanding"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(300000)
    rng = random.Random(named_seed(name))
    lines = lines_of(bench, rng, 2 * (READ_LIMIT + WRITE_LIMIT), rows=(0x120, 0x121))
    await fill_lines(bench.ports[0], lines, f"{name}-fill")

    driver = bench.ports[0]
    master = env.axi[0]
    driver.max_reads = READ_LIMIT + 4
    driver.max_writes = WRITE_LIMIT + 4
    accepted = [0]
    watcher = cocotb.start_soon(count_handshakes(dut, dut.s0_axi_arvalid, dut.s0_axi_arready, accepted))
    master.read_if.r_channel.pause = True
    for line in lines[:READ_LIMIT + 4]:
        driver.issue_read(line, length=2, ident=rng.randrange(8))
    await ClockCycles(dut.clk, 2000)
    assert accepted[0] == READ_LIMIT, f"port 0 accepted {accepted[0]} reads with R held, limit {READ_LIMIT}"
    assert int(dut.s0_axi_arvalid.value) and not int(dut.s0_axi_arready.value), "ARREADY high beyond the read limit"
    master.read_if.r_channel.pause = False
    watcher.cancel()
    await driver.drain()

    accepted = [0]
    watcher = cocotb.start_soon(count_handshakes(dut, dut.s0_axi_awvalid, dut.s0_axi_awready, accepted))
    master.write_if.b_channel.pause = True
    for line in lines[READ_LIMIT + 4:READ_LIMIT + 4 + WRITE_LIMIT + 4]:
        driver.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=rng.randrange(8))
    await ClockCycles(dut.clk, 2000)
    assert accepted[0] == WRITE_LIMIT, f"port 0 accepted {accepted[0]} writes with B held, limit {WRITE_LIMIT}"
    assert int(dut.s0_axi_awvalid.value) and not int(dut.s0_axi_awready.value), "AWREADY high beyond the write limit"
    master.write_if.b_channel.pause = False
    watcher.cancel()

    for line in lines:
        driver.issue_read(line, length=2, ident=rng.randrange(8))
    await bench.finish()


# ABO with each RFM count under a row hammer and random traffic. A low alert
# threshold makes alerts follow each other, so some land right after a
# recovery and some during a refresh.

async def hammer_with_alerts(dut, name, ctrl, cycles=20000):
    bench = await Bench(dut, name).start(ctrl=ctrl)
    env = bench.env
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    for device in env.dev:
        device.alert_threshold = 16

    first = bench.model.map.address(bank_group=2, bank=3, row=0x610)
    second = bench.model.map.address(bank_group=2, bank=3, row=0xA31)
    lines = lines_of(bench, rng, 96, rows=(0x200, 0x201))
    await fill_lines(bench.ports[0], [first, second] + lines, f"{name}-fill")

    generators = [HammerTraffic(bench.ports[0], f"{name}-hammer", first, second, depth=8)]
    for port in range(1, bench.build.ports):
        generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=8))
    tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in generators]
    await ClockCycles(dut.clk, cycles)
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task
    await bench.finish()

    alerts = [alert for device in env.dev for alert in device.alerts]
    assert alerts, "the hammer raised no alert"
    await wait_recovered(env, alerts)


async def wait_recovered(env, alerts):
    alerts = list(alerts)
    for _ in range(RECOVERY_WAIT // 64):
        if all(alert.release is not None for alert in alerts):
            break
        await ClockCycles(env.dut.clk, 64)
    open_alerts = [alert.cycle for alert in alerts if alert.release is None]
    assert not open_alerts, f"alerts at cycles {open_alerts} not recovered {RECOVERY_WAIT} cycles after the traffic"
    env.check()


@cocotb.test()
async def alert_with_one_rfm(dut):
    await hammer_with_alerts(dut, "cover-abo-rfm1", {"RFM_COUNT": 0})


@cocotb.test()
async def alert_with_two_rfms_refsb(dut):
    await hammer_with_alerts(dut, "cover-abo-rfm2-refsb", {"RFM_COUNT": 1, "REFSB_MODE": 1})


@cocotb.test()
async def alert_with_four_rfms(dut):
    await hammer_with_alerts(dut, "cover-abo-rfm4", {"RFM_COUNT": 2})


# ALERT_n during a refresh: a hammer read goes out each time a refresh starts,
# so the row close that trips the alert falls inside the refresh. REFab blocks
# its whole rank, so the large build refreshes rank 1 while rank 0 is hammered.
# The small build has one rank and uses REFsb. With PD_EN the idle rank also
# has to be woken for the RFMs.

async def next_refresh(env, device, ranks_watched, limit):
    counts = [len(device.ranks[rank].refresh_log) for rank in ranks_watched]
    for _ in range(limit):
        await ClockCycles(env.dut.clk, 1)
        if [len(device.ranks[rank].refresh_log) for rank in ranks_watched] != counts:
            return
    raise AssertionError(f"no refresh on ranks {list(ranks_watched)} within {limit} cycles")


@cocotb.test()
async def alert_during_refresh(dut):
    name = "cover-abo-in-refresh"
    two_ranks = BUILDS[build_of(dut)]["ranks"] > 1
    ctrl = {"PD_EN": 1, "REFSB_MODE": 0 if two_ranks else 1}
    bench = await Bench(dut, name).start(ctrl=ctrl)
    env = bench.env
    env.watchdog(600000)
    device = env.dev[0]
    device.alert_threshold = 16

    rows = (0x611, 0xA32)
    hammer = [bench.model.map.address(bank_group=5, bank=2, row=row) for row in rows]
    await fill_lines(bench.ports[0], hammer, f"{name}-fill")
    watched = (1,) if two_ranks else (0,)
    interval = env.timing_shadow["T_REFI"] if two_ranks else env.timing_shadow["T_REFISB"]

    for index in range(HAMMER_READS):
        await next_refresh(env, device, watched, 4 * interval)
        await bench.ports[0].read(hammer[index % 2], length=2, ident=0)
    await bench.finish()
    assert device.alerts, f"{HAMMER_READS} hammer reads raised no alert"
    await wait_recovered(env, device.alerts)


# Self-refresh: every rank enters after SR_IDLE idle cycles and leaves for traffic

def ranks(env):
    return [(device, index, rank) for device in env.dev for index, rank in enumerate(device.ranks)]


async def wait_all_in_self_refresh(env, within):
    start = env.cycle
    while env.cycle - start < within:
        if all(rank.mode == "sr" for _, _, rank in ranks(env)):
            return
        await ClockCycles(env.dut.clk, 16)
    awake = [f"subchannel {device.index} rank {index}" for device, index, rank in ranks(env) if rank.mode != "sr"]
    raise AssertionError(f"not every rank in self-refresh within {within} idle cycles, awake: {awake}")


@cocotb.test()
async def self_refresh_entry_and_exit(dut):
    env = DmcEnv(dut)
    env.watchdog(600000)
    await env.start(seed=named_seed("cover-self-refresh"))
    await env.reg_write("SR_IDLE", SR_IDLE)
    await env.init(ctrl={"SR_EN": 1})
    within = SR_IDLE + 4 * env.timing_shadow["T_REFI"] + 2000

    rounds = 3
    for round_index in range(rounds):
        await wait_all_in_self_refresh(env, within)
        tasks = [cocotb.start_soon(env.traffic(port, 6, seed=700 + 10 * round_index + port))
                 for port in range(env.port_count)]
        for task in tasks:
            await task
        env.check()

    await wait_all_in_self_refresh(env, within)
    entries = [(device, index, len(rank.sr_log)) for device, index, rank in ranks(env)]
    await env.finish()
    for device, index, count in entries:
        assert count > rounds, (
            f"subchannel {device.index} rank {index}: {count} self-refresh entries in {rounds + 1} idle periods"
        )


# Partial write over a line with a single-bit error: the RMW read corrects it

@cocotb.test()
async def partial_write_over_corrected_line(dut):
    name = "cover-rmw-corrected"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(300000)
    rng = random.Random(named_seed(name))
    driver = bench.ports[0]
    lines = lines_of(bench, rng, 8, rows=(0x330,))
    await fill_lines(driver, lines, f"{name}-fill")
    for line in lines:
        await env.wait_line(line)

    for index, line in enumerate(lines):
        env.inject_error(line, data_bits=[64 * (index % 8) + 3 * index])
        strobes = [int(rng.random() < 0.5) for _ in range(LINE_BYTES)]
        await driver.write(line, rng.randbytes(LINE_BYTES), length=2, ident=1, strobes=strobes)
        await driver.read(line, length=2, ident=1)
    await bench.finish()


# The ZQ table under random traffic. Each run claims its ranks at a point
# the traffic decides, and its first MRW waits T_RP after the claim's
# precharge, so the passes step T_RP up from the reset value to spread that
# MRW over more phases. They alternate between a table that starts with
# MRWs and one that starts with an MRR, each written between two runs.

ZQ_INTERVAL = 1500
ZQ_PASS_CYCLES = 4500
ZQ_RUN_CYCLES = 400


def zq_tables(env):
    regs = env.regs
    mrw, mrr, end = regs["TBL_CMD_MRW"], regs["TBL_CMD_MRR"], regs["TBL_CMD_END"]
    all_ranks = (1 << env.rank_count) - 1
    last_rank = 1 << (env.rank_count - 1)
    mrw_first = [
        (mrw, all_ranks, 0x0B, 0x4B, 0),
        (mrw, last_rank, 0x0C, 0x1E, 0),
        (mrw, all_ranks, 0x0C, 0x77, 3),
        (mrr, all_ranks, 0x0B, 0, 0),
        (mrr, last_rank, 0x0C, 0, 0),
        (end, 0, 0, 0, 0),
    ]
    mrr_first = [
        (mrr, all_ranks, 0x0E, 0, 0),
        (mrw, all_ranks, 0x0B, 0x39, 0),
        (mrw, all_ranks, 0x0C, 0x62, 0),
        (mrr, last_rank, 0x0C, 0, 0),
        (end, 0, 0, 0, 0),
    ]
    return mrw_first, mrr_first


async def write_zq_table(env, entries):
    regs = env.regs
    for index, (command, mask, ma, op, wait) in enumerate(entries):
        word = command | mask << regs["TBL_RANK_MASK_SHIFT"] | ma << regs["TBL_MA_SHIFT"] | op << regs["TBL_OP_SHIFT"]
        await env.reg_write(regs["ZQ_TABLE"](index), word)
        await env.reg_write(regs["ZQ_TABLE"](index) + 4, wait)


async def after_zq_run(env):
    """Wait for the next run to start on rank 0 and give it time to end."""
    rank = env.dev[0].ranks[0]
    started = len(rank.mrw_log)
    for _ in range(ZQ_INTERVAL // 16 + 64):
        if len(rank.mrw_log) > started:
            break
        await ClockCycles(env.dut.clk, 16)
    await ClockCycles(env.dut.clk, ZQ_RUN_CYCLES)


@cocotb.test()
async def zq_table_under_traffic(dut):
    name = "cover-zq-table"
    bench = await Bench(dut, name).start()
    env = bench.env
    regs = env.regs
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    lines = lines_of(bench, rng, 128, rows=(0x140, 0x141, 0x142))
    await fill_lines(bench.ports[0], lines, f"{name}-fill")
    await env.reg_write("ZQ_INTERVAL", ZQ_INTERVAL)

    tables = zq_tables(env)
    reset_rp = env.timing_shadow["T_RP"]
    passes = [(tables[number % 2], reset_rp + number) for number in range(8)]
    expected = env.expected_mode_registers(env.init_table() + [entry for table, _ in passes for entry in table])
    ranks = [(device, index, rank) for device in env.dev for index, rank in enumerate(device.ranks)]
    runs = []
    for number, (entries, t_rp) in enumerate(passes):
        await env.commit_timing({"T_RP": t_rp})
        await write_zq_table(env, entries)
        before = [len(rank.mrw_log) for _, _, rank in ranks]
        await env.reg_write("INIT_CTRL", regs["INIT_CTRL_ZQ_EN"])
        generators = [RandomTraffic(bench.ports[port], f"{name}-{number}-port{port}", lines, depth=8)
                      for port in range(bench.build.ports)]
        tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in generators]
        await ClockCycles(dut.clk, ZQ_PASS_CYCLES)
        await after_zq_run(env)
        await env.reg_write("INIT_CTRL", 0)
        for generator in generators:
            generator.stop()
        for task in tasks:
            await task

        # Runs per rank, from the MRWs each run sends to it
        per_run = [sum(1 for command, mask, *_ in entries if command == regs["TBL_CMD_MRW"] and mask >> index & 1)
                   for index in range(env.rank_count)]
        runs.append(min((len(rank.mrw_log) - count) // per_run[index]
                        for (_, index, rank), count in zip(ranks, before)))
    mrr = await env.reg_read("MRR_DATA")
    await bench.finish()

    phases = sorted({command.phase for _, _, rank in ranks for command in rank.mrw_log})
    dut._log.info("%s: ZQ table runs %s, MRW phases %s, MRR_DATA 0x%08x", name, runs, phases, mrr)
    for count in runs:
        assert count >= ZQ_PASS_CYCLES // ZQ_INTERVAL - 1, (
            f"{count} ZQ table runs in {ZQ_PASS_CYCLES} cycles of traffic at ZQ_INTERVAL {ZQ_INTERVAL}")
    for device, index, rank in ranks:
        assert rank.mr == expected[index], (
            f"subchannel {device.index} rank {index}: mode registers {rank.mr}, tables wrote {expected[index]}")

    # The last MRR of a run of the last table reads the last rank of the last subchannel
    last = env.rank_count - 1
    entry = len(passes[-1][0]) - 2
    assert mrr >> 31 & 1 and mrr >> 15 & 1, f"MRR_DATA 0x{mrr:08x}: not valid or not from the ZQ table"
    assert (mrr >> 8) & 0x1F == entry, f"MRR_DATA 0x{mrr:08x} names entry {(mrr >> 8) & 0x1F}, not {entry}"
    assert (mrr >> 13) & 1 == last and (mrr >> 14) & 1 == env.subchannel_count - 1, (
        f"MRR_DATA 0x{mrr:08x}: not rank {last} of subchannel {env.subchannel_count - 1}")
    assert mrr & 0xFF == expected[last][0x0C], f"MRR_DATA 0x{mrr:08x}, MR 0x0C holds 0x{expected[last][0x0C]:02x}"


# Power-down and self-refresh under bursts with random gaps, with the exit,
# entry and refresh times set off the cycle grid, so the commands that wait
# on them land on other phases than the cycle start. Every sixth gap raises
# an alert once a rank of subchannel 0 is in power-down, which has to be
# woken with PDX before its RFMs.

POWER_TIMING = {"T_PD": 27, "T_XP": 29, "T_CSR": 51, "T_XS": 549, "T_RFC": 515}
POWER_PD_IDLE = 12
POWER_SR_IDLE = 200
POWER_BURSTS = 120
ALERT_EVERY = 6


async def alert_in_power_down(env, cycles):
    """Raise an alert on subchannel 0 once one of its ranks is in power-down; False if none is."""
    device = env.dev[0]
    for _ in range(cycles):
        idle = device.alert_n and (device.alert is None or device.alert.release is not None)
        if idle and any(rank.mode == "pd" for rank in device.ranks):
            device.force_alert()
            return True
        await ClockCycles(env.dut.clk, 1)
    return False


@cocotb.test()
async def power_commands_off_the_cycle_grid(dut):
    name = "cover-power-phases"
    bench = await Bench(dut, name).start(timing=POWER_TIMING, ctrl={"PD_EN": 1, "SR_EN": 1})
    env = bench.env
    env.watchdog(2000000)
    rng = random.Random(named_seed(name))
    await env.reg_write("PD_IDLE", POWER_PD_IDLE)
    await env.reg_write("SR_IDLE", POWER_SR_IDLE)
    lines = lines_of(bench, rng, 64, rows=(0x150, 0x151))
    await fill_lines(bench.ports[0], lines, f"{name}-fill")

    ranks = [rank for device in env.dev for rank in device.ranks]
    entries = [(len(rank.pd_log), len(rank.sr_log)) for rank in ranks]
    forced = 0
    for number in range(POWER_BURSTS):
        driver = bench.ports[rng.randrange(bench.build.ports)]
        for line in rng.sample(lines, rng.randint(1, 4)):
            if rng.random() < 0.5:
                driver.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=rng.randrange(4))
            else:
                driver.issue_read(line, length=2, ident=rng.randrange(4))
        await driver.drain()
        if number % ALERT_EVERY == ALERT_EVERY - 1:
            forced += await alert_in_power_down(env, rng.randint(200, 700))
            await ClockCycles(dut.clk, 100)
        else:
            gap = rng.choice((rng.randint(1, 30), rng.randint(30, 180), rng.randint(200, 700)))
            await ClockCycles(dut.clk, gap)
    await bench.finish()
    await wait_recovered(env, env.dev[0].alerts)

    counts = [(len(rank.pd_log) - pd, len(rank.sr_log) - sr) for rank, (pd, sr) in zip(ranks, entries)]
    dut._log.info("%s: power-down and self-refresh entries per rank %s, %d alerts raised in power-down",
                  name, counts, forced)
    assert all(pd > 0 and sr > 0 for pd, sr in counts), f"a rank missed power-down or self-refresh: {counts}"
    assert forced, f"no rank of subchannel 0 was in power-down in {POWER_BURSTS // ALERT_EVERY} tries"
