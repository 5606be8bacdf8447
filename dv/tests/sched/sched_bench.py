"""Build, reset and clock of tb_vt_sched, shared by the scheduler and slot engine benches."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from common.vt_sim import REPO, run
from tests.tcheck.timing_model import RESET_TIMING, pack_timing

# Build parameters, as passed to the simulation by bench_run
RANKS = int(os.environ.get("VT_RANKS", "2"))
RQ_DEPTH = int(os.environ.get("VT_RQ", "64"))
WQ_DEPTH = int(os.environ.get("VT_WQ", "32"))
PORTS = int(os.environ.get("VT_PORTS", "8"))

SOURCES = [
    REPO / "rtl/vt_pkg.sv",
    REPO / "rtl/vt_init_pkg.sv",
    REPO / "rtl/vt_tcheck_pkg.sv",
    REPO / "rtl/vt_sched_pkg.sv",
    REPO / "rtl/vt_sched_if.sv",
    REPO / "rtl/vt_maint_if.sv",
    REPO / "rtl/vt_act_if.sv",
    REPO / "rtl/vt_rdtag_if.sv",
    REPO / "rtl/vt_tcheck_if.sv",
    REPO / "rtl/vt_safe_if.sv",
    REPO / "rtl/vt_tcheck.sv",
    REPO / "rtl/vt_bank.sv",
    REPO / "rtl/vt_sched_maint.sv",
    REPO / "rtl/vt_sched_pick.sv",
    REPO / "rtl/vt_sched_issue.sv",
    REPO / "rtl/vt_sched_slot.sv",
    REPO / "rtl/vt_sched_drain.sv",
    REPO / "rtl/vt_sched_owner.sv",
    REPO / "rtl/vt_sched_turn.sv",
    REPO / "rtl/vt_sched.sv",
    REPO / "dv/checkers/vt_tcheck_chk.sv",
    REPO / "dv/checkers/vt_sched_chk.sv",
    REPO / "dv/tests/sched/tb_vt_sched.sv",
]

BUILDS = {
    "large": dict(NUM_PORTS=8, NUM_RANKS=2, RQ_DEPTH=64, WQ_DEPTH=32),
    "small": dict(NUM_PORTS=2, NUM_RANKS=1, RQ_DEPTH=32, WQ_DEPTH=16),
}

# Timing-safe inputs with the mode off
SAFE_OFF = dict(safe_state=0, safe_start=0, hold_ahead=0, capped=0, slot_len=0, frame_slots=0, slot_table=0)


def bench_run(name, build, test_module, module_dir, checkers=(), testcase=None):
    """Build tb_vt_sched for one build and run a cocotb module on it."""
    p = BUILDS[build]
    run(f"{name}_{build}", "tb_vt_sched", SOURCES + [REPO / c for c in checkers], test_module, parameters=p,
        testcase=testcase, module_dir=module_dir,
        extra_env={"VT_RANKS": str(p["NUM_RANKS"]), "VT_RQ": str(p["RQ_DEPTH"]), "VT_WQ": str(p["WQ_DEPTH"]),
                   "VT_PORTS": str(p["NUM_PORTS"])})


CLOCK = None


class SchedBench:
    """Clock, reset and configuration of tb_vt_sched. A bench adds drive(), which sets the inputs of a cycle."""

    def __init__(self, dut, timing=None):
        self.dut = dut
        self.timing = dict(timing or RESET_TIMING)

    def drive(self):
        raise NotImplementedError

    async def reset(self, inputs):
        global CLOCK
        # Each cocotb test ends its own clock task, so start one per test
        if CLOCK is None or CLOCK.done():
            CLOCK = cocotb.start_soon(Clock(self.dut.clk, 2500, unit="ps").start())
        self.dut.rst_n.value = 0
        self.dut.timing.value = pack_timing(self.timing)
        for name, value in dict(SAFE_OFF, **inputs).items():
            getattr(self.dut, name).value = value
        self.drive()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def read(self, name):
        value = getattr(self.dut, name).value
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
