"""Timing-safe tests: the slot engine inside vt_sched in both builds, and the sequencer with the windows."""

import os
from pathlib import Path

import pytest

from common.vt_sim import REPO, run
from tests.sched.sched_bench import bench_run

CTRL_SOURCES = [
    REPO / "rtl/vt_pkg.sv",
    REPO / "rtl/vt_safe_if.sv",
    REPO / "rtl/vt_safe_ctrl.sv",
    REPO / "rtl/vt_refm_window.sv",
]


@pytest.mark.parametrize("build", ["large", "small"])
def test_safe(build):
    bench_run("safe", build, "safe_tests", Path(__file__).resolve().parent, checkers=["dv/checkers/vt_safe_chk.sv"],
              testcase=os.environ.get("VT_SAFE_TEST"))


@pytest.mark.parametrize("ranks", [2, 1])
def test_safe_ctrl(ranks):
    here = Path(__file__).resolve().parent
    run(f"safe_ctrl_r{ranks}", "tb_vt_safe_ctrl", CTRL_SOURCES + [here / "tb_vt_safe_ctrl.sv"], "ctrl_tests",
        parameters={"NUM_RANKS": ranks}, testcase=os.environ.get("VT_SAFE_TEST"), module_dir=here)
