"""Latency-class worst read across CTRL.REFSB_MODE changes written inside recoveries, on drawn seeds."""

from tb.vt_cases import seeded
from tb.vt_env import only_on
from top_latency import TARGET_CYCLES
from top_latency_refmode import MINIMUM_READS, ModeChangeLoad, alerts_with_mode_changes


async def mode_change_run(dut, name):
    load = ModeChangeLoad(dut, name, refsb=True)
    await load.start()
    await load.measure_while(alerts_with_mode_changes)
    await load.finish()

    inside = [(subchannel, alert, change) for subchannel, alert, change, release in load.changes
              if release is None or change * 8 < release]
    dut._log.info("%s: forced alerts and changes (subchannel, alert, change, release tCK) %s, %d written "
                  "inside the recovery", name, load.changes, len(inside))
    assert load.count >= MINIMUM_READS, f"only {load.count} latency-class reads measured"
    assert inside, f"no change of REFSB_MODE was written inside a recovery: {load.changes}"
    assert load.worst <= load.bound, (
        f"latency-class read of 0x{load.address:x} took {load.worst} cycles, bound {load.bound} "
        f"({TARGET_CYCLES} plus one recovery)")


@seeded("latency_refmode_seeds.txt")
@only_on("large")
async def worst_read_across_mode_change_in_recovery_seed(dut, seed):
    await mode_change_run(dut, f"lat-refmode-recovery-seed{seed}")
