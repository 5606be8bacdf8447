"""Alerts driven at every cycle around the end of a recovery RFMab and of a REFab, in normal operation."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_ddr5 import ABO_WINDOW_TCK, rfm_counts_for_alert
from tb.vt_traffic import Bench, RandomTraffic, named_seed
from top_abo import RFM_FIELD, random_lines, start_all, stop_all, wait_recovered
from top_safe_abo import RowLog

# Device cycles of the swept alert from the cycle in which the T_RFM or
# T_RFC of the reference command ends. An RFMab counts for the alert up to
# offset 0.
ALERT_OFFSETS = range(-8, 9)

# Cycles from ALERT_n high to the follow-up alert. A controller that still
# owes an RFM by its own count would take this low as part of the recovery.
FOLLOW_GAP = 4

RECOVERY_CYCLES = 8000
SETTLE_CYCLES = 200
TRAFFIC_LINES = 1024


def last_cycle(command, length):
    """Cycle of the last tCK of a command's T_RFM or T_RFC."""
    return (command.time + length - 1) // 8


def counted_rfms(log, alert, rank, t_rfm, before=None):
    """RFMabs to a rank that count for an alert at the device, issued before cycle `before`."""
    last = None if before is None else before - 1
    return [command for command in log.find("RFMab", rank, last=last)
            if rfm_counts_for_alert(command, alert.cycle, t_rfm)]


def alert_faults(log, alert, t_rfm, label, rfm_count=None, following=None):
    """One alert judged in the cycle the device drove ALERT_n.

    Every rank's first counted RFMab runs in that cycle or starts within
    the window, and it is the one the device model took. With `rfm_count`,
    each rank gets exactly that many counted RFMabs before the `following`
    alert.
    """
    faults = []
    before = None if following is None else following.cycle
    for rank in alert.ranks:
        counted = counted_rfms(log, alert, rank, t_rfm, before)
        where = f"{label}, alert at cycle {alert.cycle}, rank {rank}"
        if not counted:
            faults.append(f"{where}: no RFM")
            continue
        delay = counted[0].time - 8 * alert.cycle
        if delay > ABO_WINDOW_TCK:
            faults.append(f"{where}: first RFM {delay} tCK after the alert at the device, window {ABO_WINDOW_TCK}")
        if alert.first_rfm[rank] != counted[0].time:
            faults.append(f"{where}: the device model has its first RFM at {alert.first_rfm[rank]} tCK, "
                          f"the counted RFMab is at {counted[0].time} tCK")
        if rfm_count is not None and len(counted) != rfm_count:
            listed = ", ".join(f"{command.time - 8 * alert.cycle:+d}" for command in counted)
            faults.append(f"{where}: {len(counted)} RFMabs count for the alert (at {listed} tCK from it), "
                          f"CTRL.RFM_COUNT gives {rfm_count}")
    return faults


def device_faults(log, t_rfm, label, rfm_count=None):
    """Every alert of one device, each judged up to the next one."""
    alerts = log.device.alerts
    faults = []
    for alert, following in zip(alerts, alerts[1:] + [None]):
        faults += alert_faults(log, alert, t_rfm, label, rfm_count, following)
    return faults


async def alert_at(env, device, cycle):
    """An alert that the device drives in `cycle`, or None when that cycle is gone or ALERT_n is low."""
    while env.cycle < cycle - 2:
        await RisingEdge(env.dut.clk)
    if env.cycle != cycle - 2 or not device.alert_n:
        return None
    device.inject_alert()
    return device.alerts[-1]


async def rfms_issued(env, device, alert, cycles=RECOVERY_CYCLES):
    """Wait until the device has every RFM of an alert and lets ALERT_n go high."""
    for _ in range(cycles):
        if alert.release is not None and device.alert_n:
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"subchannel {device.index}, alert at cycle {alert.cycle}: ALERT_n still low "
                         f"{cycles} cycles later")


class Point:
    """One swept alert, its follow-up and the ABO_COUNT steps they made."""

    def __init__(self, subchannel, offset, reference, swept, follow, alerts, counted):
        self.subchannel = subchannel
        self.offset = offset
        self.reference = reference
        self.swept = swept
        self.follow = follow
        self.alerts = alerts
        self.counted = counted

    def describe(self):
        running = sorted(self.swept.running_rfm) if self.swept is not None else []
        return (f"subchannel {self.subchannel}, alert {self.offset:+d} cycles from the end of the {self.reference}: "
                f"{self.alerts} alerts, ABO_COUNT +{self.counted}, RFMab counted at the alert on ranks {running}")


