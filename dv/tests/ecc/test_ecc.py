"""ECC encoder, decoder and error log unit tests."""

from common.vt_sim import REPO, run

SOURCES = [REPO / path for path in (
    "rtl/vt_pkg.sv",
    "rtl/vt_ecc_pkg.sv",
    "rtl/vt_eccev_if.sv",
    "rtl/vt_rdline_if.sv",
    "rtl/vt_ecc_enc.sv",
    "rtl/vt_ecc_dec.sv",
    "rtl/vt_ecc_log.sv",
    "dv/checkers/vt_ecc_chk.sv",
    "dv/tests/ecc/tb_ecc.sv",
)]


def test_ecc():
    run("ecc", "tb_ecc", SOURCES, "tests.ecc.cocotb_ecc")
