"""Power-down entry after PD_IDLE, exit on traffic and for a due refresh, bursty traffic with data checked."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_cover import sample_alert_in_entry, sample_commit_in_self_refresh
from tb.vt_env import DmcEnv
from tb.vt_probe import ColumnWatch, clock_cycle
from tb.vt_traffic import Bench, PortSet, RandomTraffic, fill_lines, named_seed
from top_commit import commit_and_time
from top_ecc import scrub_line, wait_scrubbed

PD_IDLE = 32
T_REFI = 400


def ranks(env):
    return [(device, index, rank) for device in env.dev for index, rank in enumerate(device.ranks)]


def all_down(env):
    return all(rank.mode == "pd" for _, _, rank in ranks(env))


async def expect_power_down(env, within):
    """Every rank in power-down within `within` cycles, seen by the device and in STATUS.PD."""
    start = env.cycle
    while env.cycle - start < within:
        if all_down(env):
            # Compare STATUS only when no rank left power-down while the read was in flight
            status = await env.reg_read("STATUS")
            if all_down(env):
                for device, index, _ in ranks(env):
                    bit = env.regs["STATUS_PD_SHIFT"] + 2 * device.index + index
                    assert status >> bit & 1, f"STATUS 0x{status:08x}: PD bit {bit} clear"
                return
        await ClockCycles(env.dut.clk, 1)
    awake = [f"subchannel {device.index} rank {index}" for device, index, rank in ranks(env) if rank.mode != "pd"]
    raise AssertionError(f"not all ranks in power-down together within {within} idle cycles, awake now: {awake}")


@cocotb.test()
async def power_down(dut):
    env = DmcEnv(dut)
    env.watchdog(600000)
    await env.start(seed=41)
    await env.reg_write("PD_IDLE", PD_IDLE)
    await env.init(ctrl={"PD_EN": 1}, timing={"T_REFI": T_REFI})

    # Entry after PD_IDLE
    await expect_power_down(env, PD_IDLE + T_REFI + 200)

    # Exit on traffic: the device model flags any command to a rank still in power-down
    exits = [rank.last.get("PDX") for _, _, rank in ranks(env)]
    await env.traffic(0, 4, seed=41, narrow=False)
    touched = [rank.last.get("PDX") is not before for (_, _, rank), before in zip(ranks(env), exits)]
    assert any(touched), "traffic was served without a PDX"
    env.check()

    # Exit for a due refresh: idle over several intervals, refreshes continue and power-down resumes
    await expect_power_down(env, PD_IDLE + T_REFI + 200)
    before = [(len(rank.refresh_log), len(rank.pd_log)) for _, _, rank in ranks(env)]
    await ClockCycles(dut.clk, 6 * T_REFI)
    for (device, index, rank), (refreshes, entries) in zip(ranks(env), before):
        assert len(rank.refresh_log) - refreshes >= 5, (
            f"subchannel {device.index} rank {index}: {len(rank.refresh_log) - refreshes} refreshes in 6 intervals"
        )
        assert len(rank.pd_log) - entries >= 5, (
            f"subchannel {device.index} rank {index}: power-down not re-entered after each refresh"
        )
    env.check()

    # Bursty traffic with idle gaps longer than PD_IDLE
    for burst in range(6):
        entries = sum(len(rank.pd_log) for _, _, rank in ranks(env))
        tasks = [cocotb.start_soon(env.traffic(port, 6, seed=500 + 10 * burst + port)) for port in range(env.port_count)]
        for task in tasks:
            await task
        await expect_power_down(env, PD_IDLE + T_REFI + 200)
        assert sum(len(rank.pd_log) for _, _, rank in ranks(env)) > entries

    await env.finish()


# Self-refresh: entry after SR_IDLE, exit for traffic, debt across self-refresh,
# an alert during the entry and a timing commit over ranks in self-refresh

SR_IDLE = 128


def rank_list(env):
    return [(device.index, index, rank) for device in env.dev for index, rank in enumerate(device.ranks)]


def rank_lines(bench, rng, per_rank, row):
    """A few lines on every rank of every subchannel."""
    amap = bench.model.map
    lines = {}
    for k in range(bench.build.subchannels):
        for rank in range(bench.build.ranks):
            lines[k, rank] = [amap.address(subchannel=k, rank=rank, bank_group=rng.randrange(8),
                                           bank=rng.randrange(4), row=row, column=rng.randrange(64))
                              for _ in range(per_rank)]
    return lines


class RankActivity:
    """Last column command of every rank, from the device models."""

    def __init__(self, env):
        self.last_column = {}
        self.watch = ColumnWatch(env, self._command)

    def _command(self, kind, cycle, key):
        self.last_column[key[0], key[1]] = cycle

    def stop(self):
        self.watch.stop()


async def all_in_self_refresh(env, within):
    start = env.cycle
    while not all(rank.mode == "sr" for _, _, rank in rank_list(env)):
        awake = [(k, index) for k, index, rank in rank_list(env) if rank.mode != "sr"]
        assert env.cycle - start < within, f"ranks {awake} not in self-refresh {within} cycles after the traffic"
        await ClockCycles(env.dut.clk, 4)


async def start_self_refresh_bench(dut, name, ctrl=None, timing=None):
    bench = Bench(dut, name)
    await bench.env.start(seed=named_seed(name))
    await bench.env.reg_write("SR_IDLE", SR_IDLE)
    await bench.init(ctrl=dict(ctrl or {}, SR_EN=1), timing=timing)
    bench.ports = PortSet(bench.env, bench.model)
    return bench


@cocotb.test()
async def self_refresh_entry_and_exit(dut):
    name = "power-sr-entry-exit"
    bench = await start_self_refresh_bench(dut, name)
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    lines = rank_lines(bench, rng, 4, row=0x90)
    await fill_lines(bench.ports[0], [line for group in lines.values() for line in group], f"{name}-fill")
    activity = RankActivity(env)
    within = SR_IDLE + 2 * env.timing_shadow["T_REFI"] + 1000

    for round_index in range(3):
        await all_in_self_refresh(env, within)
        status = await env.reg_read("STATUS")
        for k, index, rank in rank_list(env):
            entry = rank.sr_log[-1].cycle
            idle = entry - activity.last_column.get((k, index), 0)
            assert idle >= SR_IDLE, f"subchannel {k} rank {index} entered self-refresh {idle} cycles after its last access"
            bit = env.regs["STATUS_SR_SHIFT"] + 2 * k + index
            assert status >> bit & 1, f"STATUS 0x{status:08x}: SR bit {bit} clear with the rank in self-refresh"

        # One read per rank wakes it; its first command waits out tXS, which the device checks
        exits = {(k, index): rank.last.get("SRX") for k, index, rank in rank_list(env)}
        for group in lines.values():
            bench.ports[rng.randrange(bench.build.ports)].issue_read(rng.choice(group), length=2)
        await bench.ports.drain()
        for k, index, rank in rank_list(env):
            srx = rank.last.get("SRX")
            assert srx is not None and srx is not exits[k, index], f"subchannel {k} rank {index} served a read without SRX"
            first = min((command for command in rank.last.values() if command.time > srx.time),
                        key=lambda command: command.time, default=None)
            assert first is not None, f"subchannel {k} rank {index}: no command after SRX"
            assert first.time - srx.time >= env.timing_shadow["T_XS"], f"first command {first} too soon after {srx}"
        env.check()
    activity.stop()
    await bench.finish()


# Fifth use case, power part: the device model counts each rank's refreshes
# against its time outside self-refresh and flags debt above the postpone
# limit; the test adds its own count over the whole run

SR_REFRESH_INTERVAL = 200


@cocotb.test()
async def no_refresh_debt_lost_across_self_refresh(dut):
    name = "power-sr-debt"
    bench = await start_self_refresh_bench(dut, name, timing={"T_REFI": SR_REFRESH_INTERVAL})
    env = bench.env
    env.watchdog(600000)
    rng = random.Random(named_seed(name))
    await env.reg_write("SR_IDLE", 48)
    lines = rank_lines(bench, rng, 8, row=0xA0)
    flat = [line for group in lines.values() for line in group]
    await fill_lines(bench.ports[0], flat, f"{name}-fill")
    transitions = {(k, index): [] for k, index, _ in rank_list(env)}

    def power_command(kind, cycle, key):
        if kind in ("SRE", "SRX"):
            transitions[key[0], key[1]].append((kind, cycle))

    watch = ColumnWatch(env, power_command, rows=True)
    rank_modes = {(k, index): rank.mode for k, index, rank in rank_list(env)}
    start = clock_cycle()
    counts = [[len(rank.refresh_log) for rank in device.ranks] for device in env.dev]
    entries = [[len(rank.sr_log) for rank in device.ranks] for device in env.dev]

    # Bursts that postpone refreshes, then idle gaps shorter and longer than SR_IDLE
    for _ in range(24):
        burst = [RandomTraffic(bench.ports[port], f"{name}-{port}-{env.cycle}", flat, depth=8)
                 for port in range(bench.build.ports)]
        tasks = [cocotb.start_soon(generator.run(count=rng.randrange(10, 60))) for generator in burst]
        for task in tasks:
            await task
        await ClockCycles(dut.clk, rng.choice((20, 200, 600, 1500)))

    elapsed = clock_cycle() - start
    watch.stop()
    postpone = env.dev[0].postpone
    faults = []
    for k, index, rank in rank_list(env):
        inside = 0
        entered = start if rank_modes[k, index] == "sr" else None
        for kind, cycle in transitions[k, index]:
            if kind == "SRE":
                entered = cycle
            elif entered is not None:
                inside += cycle - entered
                entered = None
        if entered is not None:
            inside += start + elapsed - entered
        refreshes = len(rank.refresh_log) - counts[k][index]
        owed = (elapsed - inside) // SR_REFRESH_INTERVAL
        dut._log.info("%s: subchannel %d rank %d, %d self-refresh entries, %d of %d cycles outside "
                      "self-refresh, %d refreshes for %d intervals", name, k, index,
                      len(rank.sr_log) - entries[k][index], elapsed - inside, elapsed, refreshes, owed)
        if len(rank.sr_log) - entries[k][index] < 4:
            faults.append(f"subchannel {k} rank {index} rarely entered self-refresh")
        if refreshes < owed - postpone - 1:
            faults.append(f"subchannel {k} rank {index}: {refreshes} refreshes for {owed} intervals "
                          "outside self-refresh")
        if rank.debt_max > postpone:
            faults.append(f"subchannel {k} rank {index}: debt reached {rank.debt_max}")
    await bench.finish()
    assert not faults, "; ".join(faults)


# ALERT_n during self-refresh entry. The device raises ALERT_n at chosen
# offsets from the entry's precharge. The entry must either be aborted, the
# rank then taking its RFMs and entering later, or be an SRE picked before the
# alert was seen, driven at most two cycles after it is first seen low, with
# the rank skipped by the recovery. The device model flags anything else.

class EntryAlert:
    """Raises the device's ALERT_n `delay` cycles after the first precharge of an idle rank."""

    def __init__(self, env, device, idle, delay):
        self.env = env
        self.device = device
        self.idle = idle
        self.delay = delay
        self.last_column = {}
        self.precharge = None
        self.refreshed = False
        self.too_late = False
        self.raised = None
        self.target = None
        self.step = device.step
        device.step = self._step

    def _step(self, cycle, row=None, column=None):
        events = self.step(cycle, row, column)
        if column is not None:
            self.last_column[column[1]] = cycle
        if row is not None and self.precharge is not None and self.raised is None and row[0] in (3, 4):
            self.refreshed = True
        if row is not None and self.precharge is None and row[0] in (1, 2):
            quiet = cycle - max(self.last_column.values(), default=0)
            if quiet >= self.idle:
                self.precharge = cycle
                self.target = cycle + self.delay
        if self.target is not None and cycle >= self.target and self.device.alert_n:
            self.target = None
            if all(rank.mode == "sr" for rank in self.device.ranks):
                self.too_late = True
            else:
                # Raised from inside the step, so the PHY model sees it in this cycle like a real one
                self.device._raise_alert(cycle)
                self.raised = self.device.alerts[-1]
        return events

    def stop(self):
        self.device.step = self.step