class SweepBench:
    """Random traffic on every port, forced alerts, and the row commands of every subchannel."""

    def __init__(self, dut, name, rfms):
        self.dut = dut
        self.name = name
        self.rfms = rfms
        self.bench = Bench(dut, name)
        self.env = self.bench.env

    async def start(self):
        bench = self.bench
        await bench.start(ctrl={"RFM_COUNT": RFM_FIELD[self.rfms]})
        env = self.env
        self.logs = [RowLog(device) for device in env.dev]
        rng = random.Random(named_seed(self.name))
        lines = random_lines(bench, rng, TRAFFIC_LINES)
        self.generators = [RandomTraffic(bench.ports[port], f"{self.name}-port{port}", lines, depth=8)
                           for port in range(bench.build.ports)]
        self.tasks = start_all(self.generators)
        await ClockCycles(self.dut.clk, 400)
        return self

    async def abo_count(self, subchannel):
        return ((await self.env.reg_read("ABO_COUNT")) >> (16 * subchannel)) & 0xFFFF

    async def point(self, subchannel, offset, place):
        """ABO_COUNT around one swept alert and its follow-up.

        `place` returns the cycle in which the reference command's T_RFM or
        T_RFC ends, and what that command is.
        """
        env = self.env
        device = env.dev[subchannel]
        before = await self.abo_count(subchannel)
        raised = len(device.alerts)
        end, reference = await place(device)
        swept = await alert_at(env, device, end + offset)
        follow = None
        if swept is not None:
            await rfms_issued(env, device, swept)
            await ClockCycles(self.dut.clk, FOLLOW_GAP)
            follow = await alert_at(env, device, env.cycle + 2)
        await wait_recovered(env)
        await ClockCycles(self.dut.clk, SETTLE_CYCLES)
        counted = (await self.abo_count(subchannel) - before) & 0xFFFF
        point = Point(subchannel, offset, reference, swept, follow, len(device.alerts) - raised, counted)
        self.dut._log.info("%s: %s", self.name, point.describe())
        return point

    async def finish(self, points):
        await stop_all(self.generators, self.tasks)
        env = self.env
        faults = [f"{point.describe()}: the alert could not be driven in that cycle"
                  for point in points if point.swept is None or point.follow is None]
        faults += [f"{point.describe()}: not every alert counted" for point in points if point.counted != point.alerts]
        for log in self.logs:
            faults += device_faults(log, log.device.t("T_RFM"), f"subchannel {log.device.index}", self.rfms)
        total = await env.reg_read("ABO_COUNT")
        for device in env.dev:
            counted = (total >> (16 * device.index)) & 0xFFFF
            if counted != len(device.alerts):
                faults.append(f"ABO_COUNT subchannel {device.index} is {counted}, the device raised "
                              f"{len(device.alerts)} alerts")
        for log in self.logs:
            log.stop()
        assert not faults, f"{len(faults)} faults:\n  " + "\n  ".join(faults)
        await self.bench.finish()


# Around the end of each rank's last RFMab of a recovery. A first alert
# brings the RFMs, and the swept alert comes as the rank's last one ends, so
# an offset of 0 or less finds it running. The ranks' last RFMabs end a few
# cycles apart, so each rank is the reference of its own sweep.

async def recovery_sweep(dut, rfms):
    name = f"alert-sweep-recovery-rfm{rfms}"
    sweep = await SweepBench(dut, name, rfms).start()
    env = sweep.env
    env.watchdog(env.rank_count * len(ALERT_OFFSETS) * 4 * RECOVERY_CYCLES)
    points = []
    for rank in range(env.rank_count):

        async def recovery_end(device):
            first = await alert_at(env, device, env.cycle + 2)
            assert first is not None, f"ALERT_n of subchannel {device.index} low before the first alert"
            await rfms_issued(env, device, first)
            last = counted_rfms(sweep.logs[device.index], first, rank, device.t("T_RFM"))[-1]
            return last_cycle(last, device.t("T_RFM")), f"recovery's last RFMab to rank {rank}"

        for index, offset in enumerate(ALERT_OFFSETS):
            points.append(await sweep.point(index % env.subchannel_count, offset, recovery_end))
    await sweep.finish(points)


@cocotb.test()
async def alerts_around_recovery_rfm_end_one_rfm(dut):
    await recovery_sweep(dut, 1)


@cocotb.test()
async def alerts_around_recovery_rfm_end_two_rfms(dut):
    await recovery_sweep(dut, 2)


@cocotb.test()
async def alerts_around_recovery_rfm_end_four_rfms(dut):
    await recovery_sweep(dut, 4)


# Around the end of the next REFab that the refresh timers issue on each
# subchannel in turn. A rank with pulled-in refreshes may go without one for
# PULLIN intervals and then postpone for POSTPONE more.

async def refab_sweep(dut, rfms):
    name = f"alert-sweep-refab-rfm{rfms}"
    sweep = await SweepBench(dut, name, rfms).start()
    env = sweep.env
    wait = (env.dev[0].postpone + env.dev[0].pullin + 2) * env.timing_shadow["T_REFI"]
    env.watchdog(len(ALERT_OFFSETS) * (wait + 2 * RECOVERY_CYCLES))

    async def refab_end(device):
        log = sweep.logs[device.index]
        start = env.cycle
        while not log.find("REFab", first=start):
            assert env.cycle - start < wait, f"no REFab on subchannel {device.index} within {wait} cycles"
            await RisingEdge(dut.clk)
        refab = log.find("REFab", first=start)[0]
        return last_cycle(refab, device.t("T_RFC")), f"REFab (rank {refab.rank})"

    points = []
    for index, offset in enumerate(ALERT_OFFSETS):
        points.append(await sweep.point(index % env.subchannel_count, offset, refab_end))
    await sweep.finish(points)


@cocotb.test()
async def alerts_around_refab_end_one_rfm(dut):
    await refab_sweep(dut, 1)


@cocotb.test()
async def alerts_around_refab_end_two_rfms(dut):
    await refab_sweep(dut, 2)


@cocotb.test()
async def alerts_around_refab_end_four_rfms(dut):
    await refab_sweep(dut, 4)
