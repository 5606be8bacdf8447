"""Timing-safe entry written while ranks rest in power-down, with or without open rows, and in self-refresh."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_traffic import PortSet, answered_within, named_seed
from top_act_burst_one import check_debt, preload_zero
from top_safe import RFM_COUNT_FIELD, SafeBench

PD_IDLE = 30
SR_IDLE = 300
OPEN_PAGE, CLOSED_PAGE = 0, 1
NO_PULLIN = 0x08
OPEN_ROWS = 4

# Traffic, PD_IDLE and the APB write of CTRL all fit in this many cycles
# before the next tick of the rank's refresh timer
TIMER_ROOM = 400


def rank_states(env):
    return {(device.index, index): (rank.mode, sum(row is not None for row in rank.open_row))
            for device in env.dev for index, rank in enumerate(device.ranks)}


async def wait_until(env, condition, cycles, what):
    start = env.cycle
    while not condition():
        assert env.cycle - start <= cycles, f"{what} not seen within {cycles} cycles: ranks {rank_states(env)}"
        await ClockCycles(env.dut.clk, 2)


async def entry_over_resting_ranks(dut, name, page_policy, self_refresh):
    """Rank 0 of subchannel 0 rests in power-down after reads, and rank 1 in self-refresh if asked for."""
    bench = SafeBench(dut, name)
    env = bench.env
    env.watchdog(40000)

    # Pull-ins off, so that no refresh closes the rows before power-down
    await env.start(seed=named_seed(name))
    await env.reg_write("REF_CFG", NO_PULLIN)
    await bench.bring_up(mode=False)
    bench.ports = PortSet(env, bench.model)
    await bench.configure()
    await env.reg_write("PD_IDLE", PD_IDLE)
    await env.reg_write("SR_IDLE", SR_IDLE)
    await env.reg_write("CTRL", env.ctrl_value({"RFM_COUNT": RFM_COUNT_FIELD, "PAGE_POLICY": page_policy,
                                                "PD_EN": 1, "SR_EN": int(self_refresh)}))
    device = env.dev[0]
    rank = device.ranks[0]
    if self_refresh:
        await wait_until(env, lambda: device.ranks[1].mode == "sr", 4 * SR_IDLE + 2000, "rank 1 in self-refresh")

    # Reads that leave rows open on rank 0, clear of the next refresh tick
    await wait_until(env, lambda: rank.mode == "sr" or (device.debt(0) <= 0 and rank.next_due - env.cycle > TIMER_ROOM),
                     2 * bench.timing["T_REFI"], "room before the next refresh tick")
    amap = bench.model.map
    lines = [amap.address(bank_group=2 * index, bank=index % 4, row=0x180 + index, column=3 * index)
             for index in range(OPEN_ROWS)]
    preload_zero(bench, lines)
    for index, line in enumerate(lines):
        bench.ports[index % bench.build.ports].issue_read(line, length=2, ident=index % 4)
    await answered_within(bench, TIMER_ROOM, f"{name}: reads of rank 0")
    wanted_open = OPEN_ROWS if page_policy == OPEN_PAGE else 0
    await wait_until(env, lambda: rank.mode == "pd", TIMER_ROOM, "rank 0 in power-down")

    # Entry written while the ranks rest
    before = rank_states(env)
    await env.reg_write("CTRL", env.ctrl | env.regs["CTRL_TIMING_SAFE"])
    written = env.cycle
    bound = bench.entry_bound()
    on = await bench.poll_on(written, bound)
    status = await env.reg_read("SAFE_STATUS")
    entry = (await env.reg_read("SAFE_ENTRY")) & 0xFFFFFF
    stuck = rank_states(env)

    # Leave the mode, or give up the entry, then the end checks
    if on is not None:
        await ClockCycles(dut.clk, bench.cadence)
        await bench.leave()
    else:
        await env.reg_write("CTRL", env.ctrl & ~env.regs["CTRL_TIMING_SAFE"])
    await ClockCycles(dut.clk, 200)
    await bench.finish()
    check_debt(env)

    dut._log.info("%s: ranks (mode, open banks) at the write %s, entry bound %d, on %s cycles after the write, "
                  "SAFE_ENTRY %d, SAFE_STATUS 0x%x, ranks then %s", name, before, bound,
                  None if on is None else on - written, entry, status, stuck)
    assert before[0, 0] == ("pd", wanted_open), (
        f"rank 0 of subchannel 0 was (mode, open banks) {before[0, 0]} at the write, the case needs "
        f"('pd', {wanted_open})")
    if self_refresh:
        assert before[0, 1][0] == "sr", f"rank 1 of subchannel 0 was {before[0, 1]} at the write, not in self-refresh"
    assert on is not None, (
        f"SAFE_STATUS 0x{status:x} {env.cycle - written} cycles after CTRL.TIMING_SAFE was written with the ranks "
        f"(mode, open banks) {before}, entry bound {bound}; ranks at the end of the bound {stuck}")
    assert entry <= bound, f"SAFE_ENTRY {entry} cycles, entry bound {bound}"
    assert not (status >> 4) & 3, f"CONFIG_ERR set after entry: SAFE_STATUS 0x{status:x}"


@cocotb.test()
async def power_down_with_open_rows(dut):
    await entry_over_resting_ranks(dut, "safe-pd-open-rows", OPEN_PAGE, self_refresh=False)


@cocotb.test()
@only_on("large")
async def power_down_and_self_refresh_open_page(dut):
    await entry_over_resting_ranks(dut, "safe-pd-sr-open", OPEN_PAGE, self_refresh=True)


@cocotb.test()
@only_on("large")
async def power_down_and_self_refresh_closed_page(dut):
    await entry_over_resting_ranks(dut, "safe-pd-sr-closed", CLOSED_PAGE, self_refresh=True)


@cocotb.test()
@only_on("small")
async def power_down_closed_page(dut):
    await entry_over_resting_ranks(dut, "safe-pd-closed", CLOSED_PAGE, self_refresh=False)
