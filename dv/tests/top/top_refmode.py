"""Change of CTRL.REFSB_MODE under traffic: owed refreshes paid in the old mode, then the switch."""

import math
import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_traffic import Bench, HammerTraffic, PortSet, RandomTraffic, fill_lines, latency_report, named_seed

FIGURES = "refmode.txt"
PULLIN_RESET = 8
RFM_COUNT_FIELD = 1
RFMS = 2
ALERT_THRESHOLD = 32

# REFab interval shortened from 780 to 320 cycles, so the debt reaches its
# urgent level in a short run. It stays above the 251-cycle ABO wait that the
# specification requires of one interval.
T_REFI = 320

# Pick and output latency of a refresh, as in the specification's ABO wait
PICK_AND_OUTPUT = 12

# Cycles from a debt increment to the write as the model sees it. The write
# reaches the controller about eight cycles later, after the controller's own
# increment, and an urgent REFab at POSTPONE 1 takes longer than that to reach
# the slots.
CHANGE_AFTER_INCREMENT = 10

CHANGE_ATTEMPTS = 3
NEW_MODE_INTERVALS = 4
IDLE_INTERVALS = 2


def lines_on_every_rank(bench, rng, count):
    amap = bench.model.map
    build = bench.build
    return sorted({amap.address(subchannel=rng.randrange(build.subchannels), rank=rng.randrange(build.ranks),
                                bank_group=rng.randrange(8), bank=rng.randrange(4),
                                row=rng.choice((0x140, 0x141, 0x142)), column=rng.randrange(64))
                   for _ in range(count)})


def every_rank(env):
    return [(device, index, rank) for device in env.dev for index, rank in enumerate(device.ranks)]


class DebtWatch:
    """Highest debt of every rank before and after it switched modes, sampled each cycle."""

    def __init__(self, env):
        self.env = env
        self.before = {}
        self.after = {}
        self.changes = {(device.index, index): len(rank.mode_changes) for device, index, rank in every_rank(env)}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        clock = self.env.dut.clk
        while True:
            await RisingEdge(clock)
            for device, index, rank in every_rank(self.env):
                key = (device.index, index)
                switched = len(rank.mode_changes) > self.changes[key] and rank.mode_changes[-1].switched is not None
                side = self.after if switched else self.before
                side[key] = max(side.get(key, -99), device.debt(index))

    def stop(self):
        self.task.cancel()


def urgent_level(postpone, refsb):
    return max(postpone - (4 if refsb else 2), 1)


def pay_bound(env, change, alerts):
    """Cycles from the change to the switch: each owed refresh with its close, plus the recoveries.

    The old timer runs on until the switch, so the refreshes owed are those paid
    before it, the increments during a recovery included.
    """
    owed = max(math.ceil(change.debt), change.old_kind_paid)
    if owed <= 0:
        return 0
    timing = env.timing_shadow
    close = math.ceil(timing["T_WRP"] / 8) + math.ceil(timing["T_RP"] / 8)
    refresh = math.ceil(timing["T_RFC" if change.to_refsb else "T_RFCSB"] / 8)
    recovery = 72 + RFMS * (math.ceil(timing["T_RFM"] / 8) + 1) + env.rank_count - 1
    return owed * (close + refresh) + PICK_AND_OUTPUT + alerts * recovery


