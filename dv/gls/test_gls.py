"""Gate-level simulation of the small build's synthesized netlist on the ASAP7 cell models.

VT_NETLIST names the netlist, which Icarus runs on the ASAP7 cell models.
Verilator takes no UDP tables, so for Verilator VT_GLS_MODEL names the same
netlist flattened by Yosys onto the cells' Liberty functions. The reset case
runs on Icarus from an all-X start. The smoke case runs the top-level smoke
test on the simulator named by VT_GLS_SIM (icarus or verilator).
"""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import Icarus, get_results

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from common.vt_sim import BUILD, REPO, Runner  # noqa: E402
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELLS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
TOP = "vt_dmc_small"


def netlist(variable):
    path = Path(os.environ.get(variable, ""))
    assert path.is_file(), f"no netlist at {path}, set {variable}"
    return path


def cell_models():
    models = sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    assert len(models) > 1 and all(path.is_file() for path in models), f"ASAP7 cell models missing under {CELLS}"
    return models


def sources(simulator):
    ram = REPO / "syn" / "asap7" / "fakeregfile_64x64.v"
    if simulator == "icarus":
        return [netlist("VT_NETLIST")] + cell_models() + [ram]
    return [netlist("VT_GLS_MODEL"), ram]


def run(simulator, module, module_dir, testcase):
    build_dir = BUILD / f"gls_{simulator}"
    if simulator == "icarus":
        runner = Icarus()
        build_args = []
    else:
        runner = Runner()
        build_args = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
                      "--no-timing", "--no-public-flat-rw", str(HERE / "vt_gls.vlt"), "--output-groups", "4",
                      "-j", os.environ.get("VT_JOBS", "2")]
    runner.build(sources=[str(path) for path in sources(simulator)], hdl_toplevel=TOP,
                 build_dir=build_dir, build_args=build_args, timescale=("1ns", "1ps"))
    # The runner hands the simulation this process's sys.path, not PYTHONPATH
    for path in (REPO, REPO / "dv", module_dir):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    search = [str(module_dir), str(REPO / "dv"), str(REPO), os.environ.get("PYTHONPATH", "")]
    plusargs = ["+verilator+rand+reset+2", "+verilator+seed+1"] if simulator == "verilator" else []
    results = runner.test(test_module=module, hdl_toplevel=TOP, build_dir=build_dir,
                          test_dir=build_dir / f"run_{testcase}", testcase=testcase, seed=1, plusargs=plusargs,
                          extra_env={"PYTHONPATH": os.pathsep.join(search)}, timescale=("1ns", "1ps"))
    total, failed = get_results(results)
    assert total > 0, f"{module}: no test ran"
    assert failed == 0, f"{module}: {failed} of {total} tests failed"


def test_reset_known():
    run("icarus", "gls_reset", HERE, "reset_known")


@pytest.mark.parametrize("simulator", [os.environ.get("VT_GLS_SIM", "icarus")])
def test_smoke(simulator):
    run(simulator, "top_smoke", REPO / "dv" / "tests" / "top", "smoke")
