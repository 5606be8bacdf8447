"""Power-down entry after PD_IDLE, exit on traffic and for a due refresh, bursty traffic with data checked."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import DmcEnv

PD_IDLE = 32
T_REFI = 400


def ranks(env):
    return [(device, index, rank) for device in env.dev for index, rank in enumerate(device.ranks)]


def all_down(env):
    return all(rank.mode == "pd" for _, _, rank in ranks(env))


async def expect_power_down(env, within):
    """Every rank in power-down within `within` cycles, seen by the device and in STATUS.PD."""
    start = env.cycle
    while env.cycle - start < within:
        if all_down(env):
            # Compare STATUS only when no rank left power-down while the read was in flight
            status = await env.reg_read("STATUS")
            if all_down(env):
                for device, index, _ in ranks(env):
                    bit = env.regs["STATUS_PD_SHIFT"] + 2 * device.index + index
                    assert status >> bit & 1, f"STATUS 0x{status:08x}: PD bit {bit} clear"
                return
        await ClockCycles(env.dut.clk, 1)
    awake = [f"subchannel {device.index} rank {index}" for device, index, rank in ranks(env) if rank.mode != "pd"]
    raise AssertionError(f"not all ranks in power-down together within {within} idle cycles, awake now: {awake}")


@cocotb.test()
async def power_down(dut):
    env = DmcEnv(dut)
    env.watchdog(600000)
    await env.start(seed=41)
    await env.reg_write("PD_IDLE", PD_IDLE)
    await env.init(ctrl={"PD_EN": 1}, timing={"T_REFI": T_REFI})

    # Entry after PD_IDLE
    await expect_power_down(env, PD_IDLE + T_REFI + 200)

    # Exit on traffic: the device model flags any command to a rank still in power-down
    exits = [rank.last.get("PDX") for _, _, rank in ranks(env)]
    await env.traffic(0, 4, seed=41, narrow=False)
    touched = [rank.last.get("PDX") is not before for (_, _, rank), before in zip(ranks(env), exits)]
    assert any(touched), "traffic was served without a PDX"
    env.check()

    # Exit for a due refresh: idle over several intervals, refreshes continue and power-down resumes
    await expect_power_down(env, PD_IDLE + T_REFI + 200)
    before = [(len(rank.refresh_log), len(rank.pd_log)) for _, _, rank in ranks(env)]
    await ClockCycles(dut.clk, 6 * T_REFI)
    for (device, index, rank), (refreshes, entries) in zip(ranks(env), before):
        assert len(rank.refresh_log) - refreshes >= 5, (
            f"subchannel {device.index} rank {index}: {len(rank.refresh_log) - refreshes} refreshes in 6 intervals"
        )
        assert len(rank.pd_log) - entries >= 5, (
            f"subchannel {device.index} rank {index}: power-down not re-entered after each refresh"
        )
    env.check()

    # Bursty traffic with idle gaps longer than PD_IDLE
    for burst in range(6):
        entries = sum(len(rank.pd_log) for _, _, rank in ranks(env))
        tasks = [cocotb.start_soon(env.traffic(port, 6, seed=500 + 10 * burst + port)) for port in range(env.port_count)]
        for task in tasks:
            await task
        await expect_power_down(env, PD_IDLE + T_REFI + 200)
        assert sum(len(rank.pd_log) for _, _, rank in ranks(env)) > entries

    await env.finish()
