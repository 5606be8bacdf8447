"""Refresh under load: both ranks critical at an alert, the levels under traffic, an alert across a refresh."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_ddr5 import BANKS_PER_GROUP, ROW_COMMANDS, critical_level
from tb.vt_env import only_on
from tb.vt_traffic import Bench, HammerTraffic, PortSet, RandomTraffic, fill_lines, latency_report, named_seed
from top_abo import start_all, stop_all, wait_recovered
from top_latency import abo_recovery_cycles
from top_safe import READ, lines_of, preload_zero
from top_safe_abo import CriticalBench, RowLog, describe, recovery_faults

POSTPONE_RESET = 8
PULLIN_RESET = 8
READ_LINES = 384
READ_ROWS = range(0x300, 0x340)
READS_IN_FLIGHT = 8

# Each port reads one rank of one subchannel, so that reads held on one rank
# never leave another rank without queued entries, which would let it pay
# its debt and pull refreshes in
READ_PLACES = {0: (0, 0), 1: (0, 0), 2: (0, 1), 3: (0, 1), 4: (1, 0), 5: (1, 0), 6: (1, 1), 7: (1, 1)}

# A tick of the refresh timers must land in the tRFM of the last RFMs of a
# recovery, so that both ranks turn critical with nothing left to issue. The
# controller's timers run ahead of the model's by up to the lead measured at
# start, so the model's tick must come that much and a few cycles more after
# the last RFM, and a few cycles before the release.
LEAD_MARGIN = 8
MAX_LEAD = 100
LEAD_WAIT = 12
BEFORE_RELEASE = 6
TARGET_AFTER_LAST_RFM = 80

# Default alert-to-last-RFM and link lengths until a calibration alert has
# measured them under the running load
FIRST_LAST_RFM = 190
LINK_CYCLES = 142

ATTEMPTS = 4

# Device cycles of the final alert, counted from the cycle in which the last
# tRFM ends. The ranks' RFMs go a few cycles apart, so at -2 and -1 the later
# rank's RFMab still runs and counts as its first RFM, and from 0 on both
# ranks have their critical REFab running.
CRITICAL_OFFSETS = (-2, -1, 0, 1)


def levels(env, refsb, postpone):
    """Soft, urgent and critical debt of the Refresh level table, in refreshes of the mode."""
    recovery = abo_recovery_cycles(env)
    interval = env.timing_shadow["T_REFISB" if refsb else "T_REFI"]
    ticks = next((k for k in range(1, 8) if k * interval >= recovery), 7)
    critical = critical_level(postpone, refsb)
    urgent = max(critical - ticks, 1)
    soft = max(critical - ticks - 2, 1) if refsb else urgent
    return soft, urgent, critical


def cycle_of(time):
    return -(-time // 8)


async def until(env, cycle):
    if cycle > env.cycle:
        await ClockCycles(env.dut.clk, cycle - env.cycle)


async def rfms_done(env, alert, cycles=3000):
    """Wait for the last RFM of an alert; its release then follows one tRFM later."""
    for _ in range(cycles):
        if alert.release is not None:
            return
        await ClockCycles(env.dut.clk, 1)
    raise AssertionError(f"alert at cycle {alert.cycle} got no complete set of RFMs within {cycles} cycles")


async def raise_alert(env, device):
    device.force_alert()
    await ClockCycles(env.dut.clk, 2)
    return device.alert


async def timer_lead(env, log, rank, limit, kind="REFab"):
    """Cycles by which an idle rank's REFab comes before the model's tick of its timer.

    Once the pull-in credit is full, an idle rank pulls one refresh in at
    each tick of the controller's timer, which can run ahead of the model's.
    The refreshes that fill the credit first are passed over.
    """
    device = log.device
    rank_state = device.ranks[rank]
    interval = device.refresh_interval(rank_state)
    start = env.cycle
    seen = len(log.find(kind, rank))
    while env.cycle - start < limit:
        found = log.find(kind, rank)
        for command in found[seen:]:
            lead = (rank_state.next_due - command.cycle) % interval
            if lead > interval // 2:
                lead -= interval
            if abs(lead) < MAX_LEAD:
                return lead
        seen = len(found)
        await ClockCycles(env.dut.clk, 4)
    raise AssertionError(f"no {kind} of idle rank {rank} of subchannel {device.index} near a tick within {limit} "
                         f"cycles")


def acts_resumed(log, previous, alert, latency):
    """ACTs driven after the previous release and up to a + 4 of the new alert, which makes it a fresh one."""
    last = alert.cycle + latency + 4
    return [command for command in log.find("ACT", first=cycle_of(previous.release) - 1, last=last)
            if command.time >= previous.release]


def running_refabs(log, previous, alert, latency, timing):
    """Ranks with a REFab running in the cycle the alert is seen, a REFab issued in that cycle included."""
    seen = alert.cycle + latency
    return {command.rank for command in log.find("REFab", first=previous.last_rfm.cycle + 1, last=seen)
            if command.time + timing["T_RFC"] > 8 * seen}


def refab_order_faults(log, previous, alert, fresh, latency, label):
    """The one REFab each critical rank owes, against its RFMs of the new alert.

    It goes ahead of the rank's first RFMab issued after the alert, or, when
    the alert brings none, before the release, and no other goes inside the
    recovery. That covers a REFab already running at the alert, one taken
    first by an idle rank, and one taken after an RFMab that was still
    running at the alert and counts as the first RFM. A fresh alert finds
    ACTs resumed, so an idle rank takes its first RFM and then the REFab
    ahead of its next RFM.
    """
    faults = []
    end = alert.release if alert.release is not None else 1 << 60
    seen = alert.cycle + latency
    for rank in alert.ranks:
        refabs = [command for command in log.find("REFab", rank, previous.last_rfm.cycle + 1) if command.time < end]
        rfms = [command.time for command in log.find("RFMab", rank, alert.cycle)]
        taken_first = fresh and rank not in alert.running_rfm and not any(
            command.cycle <= seen for command in refabs)
        bound = rfms[1 if taken_first and len(rfms) > 1 else 0] if rfms else end
        before = [command for command in refabs if command.time < bound]
        listed = ", ".join(f"{command.time - 8 * alert.cycle:+d}" for command in refabs) or "none"
        rfm_list = ", ".join(f"{time - 8 * alert.cycle:+d}" for time in rfms) or "none"
        if len(before) != 1 or len(refabs) != 1:
            faults.append(f"{label}: critical rank {rank} took REFab at {listed} tCK and RFMab at {rfm_list} tCK "
                          f"from the alert, one REFab owed before {'its second' if taken_first else 'its first'} "
                          f"RFMab of the alert")
        elif taken_first and rfms and before[0].time < rfms[0]:
            faults.append(f"{label}, a fresh alert: critical rank {rank} took its REFab before its first RFM "
                          f"(REFab {listed}, RFMab {rfm_list} tCK)")
    return faults


def rank_lines(bench, rng, count, rows, subchannel, rank):
    amap = bench.model.map
    found = set()
    while len(found) < count:
        found.add(amap.address(subchannel=subchannel, rank=rank, bank_group=rng.randrange(8),
                               bank=rng.randrange(4), row=rng.choice(rows), column=rng.randrange(64)))
    return sorted(found)


async def start_timers(bench, postpone, ctrl=None):
    """Init with one pulled-in refresh per rank, then REF_CFG at POSTPONE and the reset PULLIN.

    The refresh pulled in as INIT_DONE is set starts the model's timers a few
    cycles after the controller's, where the poll of STATUS would start them
    up to an APB read later.
    """
    env = bench.env
    await env.reg_write("REF_CFG", postpone | 1 << 4)
    await bench.init(ctrl=ctrl)
    await env.reg_write("REF_CFG", postpone | PULLIN_RESET << 4)


def debt_faults(env, postpone):
    faults = []
    for device in env.dev:
        for index, rank in enumerate(device.ranks):
            if rank.debt_max > postpone:
                faults.append(f"subchannel {device.index} rank {index}: debt reached {rank.debt_max}, "
                              f"POSTPONE {postpone}")
    return faults


def final_alert_faults(env, log, alerts, label):
    """Window and ACT gate of every alert, and the critical ranks' REFab at the final one."""
    device = env.dev[0]
    final = alerts[-1]
    previous = alerts[-2]
    faults = []
    for number, alert in enumerate(alerts):
        faults += recovery_faults(log, alert, f"{label}, alert {number + 1} of {len(alerts)}")
    resumed = acts_resumed(log, previous, final, device.alert_latency)
    faults += refab_order_faults(log, previous, final, bool(resumed), device.alert_latency, f"{label}, final alert")
    running = running_refabs(log, previous, final, device.alert_latency, device.timing)
    state = [f"ACTs resumed at {resumed[0].cycle}" if resumed else "before ACTs resumed"]
    if running:
        state.append(f"REFab running on rank {sorted(running)}")
    if final.running_rfm:
        state.append(f"RFMab running on rank {sorted(final.running_rfm)}")
    return faults, ", ".join(state), bool(running)


