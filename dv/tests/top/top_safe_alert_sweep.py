"""Timing-safe mode: alerts seen at every offset around the end of a window RFMab, each followed by a second one."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_env import only_on
from top_safe import RFM_WINDOW
from top_safe_alerts import AlertBench
from top_safe_entry import RowLog

# Cycles from the end of the window's first RFMab's T_RFM to the cycle the
# controller sees the alert
SEEN_OFFSETS = range(-8, 9)

# Cycles from ALERT_n high to the second alert: while the recovery's last
# RFMab runs, and as its T_RFM ends, where a controller that still owes an
# RFM would issue it
SECOND_GAPS = ("short", "at_end")
SHORT_GAP = 4

RECOVERY_CYCLES = 8000
SETTLE_CYCLES = 200


class Pair:
    """Two alerts of one RFM window, and ABO_COUNT before and after them."""

    def __init__(self, offset, gap, first, second, before, after):
        self.offset = offset
        self.gap = gap
        self.alerts = (first, second)
        self.counted = (after & 0xFFFF) - (before & 0xFFFF)

    def late_rfms(self):
        """Ranks of either alert whose first RFM is missing or later than the window."""
        return [(alert.cycle, rank) for alert in self.alerts for rank in alert.ranks
                if alert.first_rfm[rank] is None or alert.first_rfm[rank] > alert.deadline]

    def describe(self):
        first, second = self.alerts
        return (f"seen {self.offset:+d}, second alert {self.gap} cycles after ALERT_n high: alerts at "
                f"{first.cycle} and {second.cycle}, ABO_COUNT +{self.counted}")


async def sweep(dut, name, offsets, labels):
    bench = AlertBench(dut, name)
    env = bench.env
    await bench.start(threshold=1 << 30)
    env.watchdog(len(offsets) * len(labels) * (bench.cadence + RECOVERY_CYCLES) + 20_000)
    bench.device = device = env.dev[0]
    log = RowLog(device)
    bench.owner_reads()
    rfm_cycles = -(-bench.timing["T_RFM"] // 8)
    gaps = {"short": SHORT_GAP, "at_end": rfm_cycles}
    latency = device.alert_latency
    tau_zero = bench.on_cycle

    pairs = []
    for label in labels:
        for offset in offsets:
            before = await env.reg_read("ABO_COUNT")

            # First RFMab of the next RFM window
            period = (env.cycle - tau_zero) // bench.cadence + 1
            opening = tau_zero + period * bench.cadence + RFM_WINDOW[0] - 32
            await bench.until(opening)
            for _ in range(RFM_WINDOW[1]):
                if log.find("RFMab", opening):
                    break
                await RisingEdge(dut.clk)
            window_rfm = log.find("RFMab", opening)
            assert window_rfm, f"no RFMab in the RFM window from cycle {opening}"
            end = -(-(window_rfm[0].time + bench.timing["T_RFM"]) // 8)

            # A forced alert is dated two cycles after the cycle it is raised in
            await bench.until(end + offset - latency - 2)
            device.inject_alert()
            first = device.alerts[-1]
            seen = first.cycle + latency - end
            await bench.high_again(first, RECOVERY_CYCLES)
            await ClockCycles(dut.clk, gaps[label])
            device.inject_alert()
            second = device.alerts[-1]
            await bench.high_again(second, RECOVERY_CYCLES)
            await ClockCycles(dut.clk, SETTLE_CYCLES)

            after = await env.reg_read("ABO_COUNT")
            pairs.append(Pair(seen, gaps[label], first, second, before, after))
            dut._log.info("%s", pairs[-1].describe())

    await bench.stop_reads()
    log.stop()
    await bench.finish()

    swept = sorted({pair.offset for pair in pairs})
    assert swept == list(offsets), f"alerts seen at offsets {swept}, wanted {list(offsets)}"
    late = [f"{pair.describe()}, late first RFM of {pair.late_rfms()}" for pair in pairs if pair.late_rfms()]
    assert not late, "first RFM outside the window:\n  " + "\n  ".join(late)
    short = [pair.describe() for pair in pairs if pair.counted != len(pair.alerts)]
    assert not short, f"{len(short)} of {len(pairs)} alert pairs not counted in full:\n  " + "\n  ".join(short)


@cocotb.test()
@only_on("small")
async def alerts_around_window_rfm_end(dut):
    await sweep(dut, "safe-alert-sweep", SEEN_OFFSETS, SECOND_GAPS)


# Short gap only on the large build, to keep the run short

@cocotb.test()
@only_on("large")
async def alerts_around_window_rfm_end_large(dut):
    await sweep(dut, "safe-alert-sweep-large", SEEN_OFFSETS, ("short",))
