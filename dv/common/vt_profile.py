"""Profile of one top-level case over a bounded number of clk cycles.

Usage from dv/: python -m common.vt_profile <build> <module> <case> [cycles] [--plain]
The cProfile statistics of the Python side land in the run folder as cocotb.pstat.
With --plain the case runs without cProfile, for perf or a CPU time.
"""

import importlib
import os
import pstats
import sys
import time
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, First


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


def main():
    # Verilator's jobs are part of its command line, so they must match make
    # test's, or the build is verilated and compiled again
    os.environ.setdefault("VT_JOBS", "2")
    from common.vt_sim import BUILD, cpu_seconds, run
    from tests.top.test_top import BUILD_ARGS, sources

    plain = "--plain" in sys.argv
    arguments = [argument for argument in sys.argv[1:] if argument != "--plain"]
    build, module, case = arguments[:3]
    cycles = arguments[3] if len(arguments) > 3 else "20000"
    start = time.monotonic()
    environment = {"VT_CASE_MODULE": module, "VT_CASE": case, "VT_CASE_CYCLES": cycles}
    if not plain:
        environment["COCOTB_ENABLE_PROFILING"] = "1"
    stats = Path(BUILD / f"top_{build}" / "run_bounded_case" / "cocotb.pstat")
    stats.unlink(missing_ok=True)
    try:
        run(f"top_{build}", f"vt_dmc_{build}", sources(build), "common.vt_profile", testcase="bounded_case",
            build_args=BUILD_ARGS, extra_env=environment)
    finally:
        print(f"wall {time.monotonic() - start:.1f} s, CPU {cpu_seconds():.1f} s")
        if stats.exists():
            profile = pstats.Stats(str(stats))
            print(f"python {profile.total_tt:.1f} s")
            profile.sort_stats("tottime").print_stats(40)


if __name__ == "__main__":
    main()
