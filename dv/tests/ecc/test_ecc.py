"""ECC encoder, decoder, error log and patrol scrubber unit tests."""

import pytest

from common.vt_sim import REPO, run

SOURCES = [REPO / path for path in (
    "rtl/vt_pkg.sv",
    "rtl/vt_ecc_pkg.sv",
    "rtl/vt_eccev_if.sv",
    "rtl/vt_rdline_if.sv",
    "rtl/vt_ecc_enc.sv",
    "rtl/vt_ecc_dec.sv",
    "rtl/vt_ecc_log.sv",
    "rtl/vt_port_decode.sv",
    "rtl/vt_ecc_scrub.sv",
    "rtl/vt_ecc.sv",
    "dv/checkers/vt_ecc_chk.sv",
)]


def test_ecc():
    run("ecc", "tb_ecc", SOURCES + [REPO / "dv/tests/ecc/tb_ecc.sv"], "tests.ecc.cocotb_ecc")


@pytest.mark.parametrize("build,subch", [("large", 1), ("small", 0)])
def test_ecc_scrub(build, subch):
    parameters = {"SUBCH_INDEX": subch}
    if build == "small":
        parameters.update(NUM_SUBCH=1, NUM_RANKS=1, WQ_DEPTH=16)
    run(f"ecc_scrub_{build}", "tb_ecc_scrub", SOURCES + [REPO / "dv/tests/ecc/tb_ecc_scrub.sv"],
        "tests.ecc.cocotb_ecc_scrub", parameters=parameters,
        extra_env={"TB_BUILD": build, "TB_SUBCH": str(subch)})