# Both ranks critical at an alert, normal operation. Steady reads to many
# banks of both ranks keep every rank's queue full, so refreshes are held to
# the urgent level. Where the critical level lies above it, a chain of alerts
# holds the owed refreshes through further ticks, each link raised in the
# tRFM of the previous RFMs so that ACTs never resume in between. The last
# link's tRFM holds the tick that makes both ranks critical, and the final
# alert comes around the end of that tRFM.

class ChainBench:
    """Reads on both subchannels, alerts on subchannel 0, and the row commands of subchannel 0."""

    def __init__(self, dut, name, postpone):
        self.dut = dut
        self.name = name
        self.postpone = postpone
        self.bench = Bench(dut, name)
        self.env = self.bench.env
        self.rng = random.Random(named_seed(name))
        self.first_last_rfm = FIRST_LAST_RFM
        self.link = LINK_CYCLES
        self.after_last_rfm = 0
        self.target = None

    async def start(self):
        bench = self.bench
        env = self.env
        await env.start(seed=named_seed(self.name))
        await start_timers(bench, self.postpone)
        bench.ports = PortSet(env, bench.model)
        self.device = env.dev[0]
        self.soft, self.urgent, self.critical = levels(env, False, self.postpone)
        self.interval = env.timing_shadow["T_REFI"]
        lines = {place: rank_lines(bench, self.rng, READ_LINES // 4, READ_ROWS, *place)
                 for place in set(READ_PLACES.values())}
        await fill_lines(bench.ports[0], [line for group in lines.values() for line in group], f"{self.name}-fill")
        self.log = RowLog(self.device)

        leads = [await timer_lead(env, self.log, rank, LEAD_WAIT * self.interval) for rank in range(env.rank_count)]
        self.after_last_rfm = max(max(leads), 0) + LEAD_MARGIN
        self.dut._log.info("%s: REFab of an idle rank %s cycles before the model's tick", self.name, leads)

        self.generators = [RandomTraffic(bench.ports[port], f"{self.name}-port{port}", lines[place],
                                         write_fraction=0.0, narrow_fraction=0.0, depth=READS_IN_FLIGHT)
                           for port, place in READ_PLACES.items()]
        self.tasks = start_all(self.generators)
        return self

    def debts(self):
        return [self.device.debt(rank) for rank in range(self.env.rank_count)]

    def next_tick(self):
        """The later of the ranks' next ticks in the model."""
        return max(rank.next_due for rank in self.device.ranks)

    async def calibrate(self):
        """Alert-to-last-RFM of an alert under the load, and the length of one link."""
        env = self.env
        first = await raise_alert(env, self.device)
        await rfms_done(env, first)
        link = await raise_alert(env, self.device)
        await rfms_done(env, link)
        self.first_last_rfm = first.last_rfm.cycle - first.cycle
        self.link = link.last_rfm.cycle - first.last_rfm.cycle
        await wait_recovered(env)
        self.dut._log.info("%s: last RFM %d cycles after an alert, %d cycles per link",
                           self.name, self.first_last_rfm, self.link)

    async def settle(self, debt, cycles):
        """Wait until both ranks owe `debt` refreshes between two ticks, well before the next tick."""
        env = self.env
        end = env.cycle + cycles
        while env.cycle < end:
            tick = self.next_tick()
            if self.debts() == [debt] * env.rank_count and tick - env.cycle > self.interval // 2:
                return tick
            await ClockCycles(env.dut.clk, 16)
        raise AssertionError(f"debts {self.debts()} and not {debt} on both ranks within {cycles} cycles")

    def plan(self, tick, ticks_needed):
        """Cycle of the first alert, so that the target tick falls TARGET_AFTER_LAST_RFM after a last RFM."""
        target = tick + (ticks_needed - 1) * self.interval
        latest = tick - 2 * self.after_last_rfm if ticks_needed > 1 else target - self.after_last_rfm
        links = 0
        while True:
            first = target - TARGET_AFTER_LAST_RFM - self.first_last_rfm - links * self.link
            if first <= latest:
                return target, first
            links += 1

    async def chain(self, target, offset):
        """Links until the target tick lies in the last tRFM, then the final alert `offset` cycles from its end.

        Returns the alerts and the debts just after the tick, or None when a
        link's last RFM came too late for the target.
        """
        env = self.env
        alerts = [await raise_alert(env, self.device)]
        while True:
            current = alerts[-1]
            await rfms_done(env, current)
            last = current.last_rfm.cycle
            released = cycle_of(current.release)
            if target < last + self.after_last_rfm:
                self.dut._log.info("%s: tick %d only %d cycles after the last RFM at %d, try again",
                                   self.name, target, target - last, last)
                return None
            if target <= released - BEFORE_RELEASE:
                await until(env, target + 1)
                debts = self.debts()
                await until(env, released + offset - 2)
                alerts.append(await raise_alert(env, self.device))
                return alerts, debts
            alerts.append(await raise_alert(env, self.device))

    async def critical_alert(self, offset=0):
        """Bring both ranks to the critical level inside a recovery and raise the final alert.

        Between ticks a rank under load owes one refresh less than the soft
        level, so the chain must hold the ticks from there up to the critical
        level. Returns the alerts and the debts just after the last tick.
        """
        env = self.env
        ticks_needed = self.critical - (self.soft - 1)
        owed = self.soft - 1
        pay_in = (PULLIN_RESET + owed + 4) * self.interval
        for _ in range(ATTEMPTS):
            tick = await self.settle(owed, pay_in)
            target, first = self.plan(tick, ticks_needed)
            self.dut._log.info("%s: debts %s, target tick %d, first alert at %d", self.name, self.debts(), target,
                               first)
            await until(env, first - 1)
            found = await self.chain(target, offset)
            if found is not None:
                self.target = target
                return found
            await wait_recovered(env)
            pay_in = 4 * self.interval
        raise AssertionError(f"no alert chain put a tick into the last tRFM in {ATTEMPTS} attempts")

    async def stop(self):
        await stop_all(self.generators, self.tasks)


async def calibrated_chain(dut, name, postpone):
    """A chain bench under load, with its cycle watchdog set and its alert chain calibrated."""
    chain_bench = await ChainBench(dut, name, postpone).start()
    chain_bench.bench.env.watchdog(400_000)
    await ClockCycles(dut.clk, 1000)
    await chain_bench.calibrate()
    return chain_bench


async def critical_sweep(dut, name, postpone, offsets):
    """One final alert per offset, each at its own tick, with both ranks critical from the tick on."""
    chain_bench = await calibrated_chain(dut, name, postpone)
    bench = chain_bench.bench
    env = bench.env
    log = chain_bench.log

    faults = []
    rows = []
    running = 0
    for offset in offsets:
        alerts, debts = await chain_bench.critical_alert(offset)
        await wait_recovered(env)
        label = f"offset {offset:+d}"
        if not all(debt >= chain_bench.critical for debt in debts):
            faults.append(f"{label}: debts {debts} after the tick, critical level {chain_bench.critical}; "
                          f"{describe(log, alerts[0], alerts[0].cycle - 64)}")
        found, state, refab_running = final_alert_faults(env, log, alerts, label)
        faults += found
        running += refab_running
        rows.append(f"{label}: {len(alerts)} alerts, tick at {chain_bench.target}, debts {debts}, {state}\n    "
                    f"{describe(log, alerts[-1], alerts[-2].last_rfm.cycle)}")
    await ClockCycles(dut.clk, 400)
    await chain_bench.stop()
    dut._log.info("%s: POSTPONE %d, levels soft %d and critical %d, final alert that many cycles from the end of "
                  "the last tRFM\n  %s\n%s", name, postpone, chain_bench.soft, chain_bench.critical,
                  "\n  ".join(rows), latency_report(bench.model))
    log.stop()
    await bench.finish()
    faults += debt_faults(env, postpone)
    return faults, running


async def critical_ranks_at_alert(dut, postpone):
    faults, _ = await critical_sweep(dut, f"refload-critical-p{postpone}", postpone, CRITICAL_OFFSETS)
    assert not faults, "\n".join(faults)


@cocotb.test()
@only_on("large")
async def both_ranks_critical_at_alert_postpone_1(dut):
    await critical_ranks_at_alert(dut, 1)


@cocotb.test()
@only_on("large")
async def both_ranks_critical_at_alert_postpone_2(dut):
    await critical_ranks_at_alert(dut, 2)


@cocotb.test()
@only_on("large")
async def both_ranks_critical_at_alert_reset_postpone(dut):
    await critical_ranks_at_alert(dut, POSTPONE_RESET)


# The same in timing-safe mode, with the slot table, windows and one RFM per
# alert of top_safe_abo. The first alert comes 110 cycles before a tick that
# no window is near, so the tick falls in the tRFM of its RFMs, and the
# second one as that tRFM ends. Every port reads in its own slots meanwhile.
# Postpone is off in the mode and each REF window pays the tick before it,
# so with POSTPONE 8 the ranks owe one REFab, below the critical level, and
# no refresh may go inside the recovery. A critical REFab inside a recovery
# leaves the ranks a REFab ahead of the windows for the rest of the run, so
# each case has one such alert.

SAFE_TIMING = dict(name="refload-safe", before=110, span=320)
SAFE_LINES_PER_PORT = 24


async def safe_critical_at_alert(dut, postpone):
    name = f"refload-safe-critical-p{postpone}"
    bench = CriticalBench(dut, name, SAFE_TIMING)
    env = bench.env
    env.watchdog(400_000)
    await bench.start(postpone)
    device = bench.device
    log = bench.log
    critical = max(postpone - 1, 1)
    after_last_rfm = max(bench.lead, 0) + LEAD_MARGIN

    generators = []
    for port in range(bench.build.ports):
        lines = lines_of(bench, port, bench.table, SAFE_LINES_PER_PORT, f"{name}-port{port}", READ_ROWS,
                         direction=READ)
        preload_zero(bench, lines)
        generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, write_fraction=0.0,
                                        narrow_fraction=0.0, depth=4))
    tasks = start_all(generators)

    tick = bench.tick
    await until(env, tick - bench.before_tick())
    first = await raise_alert(env, device)
    await rfms_done(env, first)
    released = cycle_of(first.release)
    assert first.last_rfm.cycle + after_last_rfm <= tick <= released - BEFORE_RELEASE, (
        f"tick at {tick} not inside the tRFM of the first alert (last RFM at {first.last_rfm.cycle}, "
        f"release at {released})")
    await until(env, tick + 1)
    debts = [device.debt(rank) for rank in range(env.rank_count)]
    await until(env, released - 2)
    second = await raise_alert(env, device)
    await wait_recovered(env)
    await ClockCycles(dut.clk, 200)
    await stop_all(generators, tasks)

    faults = recovery_faults(log, first, "first alert") + recovery_faults(log, second, "second alert")
    resumed = acts_resumed(log, first, second, device.alert_latency)
    if postpone <= 2:
        faults += refab_order_faults(log, first, second, bool(resumed), device.alert_latency, "second alert")
        expected = critical
    else:
        held = log.find("REFab", first=first.last_rfm.cycle + 1, last=cycle_of(second.release))
        if held:
            faults.append(f"second alert: REFab below the critical level inside the recovery: {held}")
        expected = 1
    dut._log.info("%s: POSTPONE %d, critical level %d, tick at %d, debts %s after it, %s\n  first: %s\n"
                  "  second: %s", name, postpone, critical, tick, debts,
                  f"ACTs resumed at {resumed[0].cycle}" if resumed else "before ACTs resumed",
                  describe(log, first, first.cycle), describe(log, second, second.cycle))
    log.stop()
    await bench.finish()
    faults += debt_faults(env, postpone)
    assert all(debt >= expected for debt in debts), f"debts {debts} after the tick, expected {expected}"
    assert not faults, "\n".join(faults)


