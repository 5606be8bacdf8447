"""Gate-level simulation of the small build's synthesized netlist on the ASAP7 cell models.

VT_NETLIST names the netlist, which Icarus runs on the ASAP7 cell models.
Verilator takes no UDP tables, so for Verilator VT_GLS_MODEL names the same
netlist flattened by Yosys onto the cells' Liberty functions. The reset case
runs on Icarus from an all-X start. The smoke case runs the top-level smoke
test on the simulator named by VT_GLS_SIM (icarus or verilator).

On Icarus the smoke case starts every flop without reset from a random bit
(+vt_randinit=<seed>, two seeds). From all-X, the cell models' X pessimism
keeps some of them X for good, for example a beat counter whose D mixes Q and
its inverse, although the RTL never reads them before loading them.
Verilator gets the same start from its own random initialization.
"""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import Icarus, get_results

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from common.vt_sim import BUILD, REPO, Runner  # noqa: E402
from gls_randinit import MODULE as RANDINIT, PLUSARG as RANDINIT_PLUSARG, generate  # noqa: E402

FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELLS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
TOP = "vt_dmc_small"
SIMULATOR = os.environ.get("VT_GLS_SIM", "icarus")
SMOKE_SEEDS = [1, 2]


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


def run(simulator, module, module_dir, testcase, randinit=None):
    build_dir = BUILD / f"gls_{simulator}"
    extra_sources = []
    if simulator == "icarus":
        runner = Icarus()
        extra_sources = [build_dir / f"{RANDINIT}.v"]
        generate(netlist("VT_NETLIST"), extra_sources[0], TOP)
        build_args = ["-s", RANDINIT]
    else:
        runner = Runner()
        build_args = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
                      "--no-timing", "--no-public-flat-rw", str(HERE / "vt_gls.vlt"), "--output-groups", "4",
                      "-j", os.environ.get("VT_JOBS", "2")]
    runner.build(sources=[str(path) for path in sources(simulator) + extra_sources], hdl_toplevel=TOP,
                 build_dir=build_dir, build_args=build_args, timescale=("1ns", "1ps"))
    # The runner hands the simulation this process's sys.path, not PYTHONPATH
    for path in (REPO, REPO / "dv", module_dir):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    search = [str(module_dir), str(REPO / "dv"), str(REPO), os.environ.get("PYTHONPATH", "")]
    plusargs = ["+verilator+rand+reset+2", "+verilator+seed+1"] if simulator == "verilator" else []
    run_dir = build_dir / f"run_{testcase}"
    if randinit is not None:
        plusargs.append(f"+{RANDINIT_PLUSARG}={randinit}")
        run_dir = build_dir / f"run_{testcase}_{randinit}"
    results = runner.test(test_module=module, hdl_toplevel=TOP, build_dir=build_dir,
                          test_dir=run_dir, testcase=testcase, seed=1, plusargs=plusargs,
                          extra_env={"PYTHONPATH": os.pathsep.join(search)}, timescale=("1ns", "1ps"))
    total, failed = get_results(results)
    assert total > 0, f"{module}: no test ran"
    assert failed == 0, f"{module}: {failed} of {total} tests failed"


def test_reset_known():
    run("icarus", "gls_reset", HERE, "reset_known")


@pytest.mark.parametrize("seed", SMOKE_SEEDS if SIMULATOR == "icarus" else [None],
                         ids=lambda seed: SIMULATOR if seed is None else f"seed{seed}")
def test_smoke(seed):
    run(SIMULATOR, "top_smoke", REPO / "dv" / "tests" / "top", "smoke", seed)
