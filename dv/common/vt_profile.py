"""Profile of one top-level case over a bounded number of clk cycles.

Usage from dv/: python -m common.vt_profile <build> <module> <case> [cycles] [--plain]
The cProfile statistics of the Python side land in the run folder as cocotb.pstat.
With --plain the case runs without cProfile, for perf or a CPU time.
With <build> --idle [cycles] the design runs out of reset with idle inputs and
no testbench, which measures the simulation alone and tests nothing.
"""

import importlib
import os
import pstats
import sys
import time
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, Timer


@cocotb.test()
async def bounded_case(dut):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "top"))
    module = importlib.import_module(os.environ["VT_CASE_MODULE"])
    case = getattr(module, os.environ["VT_CASE"]).func
    task = cocotb.start_soon(case(dut))
    await First(task, ClockCycles(dut.clk, int(os.environ["VT_CASE_CYCLES"])))
    if not task.done():
        task.cancel()
        dut._log.info("stopped %s after %s cycles", os.environ["VT_CASE"], os.environ["VT_CASE_CYCLES"])


@cocotb.test()
async def idle_design(dut):
    from tb.vt_env import BUILDS, CLK_PERIOD_NS, PCLK_PERIOD_NS, build_of

    shape = BUILDS[build_of(dut)]
    cycles = int(os.environ["VT_CASE_CYCLES"])

    # Idle inputs
    for port in range(shape["ports"]):
        for name, value in (("awvalid", 0), ("wvalid", 0), ("arvalid", 0), ("bready", 1), ("rready", 1)):
            getattr(dut, f"s{port}_axi_{name}").value = value
    for subchannel in range(shape["subchannels"]):
        getattr(dut, f"phy{subchannel}_rd_valid").value = 0
        getattr(dut, f"phy{subchannel}_alert_n").value = 1
    dut.psel.value = 0
    dut.penable.value = 0
    dut.phy_ready.value = 1

    dut.rst_n.value = 0
    dut.presetn.value = 0
    Clock(dut.clk, CLK_PERIOD_NS, unit="ns").start()
    Clock(dut.pclk, PCLK_PERIOD_NS, unit="ns").start()
    await Timer(20 * CLK_PERIOD_NS, unit="ns")
    dut.rst_n.value = 1
    dut.presetn.value = 1

    start = time.process_time()
    await Timer(cycles * CLK_PERIOD_NS, unit="ns")
    seconds = time.process_time() - start
    dut._log.info("idle design: %d cycles, %.1f s CPU, %.0f us per cycle", cycles, seconds, 1e6 * seconds / cycles)


def main():
    # Verilator's jobs are part of its command line, so they must match make
    # test's, or the build is verilated and compiled again
    os.environ.setdefault("VT_JOBS", "2")
    from common.vt_sim import BUILD, cpu_seconds, run
    from tests.top.test_top import BUILD_ARGS, sources

    plain = "--plain" in sys.argv
    idle = "--idle" in sys.argv
    arguments = [argument for argument in sys.argv[1:] if argument not in ("--plain", "--idle")]
    start = time.monotonic()
    if idle:
        build = arguments[0]
        testcase = "idle_design"
        environment = {"VT_CASE_CYCLES": arguments[1] if len(arguments) > 1 else "20000"}
    else:
        build, module, case = arguments[:3]
        testcase = "bounded_case"
        cycles = arguments[3] if len(arguments) > 3 else "20000"
        environment = {"VT_CASE_MODULE": module, "VT_CASE": case, "VT_CASE_CYCLES": cycles}
        if not plain:
            environment["COCOTB_ENABLE_PROFILING"] = "1"
    stats = Path(BUILD / f"top_{build}" / f"run_{testcase}" / "cocotb.pstat")
    stats.unlink(missing_ok=True)
    try:
        run(f"top_{build}", f"vt_dmc_{build}", sources(build), "common.vt_profile", testcase=testcase,
            build_args=BUILD_ARGS, extra_env=environment)
    finally:
        print(f"wall {time.monotonic() - start:.1f} s, CPU {cpu_seconds():.1f} s")
        if stats.exists():
            profile = pstats.Stats(str(stats))
            print(f"python {profile.total_tt:.1f} s")
            profile.sort_stats("tottime").print_stats(40)


if __name__ == "__main__":
    main()