@cocotb.test()
@only_on("large")
async def safe_both_ranks_critical_at_alert_postpone_1(dut):
    await safe_critical_at_alert(dut, 1)


@cocotb.test()
@only_on("large")
async def safe_both_ranks_critical_at_alert_postpone_2(dut):
    await safe_critical_at_alert(dut, 2)


@cocotb.test()
@only_on("large")
async def safe_ranks_owing_at_alert_reset_postpone(dut):
    await safe_critical_at_alert(dut, POSTPONE_RESET)


# A second alert right after a recovery, both ranks critical. As above at
# POSTPONE 1, the tick falls in the last tRFM of a recovery, and the next
# alert comes 0 to 70 cycles after that tRFM ends at the device. Each rank
# takes its critical REFab as its own tRFM ends, a few cycles apart, so the
# alert meets both ranks inside their REFab, then one rank still inside it
# and the other done, and then both done.

ACROSS_OFFSETS = (0, 2, 4, 8, 16, 32, 48, 56, 60, 62, 64, 66, 70)


@cocotb.test()
@only_on("large")
async def second_alert_across_refresh(dut):
    faults, running = await critical_sweep(dut, "refload-across-refresh", 1, ACROSS_OFFSETS)
    assert running, "no second alert met a rank with its REFab running"
    assert not faults, "\n".join(faults)


