"""Latency-class worst read across changes of CTRL.REFSB_MODE written inside alert recoveries."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_cover import sample_latency_across_recovery
from tb.vt_env import only_on
from tb.vt_probe import PortProbe
from tb.vt_traffic import named_seed
from top_latency import (LAT_PORT, TARGET_CYCLES, LatencyReads, MixedLoad, SlowReadLog, abo_recovery_cycles,
                         refresh_counts)

FORCED_ALERTS = 4
ALERT_GAP = (1200, 2000)
CHANGE_AFTER_ALERT = (40, 250)
TAIL_CYCLES = 600
MINIMUM_READS = 40


class ModeChangeLoad(MixedLoad):
    """The mixed load of the latency cases, measured only while `during` runs and a short tail after it."""

    async def measure_while(self, during):
        dut = self.dut
        env = self.env
        bench = self.bench
        self.refreshes = refresh_counts(env, self.kind)
        self.alerts = sum(len(device.alerts) for device in env.dev)
        self.logs = {(device.index, index): len(rank.refresh_log)
                     for device in env.dev for index, rank in enumerate(device.ranks)}
        self.probe = probe = PortProbe(dut, LAT_PORT)
        self.slow = slow = SlowReadLog(bench, probe, self.lines, self.hammer)
        latency = LatencyReads(bench.ports[LAT_PORT], f"{self.name}-lat", self.lines, write_fraction=0.0,
                               narrow_fraction=0.0, depth=2)
        latency_task = cocotb.start_soon(latency.run(count=10 ** 6))
        await during(self)
        await ClockCycles(dut.clk, TAIL_CYCLES)
        latency.stop()
        await latency_task
        probe.stop()
        slow.watch.stop()
        for generator in self.generators:
            generator.stop()
        for task in self.tasks:
            await task

        self.alerts = sum(len(device.alerts) for device in env.dev) - self.alerts
        self.hammer_alerts = len(slow.hammer_alerts())
        for start, end, _ in probe.read_log:
            if any(start <= alert.cycle + slow.offset <= end for device in env.dev for alert in device.alerts):
                sample_latency_across_recovery(self.kind)
                break
        self.refreshes = refresh_counts(env, self.kind) - self.refreshes
        self.bound = TARGET_CYCLES + abo_recovery_cycles(env)
        self.worst, self.address = probe.worst_read
        self.count = len(probe.read_latencies)


async def alerts_with_mode_changes(load):
    """Forced alerts on a random subchannel, each followed by a flip of CTRL.REFSB_MODE inside its recovery."""
    env = load.env
    rng = random.Random(named_seed(f"{load.name}-alerts"))
    load.changes = []
    for _ in range(FORCED_ALERTS):
        await ClockCycles(env.dut.clk, rng.randint(*ALERT_GAP))
        device = env.dev[rng.randrange(len(env.dev))]

        # The hammer raises alerts of its own, so a forced one waits for ALERT_n high
        for _ in range(4000):
            if device.alert_n:
                break
            await RisingEdge(env.dut.clk)
        device.force_alert()
        await ClockCycles(env.dut.clk, 2)
        alert = device.alert
        await ClockCycles(env.dut.clk, rng.randint(*CHANGE_AFTER_ALERT))
        await env.reg_write("CTRL", env.ctrl ^ env.regs["CTRL_REFSB_MODE"])
        load.changes.append((device.index, alert.cycle, env.cycle, alert.release))


async def mode_change_run(dut, name):
    """Forced alerts with REFSB_MODE written inside their recoveries; the latency-class worst read against its bound."""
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


@cocotb.test()
@only_on("large")
async def worst_read_across_mode_change_in_recovery(dut):
    await mode_change_run(dut, "lat-refmode-recovery")
