"""Build vt_sched with the slot engine and its checkers in both builds and run the timing-safe tests."""

import os

import pytest

from common.vt_sim import REPO, run

SOURCES = [
    REPO / "rtl/vt_pkg.sv",
    REPO / "rtl/vt_tcheck_pkg.sv",
    REPO / "rtl/vt_sched_pkg.sv",
    REPO / "rtl/vt_sched_if.sv",
    REPO / "rtl/vt_maint_if.sv",
    REPO / "rtl/vt_act_if.sv",
    REPO / "rtl/vt_rdtag_if.sv",
    REPO / "rtl/vt_tcheck_if.sv",
    REPO / "rtl/vt_safe_if.sv",
    REPO / "rtl/vt_tcheck.sv",
    REPO / "rtl/vt_bank.sv",
    REPO / "rtl/vt_sched_maint.sv",
    REPO / "rtl/vt_sched_pick.sv",
    REPO / "rtl/vt_sched_issue.sv",
    REPO / "rtl/vt_sched_slot.sv",
    REPO / "rtl/vt_sched.sv",
    REPO / "dv/checkers/vt_tcheck_chk.sv",
    REPO / "dv/checkers/vt_sched_chk.sv",
    REPO / "dv/checkers/vt_safe_chk.sv",
    REPO / "dv/tests/safe/tb_safe.sv",
]

BUILDS = {
    "large": dict(NUM_PORTS=8, NUM_RANKS=2, RQ_DEPTH=64, WQ_DEPTH=32),
    "small": dict(NUM_PORTS=2, NUM_RANKS=1, RQ_DEPTH=32, WQ_DEPTH=16),
}


@pytest.mark.parametrize("build", ["large", "small"])
def test_safe(build):
    p = BUILDS[build]
    run(f"safe_{build}", "tb_safe", SOURCES, "safe_tests", parameters=p,
        testcase=os.environ.get("VT_SAFE_TEST"),
        extra_env={"VT_RANKS": str(p["NUM_RANKS"]), "VT_RQ": str(p["RQ_DEPTH"]), "VT_WQ": str(p["WQ_DEPTH"]),
                   "VT_PORTS": str(p["NUM_PORTS"])})
