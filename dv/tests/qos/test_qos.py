"""Admission unit against models of the admission rules, in the large and the small build."""

import pytest

from common.vt_sim import REPO, run

SOURCES = [
    REPO / "rtl" / "vt_pkg.sv",
    REPO / "rtl" / "vt_linereq_if.sv",
    REPO / "rtl" / "vt_admit_if.sv",
    REPO / "rtl" / "vt_act_if.sv",
    REPO / "rtl" / "vt_qos_bucket.sv",
    REPO / "rtl" / "vt_qos_arb.sv",
    REPO / "rtl" / "vt_qos.sv",
    REPO / "dv" / "checkers" / "vt_qos_chk.sv",
    # vt_act_token_chk stays out: this bench reports ACTs at random, whatever act_hold
    # says, so the exact-debit check runs in the top-level simulations only
    REPO / "dv" / "tests" / "qos" / "vt_qos_tb.sv",
]

BUILDS = {
    "large": {"NUM_PORTS": 8, "NUM_SUBCH": 2, "RQ_DEPTH": 64, "WQ_DEPTH": 32},
    "small": {"NUM_PORTS": 2, "NUM_SUBCH": 1, "RQ_DEPTH": 32, "WQ_DEPTH": 16},
}


@pytest.mark.parametrize("build", BUILDS)
def test_qos(build):
    run(f"qos_{build}", "vt_qos_tb", SOURCES, "tests.qos.vt_qos_tests", parameters=BUILDS[build])