async def mode_change(dut, name, from_refsb, postpone, alert=False):
    bench = Bench(dut, name)
    env = bench.env
    env.watchdog(60000)
    rng = random.Random(named_seed(name))
    await env.start(seed=named_seed(name))

    # One pull-in at INIT_DONE starts the device model's timers close to the
    # controller's, and leaves little credit for the traffic to use up
    await env.reg_write("REF_CFG", postpone | 1 << 4)
    await bench.init(ctrl={"REFSB_MODE": int(from_refsb), "RFM_COUNT": RFM_COUNT_FIELD},
                     timing={"T_REFI": T_REFI})
    bench.ports = PortSet(env, bench.model)

    lines = lines_on_every_rank(bench, rng, 256)
    generators = []
    first_random = 0
    if alert:
        for device in env.dev:
            device.alert_threshold = ALERT_THRESHOLD
        hammer = [bench.model.map.address(bank_group=1, bank=2, row=row) for row in (0x500, 0x9A0)]
        generators.append(HammerTraffic(bench.ports[0], f"{name}-hammer", *hammer, depth=2))
        first_random = 1
    for port in range(first_random, bench.build.ports):
        generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, write_fraction=0.3,
                                        partial_fraction=0.0, narrow_fraction=0.0,
                                        depth=32 if bench.build.ports == 2 else 12))
    tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in generators]
    await ClockCycles(dut.clk, 50)
    start = env.cycle
    await env.reg_write("REF_CFG", postpone | PULLIN_RESET << 4)
    write_cycles = env.cycle - start

    # The model sees the write a few cycles after a debt increment, which every
    # rank shares until its first switch, so that the controller and the model
    # agree on the debt. At POSTPONE 1 an urgent refresh can still beat the
    # write, and the change then finds no debt. It is checked all the same,
    # changed back, and tried again at a later increment.
    target = urgent_level(postpone, from_refsb) - 1 if postpone > 1 else 1
    interval = env.timing_shadow["T_REFISB" if from_refsb else "T_REFI"]
    for attempt in range(CHANGE_ATTEMPTS):
        deadline = env.cycle + (target + PULLIN_RESET + 6) * interval
        reference = env.dev[0].ranks[0]
        while True:
            due = reference.next_due
            while env.cycle < due + CHANGE_AFTER_INCREMENT - write_cycles:
                await RisingEdge(dut.clk)
            owed = min(device.debt(index) for device, index, _ in every_rank(env))
            if owed >= target - 1 or env.cycle > deadline:
                break
            while reference.next_due == due:
                await RisingEdge(dut.clk)
        watch = DebtWatch(env)
        if alert:
            for device in env.dev:
                if device.alert_n:
                    device.force_alert()
        written = env.cycle
        await env.reg_write("CTRL", env.ctrl_value({"REFSB_MODE": int(not from_refsb),
                                                    "RFM_COUNT": RFM_COUNT_FIELD}))
        changed = env.cycle
        if any(rank.mode_changes[-1].debt > 0 for _, _, rank in every_rank(env)):
            break
        if attempt < CHANGE_ATTEMPTS - 1:
            watch.stop()
            await ClockCycles(dut.clk, 100)
            await env.reg_write("CTRL", env.ctrl_value({"REFSB_MODE": int(from_refsb),
                                                        "RFM_COUNT": RFM_COUNT_FIELD}))

    new_interval = env.timing_shadow["T_REFI" if from_refsb else "T_REFISB"]
    await ClockCycles(dut.clk, NEW_MODE_INTERVALS * new_interval + 1000)
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task
    await ClockCycles(dut.clk, IDLE_INTERVALS * new_interval)
    watch.stop()

    rows = ["subchannel rank  owed  old-kind paid  switch after  bound  max owed before  after"]
    late = []
    unchanged = []
    owing = 0
    for device, index, rank in every_rank(env):
        change = rank.mode_changes[-1] if rank.mode_changes else None
        if change is None or change.cycle != changed:
            unchanged.append(f"subchannel {device.index} rank {index} saw no change of mode at cycle {changed}")
            continue
        owing += change.debt > 0 and not change.increment_dropped
        if change.switched is None:
            rows.append(f"{device.index:>10} {index:>4} {change.debt:>5} {change.old_kind_paid:>14} {'never':>13}")
            late.append(f"subchannel {device.index} rank {index} never switched")
            continue
        alerts = sum(1 for seen in device.alerts if seen.cycle <= change.switched
                     and (seen.release is None or seen.release >= 8 * changed))
        bound = pay_bound(env, change, alerts)
        took = change.switched - change.cycle
        key = (device.index, index)
        rows.append(f"{device.index:>10} {index:>4} {change.debt:>5} {change.old_kind_paid:>14} {took:>13} "
                    f"{bound:>6} {watch.before.get(key, change.debt):>16} {watch.after.get(key, 0):>6}")
        if took > bound:
            late.append(f"subchannel {device.index} rank {index} switched {took} cycles after the change, "
                        f"owing {change.debt}, bound {bound}")
    alerts = sum(len(device.alerts) for device in env.dev)
    report = [f"{name}: CTRL written at cycle {written}, seen by the model at {changed}, {changed - due} cycles "
              f"after the increment at {due}, POSTPONE {postpone}, {alerts} alerts", *rows,
              latency_report(bench.model)]
    Path(FIGURES).write_text("".join(f"{line}\n" for line in report))
    dut._log.info("%s", "\n".join(report))
    await bench.finish()
    assert not unchanged, "; ".join(unchanged)
    assert owing, "no rank owed a refresh at the change, so the traffic postponed none"
    if alert:
        assert alerts, "no alert was raised"
    assert not late, "; ".join(late)


