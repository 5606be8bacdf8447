"""vt_port unit tests on both builds."""

import pytest

from common.vt_sim import REPO, read_filelist, run

BUILDS = {
    "large": {"NUM_SUBCH": 2, "NUM_RANKS": 2},
    "small": {"NUM_SUBCH": 1, "NUM_RANKS": 1},
}

SOURCES = [
    "rtl/vt_pkg.sv",
    "rtl/vt_linereq_if.sv",
    "rtl/vt_rob_if.sv",
    "rtl/vt_wcommit_if.sv",
    "rtl/vt_port_fifo.sv",
    "rtl/vt_port_decode.sv",
    "rtl/vt_port_rd.sv",
    "rtl/vt_port_wr.sv",
    "rtl/vt_port_wtrack.sv",
    "rtl/vt_port.sv",
    "dv/checkers/vt_port_chk.sv",
    "dv/tests/port/tb_vt_port.sv",
]


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_port(build):
    run(
        "port_" + build,
        "tb_vt_port",
        [REPO / s for s in SOURCES],
        "tests.port.vt_port_tb",
        parameters=BUILDS[build],
        extra_env={"VT_PORT_BUILD": build},
    )
