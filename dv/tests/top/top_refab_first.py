"""Two critical ranks taking their REFab first at an alert seen right after a recovery's RFMs."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_ddr5 import ABO_WINDOW_TCK, rfm_counts_for_alert
from tb.vt_env import only_on
from top_abo import wait_recovered
from top_alert_sweep import alert_faults
from top_refresh_load import POSTPONE_RESET, calibrated_chain, debt_faults
from top_safe_abo import describe, recovery_faults

# Device cycles of the final alert from the first cycle after the last
# tRFM, around the cycles in which neither rank's RFMab counts for it any
# more and neither has started its critical REFab yet. The outer two go
# first, so that their states are logged before a late first RFM at an
# inner one stops the run.
OFFSETS = (-3, 0, -1, -2)

# Cycles from the alert at the controller input to each REFab, the first
# and the second to issue, as the paragraph on two ranks gives them for
# the reset values
FIRST_REFAB = 5
SECOND_REFAB = 6


def rank_state(log, rank, alert, seen, timing):
    """What a rank runs at the alert: 'RFMab', 'REFab', 'idle' or 'edge'.

    An RFMab is judged in the cycle the device drove ALERT_n, where it counts
    as the rank's first RFM unless its T_RFM ended before that cycle. A REFab
    is judged in the cycle the alert is seen, and one that ends inside that
    cycle is an edge case that the specification does not settle at tCK
    resolution.
    """
    if any(rfm_counts_for_alert(command, alert.cycle, timing["T_RFM"])
           for command in log.find("RFMab", rank, last=seen)):
        return "RFMab"
    start, end = 8 * seen, 8 * seen + 7
    for command in log.find("REFab", rank, last=seen):
        finish = command.time + timing["T_RFC"]
        if finish > end:
            return "REFab"
        if finish > start:
            return "edge"
    return "idle"


def side_by_side_faults(log, alert, seen, label):
    """Both REFabs after the alert and within their bounds, each rank's first RFM after its REFab."""
    faults = []
    refabs = {}
    rfms = {}
    for rank in alert.ranks:
        found = log.find("RFMab", rank, first=seen + 1)
        rfms[rank] = found[0] if found else None
        refab = [command for command in log.find("REFab", rank, first=seen + 1)
                 if rfms[rank] is None or command.time < rfms[rank].time]
        refabs[rank] = refab[0] if refab else None
        if len(refab) != 1:
            faults.append(f"{label}: rank {rank} took {len(refab)} REFab before its first RFM, one expected")
        if rfms[rank] is None:
            faults.append(f"{label}: no RFM to rank {rank} after the alert")
        elif rfms[rank].time - 8 * alert.cycle > ABO_WINDOW_TCK:
            faults.append(f"{label}: first RFM to rank {rank} {rfms[rank].time - 8 * alert.cycle} tCK after the "
                          f"alert at the device, window {ABO_WINDOW_TCK}")
    issued = sorted(command.cycle - seen for command in refabs.values() if command is not None)
    if len(issued) == 2:
        if issued[0] > FIRST_REFAB:
            faults.append(f"{label}: first REFab {issued[0]} cycles after the alert at the controller input, "
                          f"at most {FIRST_REFAB}")
        if issued[1] > SECOND_REFAB:
            faults.append(f"{label}: second REFab {issued[1]} cycles after the alert at the controller input, "
                          f"at most {SECOND_REFAB}")
    times = sorted(command.time for command in rfms.values() if command is not None)
    if len(times) == 2 and times[1] - times[0] < 8:
        faults.append(f"{label}: first RFMs {times[1] - times[0]} tCK apart, at least one cycle expected")
    figures = ", ".join(
        f"rank {rank} REFab {'-' if refabs[rank] is None else refabs[rank].cycle - seen} "
        f"RFMab {'-' if rfms[rank] is None else rfms[rank].cycle - seen}" for rank in alert.ranks)
    return faults, figures


async def refab_first_sweep(dut, name, offsets, side_by_side):
    """One final alert per offset as the last tRFM of an alert chain ends, with both ranks critical."""
    chain_bench = await calibrated_chain(dut, name, POSTPONE_RESET)
    bench = chain_bench.bench
    env = bench.env
    log = chain_bench.log
    device = chain_bench.device
    latency = device.alert_latency

    faults = []
    rows = []
    reached = 0
    for offset in offsets:
        alerts, debts = await chain_bench.critical_alert(offset)
        final = alerts[-1]
        seen = final.cycle + latency
        label = f"offset {offset:+d}"

        # What went before the window closes, in case a checker stops the run there
        await ClockCycles(dut.clk, 60)
        dut._log.info("%s %s: debts %s, %s", name, label, debts, describe(log, final, alerts[-2].last_rfm.cycle))
        await wait_recovered(env)

        for number, alert in enumerate(alerts):
            faults += recovery_faults(log, alert, f"{label}, alert {number + 1} of {len(alerts)}")
        states = [rank_state(log, rank, final, seen, device.timing) for rank in final.ranks]
        faults += alert_faults(log, final, device.t("T_RFM"), f"{label}, ranks at the alert {states}")
        critical = all(debt >= chain_bench.critical for debt in debts)
        row = f"{label}: debts {debts}, ranks at the alert {states}"
        if critical and states == ["idle"] * len(final.ranks):
            reached += 1
            found, figures = side_by_side_faults(log, final, seen, label)
            faults += found
            row += f", cycles from the alert at the controller input: {figures}"
        rows.append(f"{row}\n    {describe(log, final, alerts[-2].last_rfm.cycle)}")

    await ClockCycles(dut.clk, 400)
    await chain_bench.stop()
    dut._log.info("%s: final alerts that many device cycles from the end of the last tRFM\n  %s",
                  name, "\n  ".join(rows))
    log.stop()
    await bench.finish()
    faults += debt_faults(env, POSTPONE_RESET)
    if side_by_side and not reached:
        faults.append("no final alert found both ranks critical, out of their RFMab and without a REFab started, "
                      "so the two REFabs taken first were never exercised:\n  " + "\n  ".join(rows))
    assert not faults, "\n".join(faults)


# Reads keep both ranks of subchannel 0 busy at the reset values, and a chain
# of alerts holds their refreshes until a tick in the last tRFM makes both
# critical. Each final alert comes as that tRFM ends. Where neither rank's
# RFMab counts for the alert at the device and neither REFab has started
# when the alert is seen, both must take their REFab first, side by side.
# A rank whose RFMab counts has its first RFM already. Where the later
# rank's critical REFab issues in the cycle the alert is seen or before,
# that rank counts as running a refresh and only the other one takes its
# REFab first. The second case is that state on its own.

@cocotb.test()
@only_on("large")
async def two_ranks_refab_first_side_by_side(dut):
    await refab_first_sweep(dut, "refab-first", OFFSETS, side_by_side=True)


@cocotb.test()
@only_on("large")
async def refab_first_beside_refab_issued_at_alert(dut):
    await refab_first_sweep(dut, "refab-first", (-2,), side_by_side=False)