# Refresh levels under steady mixed traffic with hammering alerts. Every
# refresh outside a recovery and, in REFsb mode, outside the catch-up after
# an alert, must go at or above the soft level of the table. Inside a
# recovery only critical refreshes go. At each alert no rank may sit above the
# urgent level longer than the urgent refreshes it owes take. The cycles from
# a refresh of one rank to the other rank's pending refresh are logged.

LEVEL_CYCLES = 16000
WARMUP_LIMIT = 20000
ALERT_THRESHOLD = 32
HAMMER_ROWS = (0x500, 0x9A0)
MIXED_LINES = 256
MIXED_ROWS = range(0x700, 0x708)
MIXED_IN_FLIGHT = 12

# (subchannel, rank) that each port other than the hammer loads
PORT_PLACES = {1: (0, 0), 2: (0, 1), 3: (0, 1), 4: (1, 0), 5: (1, 0), 6: (1, 1), 7: (1, 1)}

PICK_AND_OUTPUT = 12
PAIR_SPAN = 16


class Refresh:
    """A refresh as the device took it, with every rank's debt and next tick just before it."""

    __slots__ = ("command", "debts", "dues", "ready")

    def __init__(self, command, debts, dues):
        self.command = command
        self.debts = debts
        self.dues = dues
        self.ready = None