@cocotb.test()
async def alert_during_self_refresh_entry(dut):
    name = "power-sr-entry-alert"
    bench = await start_self_refresh_bench(dut, name)
    env = bench.env
    env.watchdog(100000)
    rng = random.Random(named_seed(name))
    # No pull-in, so the entry follows SR_IDLE closely and its precharge is the first one
    await env.reg_write("REF_CFG", env.dev[0].postpone)
    lines = rank_lines(bench, rng, 2, row=0xB0)
    await fill_lines(bench.ports[0], [line for group in lines.values() for line in group], f"{name}-fill")
    device = env.dev[0]
    latency = device.alert_latency
    within = SR_IDLE + 2 * env.timing_shadow["T_REFI"] + 4000
    aborted = 0
    late_picks = 0

    for delay in range(0, 40, 2):
        await all_in_self_refresh(env, within)
        for group in lines.values():
            bench.ports[0].issue_read(group[delay % len(group)], length=2)
        await bench.ports.drain()
        trigger = EntryAlert(env, device, SR_IDLE - 8, delay)
        start = env.cycle
        while trigger.raised is None and not trigger.too_late:
            assert env.cycle - start < within, f"no precharge of an idle rank within {within} cycles"
            await ClockCycles(dut.clk, 4)
        trigger.stop()
        if trigger.too_late:
            break
        alert = trigger.raised
        dut._log.info("%s: delay %d, precharge at %d, alert at %d, ranks %s", name, delay,
                      trigger.precharge, alert.cycle, alert.ranks)
        while alert.release is None:
            assert env.cycle - alert.cycle < 4000, f"alert at cycle {alert.cycle} not recovered, RFMs {alert.rfms}"
            await ClockCycles(dut.clk, 16)
        await all_in_self_refresh(env, within)

        for index, rank in enumerate(device.ranks):
            entries = [command for command in rank.sr_log if command.cycle >= trigger.precharge]
            if not entries:
                continue
            entry = entries[0]
            if entry.cycle <= alert.cycle + latency + 2 and index not in alert.ranks:
                late_picks += 1
                sample_alert_in_entry("picked_before_seen")
                continue
            assert alert.rfms[index] >= device.rfm_per_alert, (
                f"rank {index} entered self-refresh at {entry} with {alert.rfms[index]} RFMs "
                f"of the alert at cycle {alert.cycle}")
            assert entry.time >= alert.release, f"rank {index} entered self-refresh at {entry} before the recovery ended"
            if not trigger.refreshed:
                aborted += 1
                sample_alert_in_entry("aborted")
        env.check()

    dut._log.info("%s: %d entries aborted by the alert, %d entries picked before it was seen",
                  name, aborted, late_picks)
    await bench.finish()
    assert aborted, "no alert fell inside a self-refresh entry"


