"""vt_init unit tests in both builds."""

import pytest

from common.vt_sim import REPO, run

SOURCES = [REPO / path for path in (
    "rtl/vt_pkg.sv",
    "rtl/vt_ecc_pkg.sv",
    "rtl/vt_init_pkg.sv",
    "rtl/vt_maint_if.sv",
    "rtl/vt_mrr_if.sv",
    "rtl/vt_sync.sv",
    "rtl/vt_apb_bridge.sv",
    "rtl/vt_safe_regs.sv",
    "rtl/vt_regfile.sv",
    "rtl/vt_tblseq.sv",
    "rtl/vt_init_commit.sv",
    "rtl/vt_init.sv",
    "dv/checkers/vt_init_chk.sv",
    "dv/checkers/vt_commit_chk.sv",
    "dv/tests/init/tb_init.sv",
)]

BUILDS = {
    "large": dict(NUM_PORTS=8, NUM_SUBCH=2, NUM_RANKS=2, RQ_DEPTH=64, WQ_DEPTH=32, ROB_DEPTH=64),
    "small": dict(NUM_PORTS=2, NUM_SUBCH=1, NUM_RANKS=1, RQ_DEPTH=32, WQ_DEPTH=16, ROB_DEPTH=32),
}


@pytest.mark.parametrize("build", ["large", "small"])
def test_init(build):
    run(f"init_{build}", "tb_init", SOURCES, "tests.init.cocotb_init",
        parameters=BUILDS[build], extra_env={"VT_INIT_BUILD": build})
