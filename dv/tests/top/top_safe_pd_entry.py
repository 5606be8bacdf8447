"""Timing-safe entry over a rank that sleeps in power-down with rows open."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from top_safe import RFM_COUNT_FIELD, preload_zero
from top_safe_entry import EntryBench, open_banks
from tb.vt_traffic import named_seed

PD_IDLE = 30
READS_PER_PORT = 6
OPEN, ADAPTIVE = 0, 2
# Rows stay open under the adaptive policy well past PD_IDLE
ADAPT_IDLE = 400


def sleeping_with_rows_open(device):
    rank = device.ranks[0]
    return rank.mode == "pd" and any(row is not None for row in rank.open_row)


def debt_peaks(env):
    return {(device.index, index): rank.debt_max for device in env.dev
            for index, rank in enumerate(device.ranks)}


async def after_refresh(env, cycles):
    """Wait for the next refresh of rank 0 of every subchannel, once pull-ins have run out."""
    devices = env.dev
    start = env.cycle
    while any(device.debt(0) > -device.pullin for device in devices):
        assert env.cycle - start <= cycles, "rank 0 still pulling refreshes in"
        await RisingEdge(env.dut.clk)
    counts = [len(device.ranks[0].refresh_log) for device in devices]
    while any(len(device.ranks[0].refresh_log) == count for device, count in zip(devices, counts)):
        assert env.cycle - start <= cycles, "no refresh of rank 0 within one interval"
        await RisingEdge(env.dut.clk)


def owner_reads(bench, rng, used):
    """One-line reads of both owners to their own bank groups on rank 0, one row per bank."""
    amap = bench.model.map
    requests = []
    for port in (0, 1):
        groups = bench.own_bank_groups(port)
        lines = []
        while len(lines) < READS_PER_PORT:
            line = amap.address(subchannel=len(lines) % bench.build.subchannels, bank_group=rng.choice(groups),
                                bank=rng.randrange(4), row=0x200 + port, column=rng.randrange(64))
            if line not in used:
                used.add(line)
                lines.append(line)
        preload_zero(bench, lines)
        requests += [bench.ports[port].issue_read(line, ident=index % 4) for index, line in enumerate(lines)]
    return requests


async def enter_over_power_down(dut, name, page_policy):
    bench = EntryBench(dut, name)
    env = bench.env
    env.watchdog(40_000)
    await bench.start(mode=False)
    await env.reg_write("PD_IDLE", PD_IDLE)
    if page_policy == ADAPTIVE:
        await env.reg_write("ADAPT_IDLE", ADAPT_IDLE)
    await env.reg_write("CTRL", env.ctrl_value({"RFM_COUNT": RFM_COUNT_FIELD, "PD_EN": 1, "SCRUB_EN": 1,
                                                "PAGE_POLICY": page_policy}))
    await bench.configure()
    devices = env.dev
    interval = bench.timing["T_REFI"]

    # Reads just after a refresh, so the rank sleeps with its rows open well
    # before the next one falls due
    await after_refresh(env, 4 * interval)
    rng = random.Random(named_seed(name))
    requests = owner_reads(bench, rng, set())
    for request in requests:
        await request.wait()
    start = env.cycle
    while not all(sleeping_with_rows_open(device) for device in devices):
        assert env.cycle - start <= interval // 2, (
            f"rank 0 not in power-down with rows open: modes {[d.ranks[0].mode for d in devices]}, "
            f"open {[open_banks(d) for d in devices]}")
        await RisingEdge(dut.clk)
    refreshes = [len(device.ranks[0].refresh_log) for device in devices]
    exits = [device.ranks[0].last.get("PDX") for device in devices]
    banks = [open_banks(device) for device in devices]

    # Entry. The rank takes no refresh before the mode wakes it.
    bound = bench.entry_bound()
    asked = env.cycle
    await env.reg_write("CTRL", env.ctrl | env.regs["CTRL_TIMING_SAFE"])
    written = env.cycle
    dut._log.info("TIMING_SAFE written in cycles %d to %d over rank 0 asleep with banks open %s, bound %d",
                  asked, written, banks, bound)
    for device, count, before in zip(devices, refreshes, exits):
        wake = device.ranks[0].last.get("PDX")
        if wake is not before:
            assert all(refresh.cycle > wake.cycle for refresh in device.ranks[0].refresh_log[count:]), (
                "rank 0 woke for a refresh before TIMING_SAFE was written")
    on = await bench.poll_on(written, bound)
    peaks = debt_peaks(env)
    assert on is not None, (
        f"entry not done {env.cycle - written} cycles after TIMING_SAFE was set (bound {bound}): "
        f"modes {[d.ranks[0].mode for d in devices]}, open {[open_banks(d) for d in devices]}, "
        f"debt peaks {peaks}")
    entry = (await env.reg_read("SAFE_ENTRY")) & 0xFFFFFF
    dut._log.info("on after %d cycles (SAFE_ENTRY), rank 0 refreshes %s", entry,
                  [len(device.ranks[0].refresh_log) - count for device, count in zip(devices, refreshes)])
    assert entry <= bound, f"SAFE_ENTRY {entry} cycles, bound {bound}"

    # Two cadence periods in the mode, then back to off
    await ClockCycles(dut.clk, 2 * bench.cadence)
    status = await env.reg_read("SAFE_STATUS")
    assert not (status >> 4) & 3, f"CONFIG_ERR set: SAFE_STATUS 0x{status:x}"
    await bench.leave(cycles=2 * bench.cadence)
    await bench.finish()

    peaks = debt_peaks(env)
    postpone = devices[0].postpone
    assert all(peak <= postpone for peak in peaks.values()), f"debt peaks {peaks} above POSTPONE {postpone}"
    assert all(request.done.is_set() and not request.dropped for request in requests), "a read without its response"
    env.check()


@cocotb.test()
async def entry_wakes_sleeping_rank(dut):
    """Open page policy: reads of both owners leave rows open on rank 0, which enters power-down."""
    await enter_over_power_down(dut, "safe-pd-entry-open", OPEN)


@cocotb.test()
async def entry_wakes_sleeping_rank_adaptive(dut):
    """The same under the adaptive page policy, whose idle close comes after PD_IDLE."""
    await enter_over_power_down(dut, "safe-pd-entry-adaptive", ADAPTIVE)
