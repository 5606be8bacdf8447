"""Latency-class worst read across CTRL.REFSB_MODE changes written inside recoveries, on drawn seeds."""

from tb.vt_cases import seeded
from tb.vt_env import only_on
from top_latency_refmode import mode_change_run


@seeded("latency_refmode_seeds.txt")
@only_on("large")
async def worst_read_across_mode_change_in_recovery_seed(dut, seed):
    await mode_change_run(dut, f"lat-refmode-recovery-seed{seed}")