@cocotb.test()
async def refab_to_refsb_at_postpone_1(dut):
    await mode_change(dut, "refmode-ab-sb-p1", from_refsb=False, postpone=1)


@cocotb.test()
async def refsb_to_refab_at_postpone_1(dut):
    await mode_change(dut, "refmode-sb-ab-p1", from_refsb=True, postpone=1)


@cocotb.test()
async def refab_to_refsb_at_reset_postpone(dut):
    await mode_change(dut, "refmode-ab-sb-reset", from_refsb=False, postpone=8)


@cocotb.test()
async def refsb_to_refab_at_reset_postpone(dut):
    await mode_change(dut, "refmode-sb-ab-reset", from_refsb=True, postpone=8)


@cocotb.test()
async def refab_to_refsb_with_alert(dut):
    await mode_change(dut, "refmode-ab-sb-alert", from_refsb=False, postpone=8, alert=True)


@cocotb.test()
async def refsb_to_refab_with_alert(dut):
    await mode_change(dut, "refmode-sb-ab-alert", from_refsb=True, postpone=8, alert=True)


# A change of mode while every rank is in self-refresh. Each rank keeps its
# old mode until SRX, takes the one refresh it owes at SRX in that mode and
# then switches.

SR_IDLE = 256
SR_CHANGE_WAIT = 200


async def all_in_self_refresh(env, within):
    start = env.cycle
    while env.cycle - start < within:
        if all(rank.mode == "sr" for _, _, rank in every_rank(env)):
            return
        await ClockCycles(env.dut.clk, 16)
    awake = [f"subchannel {device.index} rank {index}" for device, index, rank in every_rank(env) if rank.mode != "sr"]
    raise AssertionError(f"not every rank in self-refresh within {within} idle cycles, awake: {awake}")


@cocotb.test()
async def mode_change_in_self_refresh(dut):
    name = "refmode-in-self-refresh"
    bench = await Bench(dut, name).start(ctrl={"SR_EN": 1})
    env = bench.env
    env.watchdog(300000)
    rng = random.Random(named_seed(name))
    await env.reg_write("SR_IDLE", SR_IDLE)
    lines = lines_on_every_rank(bench, rng, 64)
    await fill_lines(bench.ports[0], lines, f"{name}-fill")

    failures = []
    for to_refsb in (True, False):
        await all_in_self_refresh(env, SR_IDLE + 4 * env.timing_shadow["T_REFI"] + 2000)
        await env.reg_write("CTRL", env.ctrl_value({"SR_EN": 1, "REFSB_MODE": int(to_refsb)}))
        changed = env.cycle
        await ClockCycles(dut.clk, SR_CHANGE_WAIT)
        for line in lines:
            bench.ports[rng.randrange(bench.build.ports)].issue_read(line, length=2, ident=rng.randrange(4))
        await bench.ports.drain()
        await ClockCycles(dut.clk, NEW_MODE_INTERVALS * env.timing_shadow["T_REFISB" if to_refsb else "T_REFI"])

        for device, index, rank in every_rank(env):
            change = rank.mode_changes[-1] if rank.mode_changes else None
            where = f"subchannel {device.index} rank {index}, to {'REFsb' if to_refsb else 'REFab'}"
            exits = [command.cycle for command in rank.refresh_log if command.cycle > changed]
            dut._log.info("%s: %s: %s, first refresh after the change in cycle %s", name, where, change,
                          exits[0] if exits else None)
            if change is None or change.cycle < changed:
                failures.append(f"{where}: no change of mode seen")
            elif not change.in_self_refresh:
                failures.append(f"{where}: the rank was not in self-refresh at the change")
            elif change.switched is None:
                failures.append(f"{where}: never switched")
            elif change.old_kind_paid != 1:
                failures.append(f"{where}: {change.old_kind_paid} refreshes of the old kind before the switch")
    await bench.finish()
    assert not failures, "\n".join(failures)
