"""Timing commit under full traffic: bounded completion and no timing violation."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_ddr5 import TIMING_RESET
from tb.vt_traffic import Bench, RandomTraffic, SequentialTraffic, fill_lines

SLOWER = {"T_RCD": 64, "T_RP": 128, "T_RAS": 64, "T_RC": 192, "T_RTP": 20, "T_WRP": 100,
          "T_RRD_S": 10, "T_RRD_L": 20, "T_FAW": 40, "T_CCD_L_WR": 40, "T_WTR_L": 100,
          "T_RFC": 560, "T_RFCSB": 448}


def commit_bound(old, new):
    """The specification's bound in clk cycles, with the larger of the old and new values."""
    total = sum(max(old[name], new.get(name, old[name]))
                for name in ("T_RAS", "T_WRP", "T_RP", "T_RFC"))
    return -(-total // 8) + 64


async def commit_and_time(bench, values):
    """Write the timing set, commit it and return the cycles until COMMIT_DONE raises irq."""
    env = bench.env
    regs = env.regs
    old = dict(env.timing_shadow)
    for name, value in values.items():
        await env.reg_write(name, value)
    await env.reg_write("INT_STATUS", regs["INT_COMMIT_DONE"])
    await env.reg_write("INT_ENABLE", regs["INT_COMMIT_DONE"])
    assert int(bench.dut.irq.value) == 0, "irq high before the commit"

    await env.reg_write("TIMING_COMMIT", regs["TIMING_COMMIT_COMMIT"])
    start = env.cycle
    bound = commit_bound(old, values)
    while not int(bench.dut.irq.value):
        await RisingEdge(bench.dut.clk)
        assert env.cycle - start <= 4 * bound + 4000, "hang: timing commit never completed"
    elapsed = env.cycle - start

    await env.wait_reg("TIMING_COMMIT", regs["TIMING_COMMIT_COMMIT"], 0, cycles=4000)
    status = await env.reg_read("STATUS")
    assert not status & regs["STATUS_COMMIT_BUSY"], f"STATUS 0x{status:08x} after the commit"
    for name, value in values.items():
        assert await env.reg_read(name) == value, f"{name} does not read back {value}"
    await env.reg_write("INT_STATUS", regs["INT_COMMIT_DONE"])
    await env.reg_write("INT_ENABLE", 0)
    return elapsed, bound


async def commit_under_traffic(dut, name, ctrl):
    bench = await Bench(dut, name).start(ctrl=ctrl)
    env = bench.env
    env.watchdog(400000)
    amap = bench.model.map

    # Open-page row hits on every port keep rows open for the whole run
    generators = []
    for port in range(bench.build.ports):
        lines = [amap.address(subchannel=n % bench.build.subchannels, rank=port % bench.build.ranks,
                              bank_group=(n // 2) % 8, bank=port % 4, row=0x20 + port,
                              column=(n // 16) % 64)
                 for n in range(64)]
        await fill_lines(bench.ports[port], lines, f"{name}-fill-{port}")
        if port % 2:
            generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines,
                                            depth=16, ids=4))
        else:
            base = amap.address(rank=port % bench.build.ranks, bank=port % 4, row=0x400 + port)
            generators.append(SequentialTraffic(bench.ports[port], f"{name}-port{port}", base,
                                                lines=256, write_fraction=0.3, burst_lines=4,
                                                depth=16))
    tasks = [cocotb.start_soon(g.run(count=100000)) for g in generators]
    await ClockCycles(dut.clk, 3000)

    results = []
    for values in (SLOWER, dict(TIMING_RESET)):
        elapsed, bound = await commit_and_time(bench, values)
        results.append((elapsed, bound))
        dut._log.info("%s: commit took %d cycles, bound %d", name, elapsed, bound)
        await ClockCycles(dut.clk, 3000)

    for generator in generators:
        generator.stop()
    for task in tasks:
        await task
    await bench.finish()
    for elapsed, bound in results:
        assert elapsed <= bound, f"timing commit took {elapsed} cycles, bound {bound}"


@cocotb.test()
async def commit_under_full_traffic(dut):
    await commit_under_traffic(dut, "commit-refab", ctrl=None)


@cocotb.test()
async def commit_with_refsb_and_open_pages(dut):
    await commit_under_traffic(dut, "commit-refsb-open", ctrl={"REFSB_MODE": 1, "PAGE_POLICY": 0})
