"""ZQ runs over a rank that rests in self-refresh or power-down with no traffic."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_traffic import Bench

ZQ_INTERVAL = 1500
# Claim, exit and its T_XS (68 cycles) or T_XP, close and MRW, with room for a refresh after SRX
WAKE_BOUND = 150


async def zq_over_resting_rank(dut, name, ctrl, idle_register, idle, mode):
    bench = Bench(dut, name)
    env = bench.env
    regs = env.regs
    env.watchdog(12_000)
    await bench.start(ctrl=ctrl)
    await env.reg_write(idle_register, idle)
    word = regs["TBL_CMD_MRW"] | 1 << regs["TBL_RANK_MASK_SHIFT"] | 0x0B << regs["TBL_MA_SHIFT"] \
        | 0x4B << regs["TBL_OP_SHIFT"]
    await env.reg_write(regs["ZQ_TABLE"](0), word)
    await env.reg_write(regs["ZQ_TABLE"](1), regs["TBL_CMD_END"])
    await env.reg_write("ZQ_INTERVAL", ZQ_INTERVAL)
    await env.reg_write("INIT_CTRL", regs["INIT_CTRL_ZQ_EN"])
    enabled = env.cycle
    rank = env.dev[0].ranks[0]

    runs = []
    for run in range(2):
        due = enabled + (run + 1) * ZQ_INTERVAL
        await ClockCycles(dut.clk, due - 20 - env.cycle)
        assert rank.mode == mode, f"run {run}: rank is {rank.mode} before the run, expected {mode}"
        await ClockCycles(dut.clk, 20 + WAKE_BOUND)
        mrw = [command.cycle for command in rank.mrw_log if command.cycle > due - 20]
        dut._log.info("run %d due at cycle %d, MRW at %s", run, due, mrw)
        assert mrw, f"run {run}: no MRW within {WAKE_BOUND} cycles of cycle {due}, rank {rank.mode}"
        runs.append(mrw[0] - due)
        await ClockCycles(dut.clk, ZQ_INTERVAL // 2)
    dut._log.info("MRW after the run fell due: %s cycles", runs)
    env.check()
    await bench.finish()


@cocotb.test()
@only_on("small")
async def zq_run_wakes_rank_in_self_refresh(dut):
    """A ZQ run takes an idle rank out of self-refresh for its MRW, and the rank rests again."""
    await zq_over_resting_rank(dut, "zq-wake-self-refresh", {"SR_EN": 1}, "SR_IDLE", 256, "sr")


@cocotb.test()
@only_on("small")
async def zq_run_wakes_rank_in_power_down(dut):
    """A ZQ run takes an idle, closed rank out of power-down for its MRW, and the rank rests again."""
    await zq_over_resting_rank(dut, "zq-wake-power-down", {"PD_EN": 1}, "PD_IDLE", 20, "pd")
