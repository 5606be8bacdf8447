"""Timing-safe mode: alerts driven at every cycle around the end of a window RFMab, each followed by a second one."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_env import only_on
from top_abo import RFM_FIELD
from top_alert_sweep import ALERT_OFFSETS, alert_at, alert_faults, last_cycle, rfms_issued
from top_safe import RFM_WINDOW
from top_safe_abo import RowLog
from top_safe_alerts import AlertBench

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

    def describe(self):
        first, second = self.alerts
        return (f"alert {self.offset:+d} cycles from the end of the window RFMab, second alert {self.gap} cycles "
                f"after ALERT_n high: alerts at {first.cycle} and {second.cycle}, ABO_COUNT +{self.counted}, "
                f"RFMab counted at the first on ranks {sorted(first.running_rfm)}")


async def sweep(dut, name, labels, rfms=None):
    bench = AlertBench(dut, name)
    env = bench.env
    if rfms is None:
        await bench.start(threshold=1 << 30)
    else:
        await bench.start_with_rfms(RFM_FIELD[rfms])
    offsets = list(ALERT_OFFSETS)
    env.watchdog(len(offsets) * len(labels) * (bench.cadence + RECOVERY_CYCLES) + 20_000)
    bench.device = device = env.dev[0]
    log = RowLog(device)
    bench.owner_reads()
    t_rfm = device.t("T_RFM")
    gaps = {"short": SHORT_GAP, "at_end": -(-t_rfm // 8)}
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
                if log.find("RFMab", first=opening):
                    break
                await RisingEdge(dut.clk)
            window_rfm = log.find("RFMab", first=opening)
            assert window_rfm, f"no RFMab in the RFM window from cycle {opening}"
            end = last_cycle(window_rfm[0], t_rfm)

            first = await alert_at(env, device, end + offset)
            assert first is not None, f"no alert driven in cycle {end + offset}, {offset:+d} from the window RFMab"
            await rfms_issued(env, device, first, RECOVERY_CYCLES)
            await ClockCycles(dut.clk, gaps[label])
            second = await alert_at(env, device, env.cycle + 2)
            await rfms_issued(env, device, second, RECOVERY_CYCLES)
            await ClockCycles(dut.clk, SETTLE_CYCLES)

            after = await env.reg_read("ABO_COUNT")
            pairs.append(Pair(offset, gaps[label], first, second, before, after))
            dut._log.info("%s", pairs[-1].describe())

    await bench.stop_reads()
    log.stop()

    late = []
    for pair in pairs:
        first, second = pair.alerts
        late += alert_faults(log, first, t_rfm, pair.describe(), following=second)
        late += alert_faults(log, second, t_rfm, pair.describe())
    assert not late, f"{len(late)} faults in the RFMs of the alerts:\n  " + "\n  ".join(late)
    short = [pair.describe() for pair in pairs if pair.counted != len(pair.alerts)]
    assert not short, f"{len(short)} of {len(pairs)} alert pairs not counted in full:\n  " + "\n  ".join(short)
    await bench.finish()


@cocotb.test()
@only_on("small")
async def alerts_around_window_rfm_end(dut):
    await sweep(dut, "safe-alert-sweep", SECOND_GAPS)


@cocotb.test()
@only_on("small")
async def alerts_around_window_rfm_end_one_rfm(dut):
    await sweep(dut, "safe-alert-sweep-rfm1", SECOND_GAPS, rfms=1)


@cocotb.test()
@only_on("small")
async def alerts_around_window_rfm_end_two_rfms(dut):
    await sweep(dut, "safe-alert-sweep-rfm2", SECOND_GAPS, rfms=2)


# Short gap only on the large build, to keep the run short

@cocotb.test()
@only_on("large")
async def alerts_around_window_rfm_end_large(dut):
    await sweep(dut, "safe-alert-sweep-large", ("short",))


@cocotb.test()
@only_on("large")
async def alerts_around_window_rfm_end_large_one_rfm(dut):
    await sweep(dut, "safe-alert-sweep-large-rfm1", ("short",), rfms=1)


@cocotb.test()
@only_on("large")
async def alerts_around_window_rfm_end_large_two_rfms(dut):
    await sweep(dut, "safe-alert-sweep-large-rfm2", ("short",), rfms=2)