# Timing commit while every rank is in self-refresh: it completes within the
# bound, no rank leaves self-refresh for it, and traffic afterwards runs on the new set

@cocotb.test()
async def timing_commit_in_self_refresh(dut):
    name = "power-sr-commit"
    bench = await start_self_refresh_bench(dut, name)
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    lines = rank_lines(bench, rng, 4, row=0xC0)
    flat = [line for group in lines.values() for line in group]
    await fill_lines(bench.ports[0], flat, f"{name}-fill")
    await all_in_self_refresh(env, SR_IDLE + 2 * env.timing_shadow["T_REFI"] + 1000)

    exits = [rank.last.get("SRX") for _, _, rank in rank_list(env)]
    elapsed, bound = await commit_and_time(bench, {"T_RCD": 60, "T_RP": 120, "T_XS": 560})
    dut._log.info("%s: commit over ranks in self-refresh took %d cycles, bound %d", name, elapsed, bound)
    woken = [(k, index) for (k, index, rank), before in zip(rank_list(env), exits)
             if rank.last.get("SRX") is not before]
    sample_commit_in_self_refresh(True)

    for line in flat:
        bench.ports[rng.randrange(bench.build.ports)].issue_read(line, length=2)
    await bench.finish()
    assert elapsed <= bound, f"timing commit took {elapsed} cycles, bound {bound}"
    assert not woken, f"ranks (subchannel, rank) {woken} left self-refresh for the commit"


