"""Read return against the AXI4 beat model, in the large and the small build."""

import pytest

from common.vt_sim import REPO, run

SOURCES = [
    REPO / "rtl" / "vt_pkg.sv",
    REPO / "rtl" / "vt_rob_if.sv",
    REPO / "rtl" / "vt_rdtag_if.sv",
    REPO / "rtl" / "vt_rdline_if.sv",
    REPO / "rtl" / "vt_merge_if.sv",
    REPO / "rtl" / "vt_eccev_if.sv",
    REPO / "rtl" / "vt_mrr_if.sv",
    REPO / "rtl" / "vt_ram_1r1w.sv",
    REPO / "rtl" / "vt_rdret_rdq.sv",
    REPO / "rtl" / "vt_rdret_rob.sv",
    REPO / "rtl" / "vt_rdret.sv",
    REPO / "dv" / "checkers" / "vt_rdret_chk.sv",
    REPO / "dv" / "tests" / "rdret" / "vt_rdret_tb.sv",
]

BUILDS = {
    "large": {"NUM_PORTS": 8, "NUM_SUBCH": 2, "ROB_DEPTH": 64},
    "small": {"NUM_PORTS": 2, "NUM_SUBCH": 1, "ROB_DEPTH": 32},
}


@pytest.mark.parametrize("build", BUILDS)
def test_rdret(build):
    run(f"rdret_{build}", "vt_rdret_tb", SOURCES, "tests.rdret.vt_rdret_tests",
        parameters=BUILDS[build])
