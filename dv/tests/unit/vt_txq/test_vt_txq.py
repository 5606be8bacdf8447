"""vt_txq unit tests under pytest, the same run as this folder's Makefile."""

from common.vt_sim import REPO, run

SOURCES = [
    "rtl/vt_pkg.sv",
    "rtl/vt_admit_if.sv",
    "rtl/vt_sched_if.sv",
    "rtl/vt_merge_if.sv",
    "rtl/vt_wcommit_if.sv",
    "rtl/vt_ram_1r1w.sv",
    "rtl/vt_txq_age.sv",
    "rtl/vt_txq_wdb.sv",
    "rtl/vt_txq.sv",
    "dv/checkers/vt_txq_chk.sv",
    "dv/tests/unit/vt_txq/tb_vt_txq.sv",
]


def test_txq():
    run(
        "vt_txq",
        "tb_vt_txq",
        [REPO / s for s in SOURCES],
        "vt_txq_tests",
        parameters={"RQ_DEPTH": 8, "WQ_DEPTH": 4, "NUM_RANKS": 2},
    )


def run_same_cycle(testcase):
    run(
        "vt_txq",
        "tb_vt_txq",
        [REPO / s for s in SOURCES],
        "vt_txq_same_cycle_tests",
        testcase=testcase,
        parameters={"RQ_DEPTH": 8, "WQ_DEPTH": 4, "NUM_RANKS": 2},
    )


def test_txq_insert_same_cycle_pre_act():
    run_same_cycle("txq_insert_same_cycle_pre_act")


def test_txq_retire_insert_same_cycle():
    run_same_cycle("txq_retire_insert_same_cycle")