# A queued scrub is traffic for its rank: it wakes the rank from self-refresh,
# and the rank goes back in no sooner than SR_IDLE after the last scrub access

@cocotb.test()
async def scrub_wakes_rank_from_self_refresh(dut):
    name = "power-sr-scrub"
    bench = await start_self_refresh_bench(dut, name)
    env = bench.env
    env.watchdog(200000)
    rng = random.Random(named_seed(name))
    lines = rank_lines(bench, rng, 2, row=0xD0)
    await fill_lines(bench.ports[0], [line for group in lines.values() for line in group], f"{name}-fill")
    within = SR_IDLE + 2 * env.timing_shadow["T_REFI"] + 1000
    await all_in_self_refresh(env, within)

    scrubbed = {(k, bench.model.map.decode(scrub_line(bench, number, k)).rank)
                for number in range(32) for k in range(bench.build.subchannels)}
    exits = {(k, index): rank.last.get("SRX") for k, index, rank in rank_list(env)}
    activity = RankActivity(env)
    await env.reg_write("SCRUB_INTERVAL", 16)
    await env.reg_write("CTRL", env.ctrl | env.regs["CTRL_SCRUB_EN"])
    await wait_scrubbed(env, 32, 20000)
    await env.reg_write("CTRL", env.ctrl & ~env.regs["CTRL_SCRUB_EN"])

    for k, index, rank in rank_list(env):
        if (k, index) not in scrubbed:
            continue
        srx = rank.last.get("SRX")
        assert srx is not None and srx is not exits[k, index], (
            f"subchannel {k} rank {index} served scrubs without leaving self-refresh")
        assert (k, index) in activity.last_column, f"subchannel {k} rank {index}: no scrub access seen"

    await all_in_self_refresh(env, within)
    early = []
    for k, index, rank in rank_list(env):
        last = activity.last_column.get((k, index))
        if last is None:
            continue
        idle = rank.sr_log[-1].cycle - last
        if idle < SR_IDLE:
            early.append(f"subchannel {k} rank {index} re-entered self-refresh {idle} cycles after its last scrub")
    activity.stop()
    env.check()
    await bench.finish()
    assert not early, "; ".join(early)
