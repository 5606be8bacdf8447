"""Unit tests of vt_actgov, large and small build."""

import pytest

from common.vt_sim import REPO, run

SOURCES = [
    REPO / "rtl/vt_pkg.sv",
    REPO / "rtl/vt_act_if.sv",
    REPO / "rtl/vt_safe_if.sv",
    REPO / "rtl/vt_ram_1r1w.sv",
    REPO / "rtl/vt_actgov_subch.sv",
    REPO / "rtl/vt_actgov_cap.sv",
    REPO / "rtl/vt_actgov.sv",
    REPO / "dv/checkers/vt_actgov_chk.sv",
    REPO / "dv/tests/actgov/tb_actgov.sv",
]

BUILDS = {
    "large": {"NUM_PORTS": 8, "NUM_SUBCH": 2, "NUM_RANKS": 2},
    "small": {"NUM_PORTS": 2, "NUM_SUBCH": 1, "NUM_RANKS": 1},
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_actgov(build):
    params = BUILDS[build]
    run(f"actgov_{build}", "tb_actgov", SOURCES, "tests.actgov.actgov_tests", parameters=params,
        extra_env={f"TB_{k}": str(v) for k, v in params.items()})
