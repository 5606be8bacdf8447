"""Unit tests of vt_refm with vt_pwr, large (two ranks) and small (one rank)."""

import pytest

from common.vt_sim import REPO, run

SOURCES = [
    REPO / "rtl/vt_pkg.sv",
    REPO / "rtl/vt_maint_if.sv",
    REPO / "rtl/vt_safe_if.sv",
    REPO / "rtl/vt_refm_rank.sv",
    REPO / "rtl/vt_refm_abo.sv",
    REPO / "rtl/vt_refm_window.sv",
    REPO / "rtl/vt_refm.sv",
    REPO / "rtl/vt_pwr.sv",
    REPO / "dv/checkers/vt_refm_chk.sv",
    REPO / "dv/checkers/vt_pwr_chk.sv",
    REPO / "dv/tests/refm/tb_refm.sv",
]


@pytest.mark.parametrize("ranks", [2, 1])
def test_refm(ranks):
    run(f"refm_r{ranks}", "tb_refm", SOURCES, "tests.refm.refm_tests",
        parameters={"NUM_RANKS": ranks}, extra_env={"TB_RANKS": str(ranks)})