class LevelLog(RowLog):
    """Row commands of one subchannel with the debts at every refresh and every alert."""

    def __init__(self, device):
        self.refreshes = []
        self.alert_debts = []
        super().__init__(device)

    def _state(self):
        device = self.device
        return ([device.debt(rank) for rank in range(device.rank_count)],
                [rank.next_due for rank in device.ranks])

    def _step(self, cycle, row=None, column=None):
        before = None
        if row is not None and ROW_COMMANDS.get(row[0]) in ("REFab", "REFsb"):
            before = self._state()
        alerts = len(self.device.alerts)
        events = super()._step(cycle, row, column)
        if before is not None:
            self.refreshes.append(Refresh(self.commands[-1], *before))
        if len(self.device.alerts) > alerts:
            self.alert_debts.append((self.device.alert, *self._state()))
        return events


def mark_ready(log, timing):
    """Earliest tCK at which each refresh met its rank's timing and closed banks, from the commands before it."""
    ranks = {}
    refreshes = {id(refresh.command): refresh for refresh in log.refreshes}
    for command in log.commands:
        last = ranks.setdefault(command.rank, {"index": [-10 ** 9] * BANKS_PER_GROUP})
        refresh = refreshes.get(id(command))
        if refresh is not None:
            ready = max(last.get("PREab", -10 ** 9) + timing["T_RP"], last.get("REFab", -10 ** 9) + timing["T_RFC"],
                        last.get("RFMab", -10 ** 9) + timing["T_RFM"], last.get("PDX", -10 ** 9) + timing["T_XP"],
                        last.get("SRX", -10 ** 9) + timing["T_XS"])
            if command.name == "REFab":
                ready = max(ready, last.get("PRE", -10 ** 9) + timing["T_RP"])
            else:
                ready = max(ready, last["index"][command.bank] + timing["T_RP"],
                            last.get("REFsb", -10 ** 9) + timing["T_RFCSB"])
            refresh.ready = ready
        last[command.name] = command.time
        if command.name == "PRE":
            last["index"][command.bank] = command.time


