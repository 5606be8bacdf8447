"""Refresh count per interval, postpone and pull-in in REFab and REFsb modes, idle and under traffic."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import DmcEnv


def refresh_counts(env):
    return [[len(rank.refresh_log) for rank in device.ranks] for device in env.dev]


def open_window(env):
    """Restart the debt extremes so they cover only the coming window."""
    for device in env.dev:
        for index, rank in enumerate(device.ranks):
            debt = device.debt(index)
            rank.debt_min = debt
            rank.debt_max = debt


async def measure(env, cycles=None, operations=0):
    """Refreshes per rank and elapsed cycles, idle for `cycles` or while every port runs traffic."""
    open_window(env)
    before = refresh_counts(env)
    start = env.cycle
    if operations:
        tasks = [cocotb.start_soon(env.traffic(port, operations, seed=300 + port)) for port in range(env.port_count)]
        for task in tasks:
            await task
    else:
        await ClockCycles(env.dut.clk, cycles)
    after = refresh_counts(env)
    counts = [[a - b for a, b in zip(rank_after, rank_before)] for rank_after, rank_before in zip(after, before)]
    return counts, env.cycle - start


async def run_mode(dut, refsb, interval, postpone, pullin):
    env = DmcEnv(dut)
    env.watchdog(400000)
    await env.start(seed=31)
    await env.reg_write("REF_CFG", postpone | pullin << 4)
    timing = {"T_REFISB": interval} if refsb else {"T_REFI": interval}
    await env.init(ctrl={"REFSB_MODE": int(refsb)}, timing=timing)
    name = "REFsb" if refsb else "REFab"

    # Settle the idle pull-in, then count
    await ClockCycles(dut.clk, (pullin + 2) * interval)
    intervals = 12
    counts, _ = await measure(env, cycles=intervals * interval)
    faults = []
    for device, per_rank in zip(env.dev, counts):
        for index, count in enumerate(per_rank):
            rank = device.ranks[index]
            if not intervals - 1 <= count <= intervals + 1:
                faults.append(f"idle: subchannel {device.index} rank {index} got {count} {name} in {intervals} "
                              "intervals")
            if not -pullin - 1 <= rank.debt_min <= -pullin + 1:
                faults.append(f"idle: subchannel {device.index} rank {index} debt low point {rank.debt_min}, "
                              f"pull-in limit {pullin}")
            # Refreshes before CTRL selected the mode belong to the reset mode
            window = rank.refresh_log[len(rank.refresh_log) - count:]
            if not all(command.name == name for command in window):
                faults.append(f"idle: subchannel {device.index} rank {index}: refresh other than {name} issued")

    # Under traffic the debt may swing from the pull-in limit to the postpone limit
    counts, elapsed = await measure(env, operations=40)
    intervals = elapsed // interval
    if intervals < 4:
        faults.append(f"traffic lasted only {elapsed} cycles")
    for device, per_rank in zip(env.dev, counts):
        for index, count in enumerate(per_rank):
            rank = device.ranks[index]
            if count < intervals - postpone - pullin - 1:
                faults.append(f"traffic: subchannel {device.index} rank {index} got {count} {name} in {intervals} "
                              "intervals")
            if rank.debt_max > postpone:
                faults.append(f"traffic: subchannel {device.index} rank {index} debt reached {rank.debt_max}, "
                              f"postpone {postpone}")
    await env.finish()
    assert not faults, "; ".join(faults)


@cocotb.test()
async def refab_mode(dut):
    await run_mode(dut, refsb=False, interval=300, postpone=4, pullin=2)


@cocotb.test()
async def refsb_mode(dut):
    await run_mode(dut, refsb=True, interval=100, postpone=8, pullin=3)
