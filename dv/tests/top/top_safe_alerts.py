"""Timing-safe mode: slots around an alert's ACT block, and alerts driven as a cadence RFMab ends."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_env import only_on
from tb.vt_traffic import RandomTraffic
from top_alert_sweep import alert_at, alert_faults, last_cycle
from top_safe import READ, RFM_WINDOW, SafeBench, lines_of, preload_zero
from top_safe_abo import RowLog
from top_safe_entry import EXAMPLE_TABLE

# Alerts of the block case fall in this part of each cadence period, so the
# recovery (two RFMs) ends well before the next REF window
ALERT_TAU = (1000, 1200)
BLOCK_ALERTS = 10

# Alerts of the counting case are driven this many cycles from the cycle in
# which the first cadence RFMab's T_RFM ends, where the window's second RFMab
# goes. The RFMab counts for the alert up to offset 0.
ALERT_OFFSETS = (-8, -4, -1, 0, 1, 4)
SECOND_AFTER_HIGH = (10, 45, 80, 120, 160, 200)


class AlertBench(SafeBench):
    """The example table, owners reading their own bank groups, and forced alerts at chosen times."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.table = list(EXAMPLE_TABLE)
        self.generators = []
        self.tasks = []

    async def start_with_rfms(self, rfm_field):
        await self.start(mode=False, threshold=1 << 30)
        await self.env.reg_write("CTRL", self.env.ctrl_value({"RFM_COUNT": rfm_field}))
        await self.enter()
        self.device = self.env.dev[0]

    def owner_reads(self):
        for port in (0, 1):
            lines = lines_of(self, port, self.table, 48, f"{self.name}-{port}", rows=range(0x700, 0x708),
                             direction=READ)
            preload_zero(self, lines)
            self.generators.append(RandomTraffic(self.ports[port], f"{self.name}-{port}", lines,
                                                 write_fraction=0.0, narrow_fraction=0.0, depth=8, ids=4))
        self.tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in self.generators]

    async def stop_reads(self):
        for generator in self.generators:
            generator.stop()
        for task in self.tasks:
            await task

    async def until(self, cycle):
        while self.env.cycle < cycle:
            await RisingEdge(self.dut.clk)

    async def high_again(self, alert, cycles=4000):
        for _ in range(cycles):
            if self.device.alert_n and alert.release is not None:
                return self.env.cycle
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"ALERT_n still low {cycles} cycles after the alert at cycle {alert.cycle}")


@cocotb.test()
@only_on("small")
async def alert_block_drops_slots_without_config_error(dut):
    """Alerts held 2 to 40 cycles past their RFMs, at tau 1,000 to 1,200 of successive cadence periods."""
    name = "safe-alert-block"
    bench = AlertBench(dut, name)
    env = bench.env
    await bench.start_with_rfms(1)
    env.watchdog(BLOCK_ALERTS * bench.cadence + 20_000)
    bench.owner_reads()
    device = bench.device

    # tau 0 lies at most one register read before the cycle that read on
    tau_zero = bench.on_cycle
    period = (env.cycle - tau_zero) // bench.cadence + 1
    first_error = None
    span = ALERT_TAU[1] - ALERT_TAU[0]
    for index in range(BLOCK_ALERTS):
        tau = ALERT_TAU[0] + (index * 37) % span
        hold = 2 + (index * 7) % 39
        await bench.until(tau_zero + (period + index) * bench.cadence + tau)
        device.force_alert(hold=hold)
        await ClockCycles(dut.clk, 2)
        alert = device.alert
        released = await bench.high_again(alert)
        await ClockCycles(dut.clk, 60)
        status = await env.reg_read("SAFE_STATUS")
        dut._log.info("alert at cycle %d (tau %d mod CADENCE), held %d cycles, ALERT_n high by %d: "
                      "SAFE_STATUS 0x%x", alert.cycle, tau, hold, released, status)
        if (status >> 4) & 3:
            first_error = (alert.cycle, tau, hold, released, status)
            break

    await bench.stop_reads()
    await bench.finish()
    assert first_error is None, (
        "CONFIG_ERR set by the slots after an alert's ACT block: alert at cycle {}, tau {} mod CADENCE, "
        "held {} cycles, ALERT_n high at cycle {}, SAFE_STATUS 0x{:x}".format(*first_error))


@cocotb.test()
@only_on("small")
async def alert_at_cadence_rfm_end_counted(dut):
    """An alert driven around the end of a window's first RFMab's T_RFM, and a second one soon after."""
    name = "safe-alert-rfm-end"
    bench = AlertBench(dut, name)
    env = bench.env
    await bench.start()
    env.watchdog(2 * len(ALERT_OFFSETS) * bench.cadence + 20_000)
    bench.device = device = env.dev[0]
    log = RowLog(device)
    bench.owner_reads()
    t_rfm = bench.timing["T_RFM"]

    tau_zero = bench.on_cycle
    for offset, gap in zip(ALERT_OFFSETS, SECOND_AFTER_HIGH):
        period = (env.cycle - tau_zero) // bench.cadence + 1
        opening = tau_zero + period * bench.cadence + RFM_WINDOW[0] - 32
        await bench.until(opening)
        for _ in range(RFM_WINDOW[1]):
            if log.find("RFMab", first=opening):
                break
            await RisingEdge(dut.clk)
        cadence_rfm = log.find("RFMab", first=opening)
        assert cadence_rfm, f"no RFMab in the RFM window from cycle {opening}"
        end = last_cycle(cadence_rfm[0], t_rfm)

        first = await alert_at(env, device, end + offset)
        assert first is not None, f"no alert driven in cycle {end + offset}, {offset:+d} from the cadence RFMab"
        dut._log.info("cadence RFMab at cycle %d, T_RFM ends in cycle %d, alert at %d (%+d), RFMab counted on "
                      "ranks %s", cadence_rfm[0].cycle, end, first.cycle, offset, sorted(first.running_rfm))
        high = await bench.high_again(first)
        await ClockCycles(dut.clk, gap)
        second = await alert_at(env, device, env.cycle + 2)
        await bench.high_again(second)
        dut._log.info("ALERT_n high again at %d, second alert at %d", high, second.cycle)

    await ClockCycles(dut.clk, 200)
    await bench.stop_reads()
    log.stop()
    alerts = device.alerts
    faults = []
    for alert, following in zip(alerts, alerts[1:] + [None]):
        faults += alert_faults(log, alert, t_rfm, "subchannel 0", following=following)
    assert not faults, f"{len(faults)} faults in the RFMs of the alerts:\n  " + "\n  ".join(faults)
    count = (await env.reg_read("ABO_COUNT")) & 0xFFFF
    assert count == len(device.alerts), (
        f"ABO_COUNT subchannel 0 is {count}, the device raised {len(device.alerts)} alerts")
    await bench.finish()