def recoveries(device):
    """(first, last) cycles of every recovery in which only critical refreshes may start.

    A refresh picked as the alert is seen may still reach the slots, so a
    recovery counts from the cycle after a + 4 to its release.
    """
    spans = []
    for alert in device.alerts:
        end = cycle_of(alert.release) if alert.release is not None else 10 ** 12
        spans.append((alert.gate_cycle + 1, end))
    return spans


def inside(spans, cycle):
    return any(first <= cycle <= last for first, last in spans)


def level_faults(env, log, refsb, postpone, window, leads):
    """Levels of the refreshes and of the debts at the alerts of one subchannel; returns faults and counts."""
    device = log.device
    soft, urgent, critical = levels(env, refsb, postpone)
    timing = device.timing
    interval = timing["T_REFISB" if refsb else "T_REFI"]
    refresh_cycles = cycle_of(timing["T_RFCSB" if refsb else "T_RFC"])
    urgent_cycles = cycle_of(timing["T_WRP"]) + cycle_of(timing["T_RP"]) + PICK_AND_OUTPUT + refresh_cycles
    spans = recoveries(device)
    first, last = window
    faults = []
    counts = {"normal": 0, "recovery": 0, "catch-up": 0, "at alerts": None}

    # Each refresh against its level
    for rank in range(device.rank_count):
        alert_cycles = sorted(alert.cycle for alert in device.alerts if rank in alert.ranks)
        served = 0
        catch_up = False
        for refresh in (item for item in log.refreshes if item.command.rank == rank):
            command = refresh.command
            debt = refresh.debts[rank]
            while served < len(alert_cycles) and alert_cycles[served] <= command.cycle:
                catch_up = refsb
                served += 1
            soon = refresh.dues[rank] - command.cycle <= max(leads[rank], 0) + LEAD_MARGIN
            where = f"subchannel {device.index} rank {rank} {command!r}"
            if first <= command.cycle <= last:
                if inside(spans, command.cycle):
                    counts["recovery"] += 1
                    if not (debt >= critical or (soon and debt >= critical - 1)):
                        faults.append(f"{where} inside a recovery at debt {debt}, critical level {critical}")
                elif catch_up:
                    counts["catch-up"] += 1
                else:
                    counts["normal"] += 1
                    if not (debt >= soft or (soon and debt >= soft - 1)):
                        prior = [cycle for cycle in alert_cycles if cycle <= command.cycle]
                        faults.append(f"{where} under traffic at debt {debt}, level {soft}, debts {refresh.debts}, "
                                      f"ticks {refresh.dues}, last alert {prior[-1] if prior else None}")
            paid = BANKS_PER_GROUP if refsb and command.name == "REFab" else 1
            if debt - paid <= 0:
                catch_up = False

    # Debts at each alert against the urgent level
    releases = []
    for alert, debts, dues in log.alert_debts:
        previous = releases[-1] if releases else None
        releases.append(alert)
        if not first <= alert.cycle <= last:
            continue
        counts["at alerts"] = max(debts + [counts["at alerts"] or -99])
        for rank, debt in enumerate(debts):
            if debt <= urgent:
                continue
            if previous is not None and previous.release is None:
                continue
            tick = dues[rank] - interval
            since = max(tick, cycle_of(previous.release) if previous is not None else tick)
            allowed = (debt - urgent) * urgent_cycles + max(leads[rank], 0) + LEAD_MARGIN
            if alert.cycle - since > allowed:
                faults.append(f"subchannel {device.index} rank {rank} at debt {debt} when the alert at cycle "
                              f"{alert.cycle} came, urgent level {urgent}, {alert.cycle - since} cycles after the "
                              f"tick or release that raised it, allowed {allowed}")
    return faults, counts


