"""Build vt_tcheck with its checker and run the timing tests, two ranks and one."""

import pytest

from common.vt_sim import REPO, read_filelist, run

SOURCES = [
    REPO / "rtl/vt_pkg.sv",
    REPO / "rtl/vt_init_pkg.sv",
    REPO / "rtl/vt_tcheck_pkg.sv",
    REPO / "rtl/vt_tcheck_if.sv",
    REPO / "rtl/vt_tcheck.sv",
    REPO / "dv/checkers/vt_tcheck_chk.sv",
    REPO / "dv/tests/tcheck/tb_vt_tcheck.sv",
]


@pytest.mark.parametrize("ranks", [2, 1])
def test_tcheck(ranks):
    run(f"tcheck_r{ranks}", "tb_vt_tcheck", SOURCES, "tcheck_tests",
        parameters={"NUM_RANKS": ranks},
        extra_env={"VT_RANKS": str(ranks)})