def other_rank_distances(log, refsb, postpone, env, window):
    """Cycles from a refresh to the other rank's pending refresh, and from a lone refresh's timing to its issue.

    The other rank's refresh is pending when its debt is at the soft level in
    the cycle of the first refresh and its own timing was met by then. It is
    requested in that cycle, but Refresh gives no bound from the request to
    the row slot, so these are figures for the log, not checks. A pair with
    other row commands in between is counted apart.
    """
    device = log.device
    soft, _, _ = levels(env, refsb, postpone)
    spans = recoveries(device)
    first, last = window
    kind = "REFsb" if refsb else "REFab"
    normal = [refresh for refresh in log.refreshes if refresh.command.name == kind
              and first <= refresh.command.cycle <= last and not inside(spans, refresh.command.cycle)]
    row_cycles = {command.cycle for command in log.commands}

    alone = Counter()
    for refresh in normal:
        command = refresh.command
        if not any(other is not refresh and 0 <= command.cycle - other.command.cycle <= PAIR_SPAN
                   for other in log.refreshes):
            alone[command.cycle - refresh.ready // 8] += 1

    clear = Counter()
    crossed = Counter()
    for refresh in normal:
        second = refresh.command
        earlier = [other for other in log.refreshes if other.command.rank != second.rank
                   and 0 < second.cycle - other.command.cycle <= PAIR_SPAN]
        if not earlier:
            continue
        leader = earlier[-1]
        if leader.debts[second.rank] < soft or refresh.ready // 8 > leader.command.cycle:
            continue
        distance = second.cycle - leader.command.cycle
        between = any(cycle in row_cycles for cycle in range(leader.command.cycle + 1, second.cycle))
        (crossed if between else clear)[distance] += 1
    return alone, clear, crossed


async def levels_under_traffic(dut, refsb):
    name = f"refload-levels-{'refsb' if refsb else 'refab'}"
    bench = Bench(dut, name)
    env = bench.env
    env.watchdog(WARMUP_LIMIT + LEVEL_CYCLES + 200_000)
    await env.start(seed=named_seed(name))
    postpone = POSTPONE_RESET
    await start_timers(bench, postpone, ctrl={"REFSB_MODE": int(refsb)})
    bench.ports = PortSet(env, bench.model)
    rng = random.Random(named_seed(name))
    for device in env.dev:
        device.alert_threshold = ALERT_THRESHOLD
    amap = bench.model.map
    hammer = [amap.address(bank_group=1, bank=1, row=row) for row in HAMMER_ROWS]
    lines = {place: rank_lines(bench, rng, MIXED_LINES, MIXED_ROWS, *place) for place in set(PORT_PLACES.values())}
    logs = [LevelLog(device) for device in env.dev]
    await fill_lines(bench.ports[0], hammer + [line for group in lines.values() for line in group], f"{name}-fill")
    interval = env.timing_shadow["T_REFISB" if refsb else "T_REFI"]
    kind = "REFsb" if refsb else "REFab"
    leads = [[await timer_lead(env, log, rank, LEAD_WAIT * interval, kind) for rank in range(env.rank_count)]
             for log in logs]

    # Throttling off, so the hammer keeps raising alerts. Every other port
    # loads one rank of one subchannel, so that reads held by a recovery or
    # a hammered bank on one rank do not leave another rank without queued
    # entries, which would let it pay its debt and pull refreshes in.
    throttle = await env.reg_read("THROTTLE")
    await env.reg_write("THROTTLE", throttle & ~(1 << 24))
    generators = [HammerTraffic(bench.ports[0], f"{name}-hammer", *hammer, depth=8)]
    generators += [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines[place], depth=MIXED_IN_FLIGHT)
                   for port, place in PORT_PLACES.items()]
    tasks = start_all(generators)

    # The credit pulled in after init is used up first
    soft, urgent, critical = levels(env, refsb, postpone)
    start = env.cycle
    while not all(device.debt(rank) >= soft - 1 for device in env.dev for rank in range(env.rank_count)):
        assert env.cycle - start < WARMUP_LIMIT, (
            f"debts {[[device.debt(rank) for rank in range(env.rank_count)] for device in env.dev]} not up to "
            f"{soft - 1} after {WARMUP_LIMIT} cycles of traffic")
        await ClockCycles(dut.clk, 64)
    window = (env.cycle, env.cycle + LEVEL_CYCLES)
    await ClockCycles(dut.clk, LEVEL_CYCLES)
    await stop_all(generators, tasks)

    faults = []
    rows = ["subchannel  normal  recovery  catch-up  alerts  at alerts  max debt  leads"]
    pair_rows = []
    for log, lead in zip(logs, leads):
        mark_ready(log, log.device.timing)
        found, counts = level_faults(env, log, refsb, postpone, window, lead)
        faults += found
        alone, clear, crossed = other_rank_distances(log, refsb, postpone, env, window)
        alerts = sum(1 for alert in log.device.alerts if window[0] <= alert.cycle <= window[1])
        highest = max(rank.debt_max for rank in log.device.ranks)
        rows.append(f"{log.device.index:>10} {counts['normal']:>7} {counts['recovery']:>9} {counts['catch-up']:>9} "
                    f"{alerts:>7} {counts['at alerts']!s:>10} {highest:>9}  {lead}")
        pair_rows.append(f"subchannel {log.device.index}: cycles from the timing of a lone refresh to its issue "
                         f"{sorted(alone.items())}; from a refresh to the other rank's pending one "
                         f"{sorted(clear.items())} with the row slot free in between, {sorted(crossed.items())} "
                         f"with other row commands in between")
        log.stop()
    dut._log.info("%s: levels soft %d, urgent %d, critical %d, POSTPONE %d, cycles %d to %d\n%s\n%s\n%s", name,
                  soft, urgent, critical, postpone, *window, "\n".join(rows), "\n".join(pair_rows),
                  latency_report(bench.model))
    await bench.finish()
    faults += debt_faults(env, postpone)
    alerts = sum(1 for device in env.dev for alert in device.alerts if window[0] <= alert.cycle <= window[1])
    assert alerts, "no alert in the measured window"
    assert not faults, f"{len(faults)} faults, the first ones:\n" + "\n".join(faults[:20])


@cocotb.test()
@only_on("large")
async def levels_under_traffic_refab(dut):
    await levels_under_traffic(dut, refsb=False)


@cocotb.test()
@only_on("large")
async def levels_under_traffic_refsb(dut):
    await levels_under_traffic(dut, refsb=True)
