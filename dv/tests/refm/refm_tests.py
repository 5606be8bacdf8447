"""vt_refm and vt_pwr tests against the refresh, ABO and power model."""

import cocotb
from cocotb.utils import get_sim_time

from tests.refm.refm_bench import NUM_RANKS, Bench
from tests.refm.refm_model import ABO_WINDOW_CYC, ROW, Cfg, cycles


async def started(dut, seed=1, **cfg):
    bench = Bench(dut, Cfg(**cfg), seed=seed)
    await bench.start()
    return bench


async def wait_for(bench, cond, limit, what):
    for _ in range(limit):
        if cond():
            return
        await bench.step()
    raise AssertionError(f"timed out waiting for {what}")


async def alert_pulse(bench, hold_after_rfm=4, limit=3000, low_cycles=None):
    """Drive alert_n low until every served rank's first RFM plus a few cycles,
    as the device would, or for `low_cycles`, then wait for the ACT gate to lift."""
    start = bench.cycle
    bench.alert_n = 0
    if low_cycles is not None:
        await bench.run(low_cycles)
    else:
        await bench.step()
        await wait_for(bench, lambda: bench.model.abo is None or all(
            bench.model.abo.first_rfm[r] or not bench.model.abo.served[r] for r in range(bench.n)),
            limit, "first RFMs")
        await bench.run(hold_after_rfm)
    bench.alert_n = 1
    await wait_for(bench, lambda: not bench.prev["abo_block_act"][0] and bench.prev["abo_active"] == 0,
                   limit, "ACT gate release")
    return start


def set_demand(bench, value):
    bench.demand = [value] * bench.n


# Refresh


@cocotb.test()
async def refab_idle_pullin(dut):
    """Idle ranks pull REFab in down to -PULLIN and keep one per interval after."""
    bench = await started(dut, t_refi_cyc=100, ref_pullin=6)
    await bench.run(100 * 20)
    bench.check()
    for r in range(bench.n):
        assert bench.model.stats.min_debt[r] == -6, bench.model.stats.min_debt
        assert bench.model.debt[r] in (-6, -5), bench.model.debt
        assert bench.count(ROW["REFSB"]) == 0


@cocotb.test()
async def refsb_idle_pullin(dut):
    """REFsb mode pulls in per bank index, walking 0 to 3 (the model checks the walk)."""
    bench = await started(dut, refsb_mode=1, t_refisb_cyc=100, ref_pullin=8)
    await bench.run(100 * 30)
    bench.check()
    for r in range(bench.n):
        assert bench.model.stats.min_debt[r] == -8
        assert bench.count(ROW["REFAB"]) == 0
        assert bench.count(ROW["REFSB"], r) >= 29 + 7


@cocotb.test()
async def mode_change_restates_credit(dut):
    """Idle ranks with pulled-in credit switch at once: three REFab of credit become
    twelve REFsb, and the timer restarts with T_REFISB."""
    bench = await started(dut, t_refi_cyc=400, t_refisb_cyc=100, ref_pullin=3)
    await bench.run(600)
    assert bench.model.debt == [-3] * bench.n, bench.model.debt
    assert all(bench.count(ROW["REFAB"], r) == 4 for r in range(bench.n))

    # The unit takes the new mode one cycle after the write and switches in the next
    bench.set_cfg(refsb_mode=1)
    await bench.run(3)
    assert bench.model.debt == [-12] * bench.n, bench.model.debt
    switch = [s[-1] for s in bench.model.switches]
    # Nine intervals bring the debt back to -3, and the tenth REFsb is the first pull-in
    await bench.run(100 * 9 - 5)
    assert bench.count(ROW["REFSB"]) == 0, "REFsb pulled in past -PULLIN after the mode change"
    await bench.run(100 * 12)
    for r in range(bench.n):
        refs = [c for c, x, rr in bench.issued if x == ROW["REFSB"] and rr == r]
        assert refs[0] >= switch[r] + 9 * 100, (switch, refs[:3])
        assert 11 <= len(refs) <= 13, refs
        assert bench.model.debt[r] in (-3, -2), bench.model.debt

    # Back to REFab: three REFsb of credit are no whole REFab, so three are pulled in
    bench.set_cfg(refsb_mode=0)
    await bench.run(3)
    assert all(d == 0 for d in bench.model.debt) or bench.count(ROW["REFAB"]) > 4, bench.model.debt
    back = bench.cycle
    await bench.run(400)
    for r in range(bench.n):
        assert bench.count(ROW["REFAB"], r, since=back) in (3, 4)
    bench.check()


async def change_with_debt(bench, mode, owed, alert_at=None):
    """Change REFSB_MODE to `mode` once every rank owes `owed` refreshes under traffic.
    With `alert_at`, an alert is seen that many cycles after the write (negative:
    before it). Returns the write cycle and the debts at the write."""
    model = bench.model
    set_demand(bench, 1)
    # Latency-class reads on every rank hold the soft refreshes back
    bench.lat_wait = [[1] * 4 for _ in range(bench.n)]
    await wait_for(bench, lambda: min(model.debt) >= owed, 20 * bench.cfg.interval * owed, "owed refreshes")
    bench.lat_wait = [[0] * 4 for _ in range(bench.n)]
    if alert_at is not None and alert_at < 0:
        bench.alert_n = 0
        await bench.run(-alert_at)
    at = bench.cycle
    debts = list(model.debt)
    bench.set_cfg(refsb_mode=mode)
    if alert_at is not None and alert_at >= 0:
        await bench.run(alert_at)
        bench.alert_n = 0
    return at, debts


def refreshes(bench, r, since=0):
    return [(c, x) for c, x, rr in bench.issued if rr == r and c >= since
            and x in (ROW["REFAB"], ROW["REFSB"])]


def check_paid_then_switched(bench, at, debts, old, new, interval, level, ticks=1):
    """Every rank paid its debt with refreshes of the old kind, then switched with no
    debt, and took its first refresh of the new kind when the restarted timer brought
    the debt to the soft level (no latency-class read waits). The old timer runs on until the switch, and may
    add up to `ticks` refreshes to those owed at the change."""
    model = bench.model
    for r in range(bench.n):
        assert model.switches[r], f"rank {r} never switched"
        switch = model.switches[r][-1]
        before = [x for c, x in refreshes(bench, r, at) if c < switch]
        after = [(c, x) for c, x in refreshes(bench, r, at) if c >= switch]
        assert before == [old] * len(before), before
        assert debts[r] <= len(before) <= debts[r] + ticks, (debts, before)
        assert after and all(x == new for _, x in after), after
        assert switch + level * interval <= after[0][0] <= switch + level * interval + 40, \
            (switch, after[:2])
        assert model.stats.max_debt[r] <= bench.cfg.ref_postpone, model.stats.max_debt


@cocotb.test()
async def mode_change_pays_refab_debt(dut):
    """Reset values under traffic: six REFab owed at the change to REFsb are paid at
    once, the traffic waiting, before the rank switches. Restated, they would be 24 REFsb
    against POSTPONE 8."""
    bench = await started(dut, seed=61)
    at, debts = await change_with_debt(bench, 1, 6)
    cfg = bench.cfg
    await bench.run(4 * cfg.t_refisb_cyc + 600)
    check_paid_then_switched(bench, at, debts, ROW["REFAB"], ROW["REFSB"], cfg.t_refisb_cyc,
                             cfg.soft_level_in(1))
    bench.check()


@cocotb.test()
async def mode_change_pays_refsb_debt(dut):
    """Reset values under traffic: four REFsb owed at the change to REFab are paid
    first, the bank walk going on, and the REFab timer starts at the switch."""
    bench = await started(dut, seed=62, refsb_mode=1)
    at, debts = await change_with_debt(bench, 0, 4)
    cfg = bench.cfg
    await bench.run(6 * cfg.t_refi_cyc + 400)
    check_paid_then_switched(bench, at, debts, ROW["REFSB"], ROW["REFAB"], cfg.t_refi_cyc,
                             cfg.soft_level_in(0))
    bench.check()


async def change_at_postpone_one(bench, mode):
    """Wait for a tick to make a refresh owed, hold the scheduler for a few cycles
    so that it is still owed at the change, then change the mode."""
    model = bench.model
    scheduler = bench.decide
    set_demand(bench, 1)
    await wait_for(bench, lambda: max(model.debt) >= 1, 2 * bench.cfg.interval, "a refresh owed")
    bench.decide = lambda: None
    at = bench.cycle
    debts = list(model.debt)
    bench.set_cfg(refsb_mode=mode)
    await bench.run(3)
    bench.decide = scheduler
    return at, debts


@cocotb.test()
async def mode_change_postpone_one(dut):
    """POSTPONE 1, traffic, both directions: the one REFab owed at the change is paid
    before the switch (restated it would be four REFsb), then the one REFsb owed at
    the change back, and the debt stays at or below one throughout."""
    bench = await started(dut, seed=63, ref_postpone=1)
    cfg = bench.cfg
    at, debts = await change_at_postpone_one(bench, 1)
    assert max(debts) == 1, debts
    await bench.run(cfg.t_refisb_cyc + 200)
    check_paid_then_switched(bench, at, debts, ROW["REFAB"], ROW["REFSB"], cfg.t_refisb_cyc, 1)

    await bench.run(cfg.t_refisb_cyc // 2)
    at, debts = await change_at_postpone_one(bench, 0)
    assert max(debts) == 1, debts
    await bench.run(cfg.t_refi_cyc + 200)
    check_paid_then_switched(bench, at, debts, ROW["REFSB"], ROW["REFAB"], cfg.t_refi_cyc, 1)
    assert max(bench.model.stats.max_debt) == 1
    bench.check()


@cocotb.test()
async def mode_change_postpone_one_idle(dut):
    """POSTPONE 1 with no traffic and no pull-in: each tick is paid at once, and
    changes in both directions leave the debt at or below one."""
    bench = await started(dut, seed=64, ref_postpone=1, ref_pullin=0, t_refi_cyc=120,
                          t_refisb_cyc=60)
    for mode in (1, 0, 1, 0):
        await bench.run(bench.rng.randint(50, 300))
        bench.set_cfg(refsb_mode=mode)
    await bench.run(400)
    for r in range(bench.n):
        assert len(bench.model.switches[r]) == 4, bench.model.switches
    assert max(bench.model.stats.max_debt) == 1
    bench.check()


@cocotb.test()
async def mode_change_late_refsb(dut):
    """A pulled-in REFsb picked before the change to REFab and issued after the rank has
    switched pays nothing."""
    bench = await started(dut, seed=65, refsb_mode=1, ref_pullin=2, t_refisb_cyc=100)
    model = bench.model
    await wait_for(bench, lambda: bench.prev is not None and bench.prev["ref_req_valid"]
                   and bench.prev["ref_req_cmd"] == ROW["REFSB"], 400, "a REFsb request")
    rank, bank = bench.prev["ref_req_rank"], bench.prev["ref_req_bank"]
    scheduler = bench.decide
    bench.decide = lambda: None
    switches = len(model.switches[rank])
    bench.set_cfg(refsb_mode=0)
    await wait_for(bench, lambda: len(model.switches[rank]) > switches, 20, "the switch")
    debt = model.debt[rank]
    bench.force_row(ROW["REFSB"], rank, bank)
    await bench.step()
    bench.decide = scheduler
    await bench.step()
    issued = [c for c, x, r in bench.issued if x == ROW["REFSB"] and r == rank]
    assert issued and issued[-1] > model.switches[rank][-1], (issued, model.switches[rank])
    assert model.debt[rank] == debt, (debt, model.debt)
    await bench.run(200)
    bench.check()


@cocotb.test()
async def mode_change_alert_after(dut):
    """An alert seen just after a change with six REFab owed: the RFMs go first, only a
    critical refresh goes inside the recovery, and the rest of the debt is paid as
    REFab after it, before the switch."""
    bench = await started(dut, seed=65)
    at, debts = await change_with_debt(bench, 1, 6, alert_at=2)
    await bench.step()
    await wait_for(bench, lambda: bench.model.abo is not None and bench.model.rfms_done(), 3000, "RFMs")
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.model.abo is None, 3000, "release")
    cfg = bench.cfg
    await bench.run(4 * cfg.t_refisb_cyc + 600)
    first_rfm = min(c for c, x, _ in bench.issued if x == ROW["RFMAB"] and c >= at)
    for r in range(bench.n):
        early = [c for c, _ in refreshes(bench, r, at) if c < first_rfm]
        assert len(early) <= 1, early
    check_paid_then_switched(bench, at, debts, ROW["REFAB"], ROW["REFSB"], cfg.t_refisb_cyc,
                             cfg.soft_level_in(1))
    bench.check()


@cocotb.test()
async def mode_change_alert_before(dut):
    """A change to REFab during an alert's recovery with four REFsb owed: the recovery
    completes, then the REFsb are paid and the ranks switch."""
    bench = await started(dut, seed=66, refsb_mode=1)
    at, debts = await change_with_debt(bench, 0, 4, alert_at=-20)
    await wait_for(bench, lambda: bench.model.abo is not None and bench.model.rfms_done(), 3000, "RFMs")
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.model.abo is None, 3000, "release")
    release = bench.cycle
    for r in range(bench.n):
        assert not bench.model.switches[r] or bench.model.switches[r][-1] >= release or debts[r] <= 0
    cfg = bench.cfg
    await bench.run(6 * cfg.t_refi_cyc + 400)
    # The recovery (about 360 cycles) holds the owed REFsb, and T_REFISB ticks on
    check_paid_then_switched(bench, at, debts, ROW["REFSB"], ROW["REFAB"], cfg.t_refi_cyc,
                             cfg.soft_level_in(0), ticks=3)
    bench.check()


@cocotb.test()
async def mode_change_in_self_refresh(dut):
    """A rank in self-refresh at the change keeps its mode until SRX, takes its owed
    refresh of the old kind, then switches."""
    bench = await started(dut, seed=67, sr_en=1, pd_en=1, pd_idle_cyc=20, sr_idle_cyc=400,
                          t_refi_cyc=300, t_refisb_cyc=100, ref_pullin=2)
    await wait_for(bench, lambda: all(bench.sr), 4000, "self-refresh")
    bench.set_cfg(refsb_mode=1)
    await bench.run(800)
    assert all(bench.sr) and bench.model.mode == [0] * bench.n, bench.model.mode
    assert not any(bench.model.switches)
    set_demand(bench, 1)
    await wait_for(bench, lambda: not any(bench.sr), 200, "SRX")
    srx = max(c for c, x, _ in bench.issued if x == ROW["SRX"])
    await bench.run(cycles(bench.cfg.t_xs) + 5 * 100 + 200)
    for r in range(bench.n):
        after = refreshes(bench, r, srx)
        assert after and after[0][1] == ROW["REFAB"], after
        switch = bench.model.switches[r]
        assert len(switch) == 1 and switch[0] > after[0][0], (switch, after)
        assert all(x == ROW["REFSB"] for _, x in after[1:]) and len(after) > 1, after
    bench.check()


async def mode_change_random(dut, seed, postpone, t_refi, t_refisb):
    """Mode changes at random times with random traffic, alerts and latency-class
    reads; the model checks every rule each cycle."""
    bench = await started(dut, seed=seed, ref_postpone=postpone, ref_pullin=4,
                          t_refi_cyc=t_refi, t_refisb_cyc=t_refisb)
    rng = bench.rng
    for _ in range(60):
        bench.demand = [rng.random() < 0.7 for _ in range(bench.n)]
        bench.lat_wait = [[int(rng.random() < 0.3) for _ in range(4)] for _ in range(bench.n)]
        if rng.random() < 0.4:
            bench.set_cfg(refsb_mode=1 - bench.cfg.refsb_mode)
        if bench.model.abo is None and rng.random() < 0.2:
            bench.alert_n = 0
        elif rng.random() < 0.5:
            bench.alert_n = 1
        await bench.run(rng.choice((1, 3, 20, 80, 250)))
    bench.alert_n = 1
    await bench.run(2000)
    bench.check()
    assert sum(len(s) for s in bench.model.switches) >= 10, bench.model.switches
    assert max(bench.model.stats.max_debt) <= postpone


# The intervals leave room for the longest alert wait of the debt bound (251 cycles)


@cocotb.test()
async def mode_change_random_postpone_one(dut):
    """Random mode changes, traffic and alerts at POSTPONE 1."""
    await mode_change_random(dut, 68, 1, 1200, 300)


@cocotb.test()
async def mode_change_random_postpone_eight(dut):
    """Random mode changes, traffic and alerts at POSTPONE 8."""
    await mode_change_random(dut, 69, 8, 600, 150)


@cocotb.test()
async def refab_postpone_under_demand(dut):
    """With traffic waiting on open rows and no latency-class read, REFab waits until
    the soft level."""
    bench = await started(dut, t_refi_cyc=100, ref_postpone=8)
    set_demand(bench, 1)
    await bench.run(100 * 40)
    bench.check()
    for r in range(bench.n):
        assert bench.model.stats.max_debt[r] == bench.cfg.soft_level, bench.model.stats.max_debt
        issued = bench.model.stats.ref_debt_at_issue[r]
        assert issued and all(d >= 1 for d in issued), issued
        assert bench.count(ROW["REFAB"], r) >= 40 - 8


@cocotb.test()
async def refsb_postpone_under_demand(dut):
    """REFsb goes at the soft level, which a recovery of six intervals takes down to one."""
    bench = await started(dut, refsb_mode=1, t_refisb_cyc=60, ref_postpone=8)
    set_demand(bench, 1)
    await bench.run(60 * 40)
    bench.check()
    level = bench.cfg.soft_level
    assert level == 1, level
    for r in range(bench.n):
        assert bench.model.stats.max_debt[r] == level, (bench.model.stats.max_debt, level)


async def soft_one_at_a_time(dut, mode, interval):
    bench = await started(dut, refsb_mode=mode, t_refi_cyc=interval, t_refisb_cyc=interval,
                          ref_postpone=8, ref_pullin=4)
    command = ROW["REFSB"] if mode else ROW["REFAB"]
    set_demand(bench, 1)
    await bench.run(interval * 30)
    level = bench.cfg.soft_level
    for r in range(bench.n):
        debts = bench.model.stats.ref_debt_at_issue[r]
        assert debts and all(d == level for d in debts), debts
        issued = [c for c, cmd, x in bench.issued if cmd == command and x == r]
        gaps = [b - a for a, b in zip(issued, issued[1:])]
        assert min(gaps) >= interval // 2, gaps
        assert len(issued) >= 30 - level, len(issued)

    # The debt left is paid once the traffic stops, and pull-in follows
    set_demand(bench, 0)
    await bench.run(interval * 8)
    bench.check()
    for r in range(bench.n):
        assert bench.model.stats.min_debt[r] == -4, bench.model.stats.min_debt
        assert bench.model.debt[r] in (-4, -3), bench.model.debt


@cocotb.test()
async def refab_no_burst_under_demand(dut):
    """Steady traffic: every REFab goes at the soft level, one per interval, none back to back."""
    await soft_one_at_a_time(dut, 0, 300)


@cocotb.test()
async def refsb_no_burst_under_demand(dut):
    """Steady traffic in REFsb mode: the same, at the REFsb soft level."""
    await soft_one_at_a_time(dut, 1, 150)


async def random_demand(dut, mode, interval, seed):
    bench = await started(dut, seed=seed, refsb_mode=mode, t_refi_cyc=interval,
                          t_refisb_cyc=interval, ref_postpone=6, ref_pullin=3)
    for _ in range(160):
        bench.demand = [bench.rng.random() < 0.6 for _ in range(bench.n)]
        await bench.run(bench.rng.randint(5, 150))
    bench.check()
    # Both postpone and pull-in were exercised
    assert max(bench.model.stats.max_debt) >= 1 and min(bench.model.stats.min_debt) <= -1


@cocotb.test()
async def refab_random_demand(dut):
    """Random traffic on and off with REFab, every rule checked each cycle."""
    await random_demand(dut, 0, 120, 7)


@cocotb.test()
async def refsb_random_demand(dut):
    """Random traffic on and off with REFsb, every rule checked each cycle."""
    await random_demand(dut, 1, 70, 8)


@cocotb.test()
async def refresh_small_postpone(dut):
    """A postpone limit at or below U keeps the urgent level at one refresh owed."""
    bench = await started(dut, refsb_mode=1, t_refisb_cyc=120, ref_postpone=3, ref_pullin=0)
    set_demand(bench, 1)
    await bench.run(120 * 20)
    bench.check()
    for r in range(bench.n):
        assert bench.model.stats.max_debt[r] == 1


# Alert back-off


@cocotb.test()
async def abo_rfm_counts(dut):
    """1, 2 and 4 RFMs per alert to every rank, ranks interleaved, under traffic."""
    bench = await started(dut, seed=3)
    set_demand(bench, 1)
    await bench.run(50)
    for rfm_count, num in ((0, 1), (1, 2), (2, 4), (3, 4)):
        bench.set_cfg(rfm_count=rfm_count)
        await bench.run(20)
        before = [bench.count(ROW["RFMAB"], r) for r in range(bench.n)]
        await alert_pulse(bench)
        after = [bench.count(ROW["RFMAB"], r) for r in range(bench.n)]
        assert [a - b for a, b in zip(after, before)] == [num] * bench.n, (before, after)
        await bench.run(30)
    bench.check()
    assert bench.model.stats.alerts == 4 and bench.model.stats.events == 4
    assert bench.model.stats.stuck_seen == 0


@cocotb.test()
async def abo_second_alert_after_recovery(dut):
    """A new low right after the gate lifts, and one while waiting for tRFM."""
    bench = await started(dut, seed=5)
    set_demand(bench, 1)
    await bench.run(40)
    await alert_pulse(bench)
    await bench.step()
    await alert_pulse(bench)

    # High after the last RFM, then low again before tRFM has passed
    bench.alert_n = 0
    await bench.step()
    await wait_for(bench, lambda: bench.model.abo is not None and bench.model.rfms_done(), 3000, "RFMs")
    bench.alert_n = 1
    await bench.run(3)
    bench.alert_n = 0
    await bench.run(3)
    assert bench.model.abo is not None and not bench.model.rfms_done(), "no new recovery"
    await wait_for(bench, lambda: bench.model.rfms_done(), 3000, "second RFMs")
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.model.abo is None, 3000, "release")
    await bench.run(20)
    bench.check()
    assert bench.model.stats.alerts == 4 and bench.model.stats.events == 4


@cocotb.test()
async def abo_alert_stuck(dut):
    """alert_n held low repeats recovery after ABO_STUCK and sets the status bit."""
    bench = await started(dut, seed=9, abo_stuck_cyc=300)
    set_demand(bench, 1)
    await bench.run(40)
    bench.alert_n = 0
    await bench.run(1200)
    rfms = bench.count(ROW["RFMAB"])
    assert rfms >= 2 * 2 * bench.n, rfms
    assert bench.prev["alert_stuck"] == 1
    assert all(bench.prev["abo_block_act"])
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.prev["abo_active"] == 0, 2000, "release")
    await bench.run(10)
    assert bench.prev["alert_stuck"] == 0
    bench.check()
    assert bench.model.stats.alerts == 1 and bench.model.stats.events == 1


@cocotb.test()
async def abo_during_refab(dut):
    """An alert while a REFab runs: no new refresh, the rank's RFM after its tRFC."""
    bench = await started(dut, seed=11, t_refi_cyc=150)
    await wait_for(bench, lambda: bench.count(ROW["REFAB"]) > 0, 2000, "a refresh")
    last_ref, ref_rank = max((c, r) for c, x, r in bench.issued if x == ROW["REFAB"])
    bench.alert_n = 0
    await bench.step()
    set_demand(bench, 1)
    await wait_for(bench, lambda: bench.model.abo is not None and all(bench.model.abo.first_rfm), 3000,
                   "first RFMs")
    first_rfm = min(c for c, x, r in bench.issued if x == ROW["RFMAB"] and r == ref_rank)
    assert first_rfm >= last_ref + cycles(bench.cfg.t_rfc)
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.model.abo is None, 3000, "release")
    await bench.run(200)
    bench.check()


@cocotb.test()
async def abo_due_refresh_before_release(dut):
    """A refresh that becomes critical during recovery goes before ACTs resume."""
    bench = await started(dut, seed=13, t_refi_cyc=200, ref_postpone=2, ref_pullin=0)
    set_demand(bench, 1)
    await bench.run(150)
    await alert_pulse(bench)
    bench.check()
    release = bench.cycle
    refs = [c for c, x, _ in bench.issued if x == ROW["REFAB"]]
    assert refs and refs[0] < release


@cocotb.test()
async def abo_skips_self_refresh_rank(dut):
    """The last rank in self-refresh takes no RFM, the others take them all."""
    bench = await started(dut, seed=15, sr_en=1, sr_idle_cyc=200, t_refi_cyc=400, ref_pullin=1)
    idle = bench.n - 1
    bench.demand = [1] * idle + [0]
    await wait_for(bench, lambda: bench.sr[idle], 3000, "self-refresh on the idle rank")
    await bench.run(10)
    await alert_pulse(bench, low_cycles=40)
    assert bench.count(ROW["RFMAB"], idle) == 0
    for r in range(idle):
        assert bench.count(ROW["RFMAB"], r) == 2
    assert bench.sr[idle]
    await bench.run(100)
    bench.check()
    assert bench.model.stats.releases == 1


@cocotb.test()
async def abo_wakes_power_down_rank(dut):
    """A rank in power-down is woken with PDX before its RFMs."""
    bench = await started(dut, seed=17, pd_en=1, pd_idle_cyc=32, t_refi_cyc=600, ref_pullin=1)
    bench.demand = [1] + [0] * (bench.n - 1)
    idle = bench.n - 1
    if bench.n == 1:
        bench.demand = [0]
    await wait_for(bench, lambda: bench.pd[idle], 3000, "power-down")
    await bench.run(5)
    await alert_pulse(bench)
    pdx = [c for c, x, r in bench.issued if x == ROW["PDX"] and r == idle]
    rfm = [c for c, x, r in bench.issued if x == ROW["RFMAB"] and r == idle]
    assert pdx and rfm and pdx[-1] < rfm[0], (pdx, rfm)
    assert len(rfm) == 2
    await bench.run(100)
    bench.check()


# Power-down and self-refresh


@cocotb.test()
async def pwr_power_down_cycle(dut):
    """Idle ranks enter power-down, leave for traffic and for a due refresh."""
    bench = await started(dut, seed=19, pd_en=1, pd_idle_cyc=48, t_refi_cyc=300, ref_pullin=1)
    await wait_for(bench, lambda: all(bench.pd), 2000, "power-down")
    # A due refresh wakes the rank and it goes back down
    await bench.run(1500)
    for r in range(bench.n):
        assert bench.count(ROW["PDX"], r) >= 2
        assert bench.count(ROW["REFAB"], r) >= 3
    set_demand(bench, 1)
    await bench.run(40)
    assert not any(bench.pd)
    await bench.run(300)
    assert not any(bench.pd)
    bench.check()


@cocotb.test()
async def pwr_power_down_pullin(dut):
    """A rank held at -PULLIN in power-down wakes for every pulled-in refresh."""
    bench = await started(dut, seed=29, pd_en=1, pd_idle_cyc=32, t_refi_cyc=200, ref_pullin=8)
    await wait_for(bench, lambda: all(bench.pd), 3000, "power-down")
    start = bench.cycle
    await bench.run(6 * 200)
    for r in range(bench.n):
        assert bench.count(ROW["REFAB"], r, since=start) >= 5, bench.issued[-10:]
        assert bench.count(ROW["PDE"], r, since=start) >= 5, bench.issued[-10:]
        assert bench.model.debt[r] in (-8, -7), bench.model.debt
    bench.check()


@cocotb.test()
async def pwr_self_refresh_cycle(dut):
    """Self-refresh after SR_IDLE with the debt paid, one refresh at once after SRX."""
    bench = await started(dut, seed=21, sr_en=1, pd_en=1, pd_idle_cyc=20, sr_idle_cyc=400,
                          t_refi_cyc=150, ref_pullin=2)
    await wait_for(bench, lambda: all(bench.sr), 4000, "self-refresh")
    at_sre = list(bench.model.debt)
    assert all(d <= 0 for d in at_sre)
    await bench.run(1000)
    assert bench.model.debt == at_sre, "debt changed in self-refresh"
    set_demand(bench, 1)
    await wait_for(bench, lambda: not any(bench.sr), 200, "SRX")
    srx = max(c for c, x, _ in bench.issued if x == ROW["SRX"])
    await bench.run(cycles(bench.cfg.t_xs) + 40)
    for r in range(bench.n):
        refs = [c for c, x, rr in bench.issued if x == ROW["REFAB"] and rr == r and c > srx]
        assert refs and refs[0] <= srx + cycles(bench.cfg.t_xs) + 30, (srx, refs)
    bench.check()


@cocotb.test()
async def pwr_alert_aborts_self_refresh_entry(dut):
    """An alert during the self-refresh entry abandons it."""
    bench = await started(dut, seed=23, sr_en=1, sr_idle_cyc=100, t_refi_cyc=2000, ref_pullin=0,
                          alert_lat=6)
    await wait_for(bench, lambda: bench.prev is not None and any(bench.prev["pwr_close"]), 2000, "SR entry")
    bench.alert_n = 0
    await bench.step()
    await bench.run(60)
    assert not any(bench.sr)
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.model.abo is None, 3000, "release")
    await wait_for(bench, lambda: all(bench.sr), 3000, "self-refresh later")
    bench.check()


@cocotb.test()
async def pwr_alert_with_sre_in_flight(dut):
    """An SRE picked before the alert is seen enters self-refresh, and that rank takes no RFM."""
    bench = await started(dut, seed=24, sr_en=1, sr_idle_cyc=100, t_refi_cyc=2000, ref_pullin=0,
                          alert_lat=6)
    last = bench.n - 1
    bench.demand = [1] * last + [0]
    await wait_for(bench, lambda: bench.prev is not None and bench.prev["pwr_req_valid"]
                   and bench.prev["pwr_req_cmd"] == ROW["SRE"], 3000, "SRE request")
    # The alert withdraws the request in the cycle it is seen and the SRE follows a
    # cycle later, as one already in the scheduler's pipeline would
    rank = bench.prev["pwr_req_rank"]
    bench.alert_n = 0
    scheduler = bench.decide
    bench.decide = lambda: None
    await bench.step()
    bench.decide = scheduler
    bench.force_row(ROW["SRE"], rank)
    await bench.step()
    await bench.run(40)
    assert bench.prev["sr_state"][last], "SRE issued but the rank is not in self-refresh"
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.model.abo is None, 3000, "release")
    assert bench.count(ROW["RFMAB"], last) == 0
    for r in range(last):
        assert bench.count(ROW["RFMAB"], r) >= 1
    bench.demand[last] = 1
    await wait_for(bench, lambda: not bench.prev["sr_state"][last], 300, "SRX on traffic")
    await bench.run(100)
    bench.check()


@cocotb.test()
async def abo_refresh_owed_at_alert(dut):
    """Refreshes owed (and one urgent) at the alert wait for the first RFMs."""
    # One interval must cover a whole recovery (four RFMs on two ranks here)
    bench = await started(dut, seed=25, t_refi_cyc=700, ref_postpone=4, ref_pullin=0)
    set_demand(bench, 1)
    bench.lat_wait = [[1] * 4 for _ in range(bench.n)]
    await wait_for(bench, lambda: min(bench.model.debt) >= 2, 3000, "refresh debt")
    # A short alert pulse, so that only the unit's own hold keeps refreshes back
    start = await alert_pulse(bench, low_cycles=2)
    bench.lat_wait = [[0] * 4 for _ in range(bench.n)]
    await bench.run(300)
    first_rfm = min(c for c, x, _ in bench.issued if x == ROW["RFMAB"] and c >= start)
    refs = [c for c, x, _ in bench.issued if x == ROW["REFAB"] and c > start]
    assert refs and refs[0] > first_rfm, (first_rfm, refs)
    bench.check()


@cocotb.test()
async def abo_new_alert_as_critical_refab_issues(dut):
    """A new alert seen in the very cycle the critical REFab of the last recovery
    issues: that REFab is the one taken first, and the rank's RFM follows."""
    bench = await started(dut, seed=57, rfm_count=0, t_refi_cyc=150, ref_postpone=2, ref_pullin=0)
    model = bench.model
    set_demand(bench, 1)
    await bench.run(100)
    hit = False
    for _ in range(40):
        bench.alert_n = 0
        await wait_for(bench, lambda: model.abo is not None and model.rfms_done()
                       and model.abo.last_issue >= 0, 3000, "RFMs")
        bench.alert_n = 1
        while model.abo is not None:
            p = bench.prev
            if p["abo_active"] and p["ref_req_valid"] and p["ref_req_cmd"] == ROW["REFAB"] \
                    and model.abo.high_since and bench.legal(ROW["REFAB"], p["ref_req_rank"]):
                bench.force_row(ROW["REFAB"], p["ref_req_rank"])
                bench.alert_n = 0
                hit = True
                break
            await bench.step()
        if hit:
            break
        await bench.run(bench.rng.randint(1, 40))
    assert hit, "no critical REFab requested during a recovery"
    await bench.step()
    await wait_for(bench, lambda: model.abo is not None and model.rfms_done(), 400, "RFM of the new alert")
    bench.alert_n = 1
    await wait_for(bench, lambda: model.abo is None, 3000, "release")
    await bench.run(200)
    bench.check()


@cocotb.test()
async def abo_drain_window(dut):
    """ABO_DRAIN sets the column window, cut short when the close would miss 180 ns. Columns
    may be driven in the alert cycle and ABO_DRAIN - 1 more, and are picked until three
    cycles before the window ends, because they are driven three cycles after their pick."""
    bench = await started(dut, seed=27, abo_drain_cyc=5)
    set_demand(bench, 1)
    await bench.run(30)
    await alert_pulse(bench)
    assert bench.model.stats.alerts == 1
    bench.set_cfg(abo_drain_cyc=500)
    await bench.run(30)
    await alert_pulse(bench)
    await bench.run(20)
    bench.check()
    cfg = bench.cfg
    cap = ABO_WINDOW_CYC - cfg.alert_lat - cycles(cfg.t_wrp) - cycles(cfg.t_rp) - 5
    assert bench.model.stats.drains == [5 - 3, cap - 3], (bench.model.stats.drains, cap)
    assert bench.model.stats.drives == [5 - 1, cap - 1], (bench.model.stats.drives, cap)


@cocotb.test()
async def abo_drain_short(dut):
    """A window of three cycles or less picks no column after the alert, and neither does a
    T_WRP so long that the close alone fills the window. Such windows still end exactly,
    and with no window only the column already in the slot register goes in the alert cycle."""
    bench = await started(dut, seed=28, abo_drain_cyc=1)
    set_demand(bench, 1)
    for drain, t_wrp in ((1, 90), (3, 90), (4, 90), (500, 440), (0, 90), (2, 90)):
        bench.set_cfg(abo_drain_cyc=drain, t_wrp=t_wrp)
        await bench.run(30)
        await alert_pulse(bench)
    await bench.run(20)
    bench.check()
    assert bench.model.stats.drains == [0, 0, 1, 0, 0, 0], bench.model.stats.drains
    assert bench.model.stats.drives == [0, 2, 3, 0, 0, 1], bench.model.stats.drives


@cocotb.test()
async def abo_drain_sweep(dut):
    """Over ABO_DRAIN, ALERT_LAT and the timing set, no column is driven after
    a + min(ABO_DRAIN, cap) - 1, where the cap is
    72 - ALERT_LAT - ceil(T_WRP / 8) - ceil(T_RP / 8) - 5, and with ABO_DRAIN 0 none after the
    alert cycle. Columns are picked in the alert cycle and min(ABO_DRAIN, cap) - 4 more."""
    bench = await started(dut, seed=29, abo_drain_cyc=0)
    set_demand(bench, 1)
    picks = []
    drives = []
    settings = [(drain, 2, 90, 116) for drain in (0, 1, 2, 3, 5, 8, 16, 30, 38, 39, 60, 0xFFFF)]
    settings += [(0xFFFF, 2, 96, 120), (39, 2, 96, 120), (0xFFFF, 15, 96, 120), (8, 15, 8, 8),
                 (0xFFFF, 0, 8, 8)]
    for drain, alert_lat, t_wrp, t_rp in settings:
        bench.set_cfg(abo_drain_cyc=drain, alert_lat=alert_lat, t_wrp=t_wrp, t_rp=t_rp)
        await bench.run(20)
        cap = ABO_WINDOW_CYC - alert_lat - cycles(t_wrp) - cycles(t_rp) - 5
        picks.append(max(min(drain, cap) - 3, 0))
        drives.append(max(min(drain, cap) - 1, 0))
        await alert_pulse(bench)
    await bench.run(20)
    bench.check()
    assert bench.model.stats.drains == picks, (bench.model.stats.drains, picks)
    assert bench.model.stats.drives == drives, (bench.model.stats.drives, drives)


# REFsb catch-up after an alert


async def refsb_alert_at_urgent(dut, seed, lat_rank=None):
    """REFsb mode with traffic waiting: hold the debt at the urgent level, then alert.
    With `lat_rank`, latency-class reads wait on every bank index of that rank from
    the alert on."""
    bench = await started(dut, seed=seed, refsb_mode=1, rfm_count=1, t_refisb_cyc=200,
                          ref_postpone=8, ref_pullin=0)
    set_demand(bench, 1)
    # Latency-class reads on every rank hold the soft REFsb back
    bench.lat_wait = [[1] * 4 for _ in range(bench.n)]
    level = bench.cfg.urgent_level
    await wait_for(bench, lambda: min(bench.model.debt) >= level, 200 * (level + 2), "urgent debt")
    bench.lat_wait = [[0] * 4 for _ in range(bench.n)]
    if lat_rank is not None:
        bench.lat_wait[lat_rank] = [1] * 4
    await alert_pulse(bench)
    return bench


@cocotb.test()
async def refsb_catch_up_after_alert(dut):
    """In REFsb mode ACTs resume after the RFMs with REFsb still owed, and those are paid
    as catch-up without a rank claim, within the postpone limit."""
    bench = await refsb_alert_at_urgent(dut, 31)
    release = bench.cycle
    owed = list(bench.model.debt)
    assert max(owed) >= 1, f"no REFsb owed at the release, debt {owed}"
    await wait_for(bench, lambda: not any(bench.model.catching(r) for r in range(bench.n)),
                   200 * 20, "catch-up done")
    for r in range(bench.n):
        assert bench.count(ROW["REFSB"], r, since=release) >= owed[r], (owed, bench.issued[-12:])
        assert bench.model.stats.max_debt[r] <= bench.cfg.ref_postpone
    await bench.run(600)
    bench.check()


@cocotb.test()
async def refsb_catch_up_urgent_does_not_wait(dut):
    """A catch-up REFsb at the urgent level goes while latency-class reads hold every
    bank index of its rank."""
    held = 0
    bench = await refsb_alert_at_urgent(dut, 33, lat_rank=held)
    model = bench.model
    assert model.catching(held), f"rank {held} owes no catch-up, debt {model.debt}"
    assert model.debt[held] >= bench.cfg.urgent_level, model.debt
    start = bench.cycle
    await wait_for(bench, lambda: bench.count(ROW["REFSB"], held, since=start) >= 1,
                   cycles(bench.cfg.t_rp) + 40, "the urgent catch-up REFsb")
    assert model.stats.ref_debt_at_issue[held][-1] >= bench.cfg.urgent_level
    bench.lat_wait[held] = [0] * 4
    await wait_for(bench, lambda: not any(model.catching(r) for r in range(bench.n)),
                   200 * 20, "catch-up done")
    await bench.run(300)
    bench.check()


async def below_urgent_catch_up(dut, seed, rank):
    """An alert at the urgent level with latency-class reads on every index of `rank`;
    returns once the rank's urgent catch-up is paid and it owes REFsb below it."""
    bench = await refsb_alert_at_urgent(dut, seed, lat_rank=rank)
    model = bench.model
    level = bench.cfg.urgent_level
    await wait_for(bench, lambda: model.debt[rank] < level, 400, "catch-up below the urgent level")
    assert model.catching(rank), f"rank {rank} owes no catch-up, debt {model.debt}"
    return bench


@cocotb.test()
async def refsb_catch_up_holds_once(dut):
    """After a recovery a catch-up REFsb below the urgent level waits for the reads that
    held its indices when it was wanted. Once the holder of one index has gone, the
    REFsb takes that index, although the next read has taken the bank at once."""
    rank = 0
    bench = await below_urgent_catch_up(dut, 35, rank)
    model = bench.model
    level = bench.cfg.urgent_level
    # A tick may take the debt back to the urgent level, where the REFsb goes
    # without waiting, so we try again below it
    for _ in range(4):
        await wait_for(bench, lambda: model.debt[rank] < level, 400, "debt below urgent")
        start = bench.cycle
        while bench.cycle - start < 40 and model.debt[rank] < level:
            assert bench.count(ROW["REFSB"], rank, since=start + 1) == 0, bench.issued[-6:]
            await bench.step()
        if model.debt[rank] < level:
            break
    assert model.debt[rank] < level and model.catching(rank), model.debt
    # The highest index left goes first only if its holder has gone, because the
    # unit would otherwise take the lowest. With one index left, the debt at the
    # issue tells instead.
    left = model.sb_left(rank)
    index = left[-1]
    bench.lat_left[rank] |= 1 << index
    cleared = bench.cycle
    await wait_for(bench, lambda: bench.count(ROW["REFSB"], rank, since=cleared) >= 1,
                   200, "the released REFsb")
    issued = [(c, b) for c, r, b in bench.refsb_banks if r == rank and c >= cleared]
    assert issued[0][1] == index, (issued, index)
    assert issued[0][0] - cleared <= cycles(bench.cfg.t_rp) + 20, issued
    assert len(left) > 1 or model.stats.ref_debt_at_issue[rank][-1] < level, \
        (left, model.stats.ref_debt_at_issue[rank])
    # The next catch-up REFsb is a new refresh and waits again
    after = bench.cycle
    await bench.run(40)
    if model.catching(rank) and model.debt[rank] < bench.cfg.urgent_level:
        assert bench.count(ROW["REFSB"], rank, since=after + 1) == 0, bench.issued[-6:]
    bench.lat_wait[rank] = [0] * 4
    await wait_for(bench, lambda: not any(model.catching(r) for r in range(bench.n)),
                   200 * 20, "catch-up done")
    await bench.run(300)
    bench.check()


@cocotb.test()
async def refsb_soft_takes_free_index_first(dut):
    """A latency-class read that stays on one bank index: the soft REFsb take the other
    indices of each set first, and the held index goes only at the urgent level."""
    bench = await started(dut, seed=41, refsb_mode=1, t_refisb_cyc=120, ref_postpone=8,
                          ref_pullin=0)
    set_demand(bench, 1)
    held, index = 0, 2
    bench.lat_wait[held][index] = 1
    await bench.run(120 * 40)
    bench.check()
    cfg = bench.cfg
    model = bench.model
    banks = [b for _, r, b in bench.refsb_banks if r == held]
    debts = model.stats.ref_debt_at_issue[held]
    assert len(banks) == len(debts) and len(banks) >= 30, (len(banks), len(debts))
    for b, d in zip(banks, debts):
        if b == index:
            assert d >= cfg.urgent_level, (banks, debts)
        else:
            assert d < cfg.urgent_level, (banks, debts)
    # Each set of four takes the held index last
    for k in range(0, len(banks) - 3, 4):
        assert sorted(banks[k:k + 4]) == [0, 1, 2, 3] and banks[k + 3] == index, banks
    assert max(model.stats.max_debt) <= cfg.ref_postpone


@cocotb.test()
async def refab_pullin_holds_once(dut):
    """REFab mode, no traffic: a pulled-in REFab waits until every latency-class read
    that held a bank of the rank when it was wanted has gone, even though new reads
    take those banks at once and another read holds a further bank from after the
    claim. With the reads staying, the next REFab waits for the urgent level."""
    bench = await started(dut, seed=43, t_refi_cyc=300, ref_postpone=8, ref_pullin=2)
    cfg = bench.cfg
    model = bench.model
    rank = 0
    bench.lat_wait[rank] = [1] * 4
    # A REFab wanted before the reads came does not wait for them
    await bench.run(60)
    start = bench.cycle
    await bench.run(10)
    bench.lat_extra[rank] = 1 << (4 * 3 + 1)
    await bench.run(40)
    for index in range(3):
        assert bench.count(ROW["REFAB"], rank, since=start) == 0, bench.issued[-6:]
        if index == 0:
            bench.lat_wait[rank][index] = 0
            await bench.step()
            bench.lat_wait[rank][index] = 1
        else:
            bench.lat_left[rank] |= 1 << index
            await bench.step()
        await bench.run(20)
    assert bench.count(ROW["REFAB"], rank, since=start) == 0, bench.issued[-6:]
    bench.lat_left[rank] |= 1 << 3
    cleared = bench.cycle
    await wait_for(bench, lambda: bench.count(ROW["REFAB"], rank, since=cleared) >= 1,
                   cycles(cfg.t_rp) + 30, "the released REFab")
    assert model.stats.ref_debt_at_issue[rank][-1] < cfg.urgent_level
    await bench.run(300 * (cfg.urgent_level + cfg.ref_pullin + 2))
    debts = model.stats.ref_debt_at_issue[rank]
    assert len(debts) >= 2 and debts[-1] >= cfg.urgent_level, debts
    bench.lat_wait[rank] = [0] * 4
    bench.lat_extra[rank] = 0
    await bench.run(300)
    bench.check()


@cocotb.test()
async def srx_refresh_does_not_wait(dut):
    """The refresh owed at SRX goes at once although latency-class reads hold every
    bank index of the rank."""
    bench = await started(dut, seed=45, sr_en=1, pd_en=1, pd_idle_cyc=20, sr_idle_cyc=400,
                          t_refi_cyc=150, ref_pullin=2)
    await wait_for(bench, lambda: all(bench.sr), 4000, "self-refresh")
    set_demand(bench, 1)
    bench.lat_wait = [[1] * 4 for _ in range(bench.n)]
    await wait_for(bench, lambda: not any(bench.sr), 200, "SRX")
    srx = max(c for c, x, _ in bench.issued if x == ROW["SRX"])
    await bench.run(cycles(bench.cfg.t_xs) + 40)
    for r in range(bench.n):
        refs = [c for c, x, rr in bench.issued if x == ROW["REFAB"] and rr == r and c > srx]
        assert refs and refs[0] <= srx + cycles(bench.cfg.t_xs) + 30, (srx, refs)
    bench.check()


@cocotb.test()
async def mode_change_waits_for_holders(dut):
    """The refreshes owed at a change of REFSB_MODE go whatever waits, but below the urgent
    level each waits for the latency-class reads queued before it was wanted (the model
    checks the hold), and closes only its bank index. Once the reads leave the rank pays
    its debt and switches."""
    bench = await started(dut, seed=47, refsb_mode=1)
    cfg = bench.cfg
    model = bench.model
    set_demand(bench, 1)
    await wait_for(bench, lambda: min(model.debt) >= 2, 20 * cfg.t_refisb_cyc, "owed refreshes")
    bench.lat_wait = [[1] * 4 for _ in range(bench.n)]
    await bench.run(4)
    at = bench.cycle
    debts = list(model.debt)
    bench.set_cfg(refsb_mode=0)
    await bench.run(60)
    held = [c for r in range(bench.n) for c, _ in refreshes(bench, r, at)
            if model.debt[r] < cfg.urgent_level_in(1)]
    bench.lat_wait = [[0] * 4 for _ in range(bench.n)]
    bound = 4 * bench.n * (cycles(cfg.t_rfcsb) + cycles(cfg.t_rp) + 10) + 60
    await wait_for(bench, lambda: all(model.switches[r] for r in range(bench.n)), bound, "switch")
    for r in range(bench.n):
        paid = [x for c, x in refreshes(bench, r, at) if c < model.switches[r][-1]]
        assert len(paid) >= debts[r] and all(x == ROW["REFSB"] for x in paid), (debts, paid)
    assert not held, f"refreshes below the urgent level while every index was held: {held}"
    await bench.run(600)
    bench.check()


@cocotb.test()
async def mode_change_in_recovery_catch_up(dut):
    """REFsb to REFab written inside a recovery: after the RFMs the REFsb owed in the old
    mode are catch-up REFsb, without a claim, and the one of a bank index that a
    latency-class read holds waits for it. The ranks switch once the debt is paid."""
    bench = await started(dut, seed=48, refsb_mode=1)
    cfg = bench.cfg
    model = bench.model
    set_demand(bench, 1)
    await wait_for(bench, lambda: min(model.debt) >= 2, 20 * cfg.t_refisb_cyc, "owed refreshes")
    bench.alert_n = 0
    await bench.run(30)
    at = bench.cycle
    bench.set_cfg(refsb_mode=0)
    await wait_for(bench, lambda: model.abo is not None and model.rfms_done(), 3000, "RFMs")
    bench.lat_wait = [[0, 0, 0, 1] for _ in range(bench.n)]
    bench.alert_n = 1
    await wait_for(bench, lambda: model.abo is None, 3000, "release")
    claimed = []
    for _ in range(300):
        out = await bench.step()
        claimed += [(bench.cycle, r) for r in range(bench.n)
                    if out["ref_close"][r] and out["ref_req_cmd"] == ROW["REFSB"]
                    and model.debt[r] < cfg.urgent_level_in(1)]
    bench.lat_wait = [[0] * 4 for _ in range(bench.n)]
    await wait_for(bench, lambda: all(model.switches[r] and model.switches[r][-1] >= at
                                      for r in range(bench.n)), 6 * cfg.t_refi_cyc, "switch")
    await bench.run(200)
    bench.check()
    assert not claimed, f"owed REFsb below the urgent level claimed their rank: {claimed[:4]}"


@cocotb.test()
async def mode_change_in_recovery_refab_hold(dut):
    """REFab to REFsb written inside a recovery with three REFab owed: after the RFMs each
    owed REFab below the urgent level waits for the latency-class reads noted when it was
    first wanted, so none goes while they stay. Once they leave the rank pays its debt
    and switches."""
    bench = await started(dut, seed=49)
    cfg = bench.cfg
    model = bench.model
    set_demand(bench, 1)
    await wait_for(bench, lambda: min(model.debt) >= 3, 5 * cfg.t_refi_cyc, "owed refreshes")
    bench.alert_n = 0
    await bench.run(30)
    at = bench.cycle
    bench.set_cfg(refsb_mode=1)
    await wait_for(bench, lambda: model.abo is not None and model.rfms_done(), 3000, "RFMs")
    bench.lat_wait = [[1] * 4 for _ in range(bench.n)]
    bench.alert_n = 1
    await wait_for(bench, lambda: model.abo is None, 3000, "release")
    release = bench.cycle
    assert max(model.debt) + 1 < cfg.urgent_level_in(0), model.debt
    await bench.run(300)
    held = [c for r in range(bench.n) for c, _ in refreshes(bench, r, release)]
    bench.lat_wait = [[0] * 4 for _ in range(bench.n)]
    await wait_for(bench, lambda: all(model.switches[r] and model.switches[r][-1] >= at
                                      for r in range(bench.n)), 4 * cfg.t_refi_cyc, "switch")
    await bench.run(200)
    bench.check()
    assert not held, f"owed REFab below the urgent level while every bank was held: {held}"


@cocotb.test()
async def refsb_random_alerts_and_lat_reads(dut):
    """Random traffic, alerts and latency-class reads in REFsb mode, every rule checked.
    Alerts come only once the previous catch-up is paid, the condition of the debt bound."""
    bench = await started(dut, seed=37, refsb_mode=1, rfm_count=1, t_refisb_cyc=200,
                          ref_postpone=8, ref_pullin=2)
    rng = bench.rng
    bench.lat_churn = 0.02
    for _ in range(45):
        bench.demand = [rng.random() < 0.8 for _ in range(bench.n)]
        bench.lat_wait = [[int(rng.random() < 0.3) for _ in range(4)] for _ in range(bench.n)]
        bench.lat_extra = [rng.getrandbits(32) & rng.getrandbits(32) & rng.getrandbits(32)
                           for _ in range(bench.n)]
        catching = any(bench.model.catching(r) for r in range(bench.n))
        if rng.random() < 0.4 and not catching:
            await alert_pulse(bench)
        await bench.run(rng.randint(20, 300))
    bench.check()
    assert bench.model.stats.alerts >= 3


async def alerts_any_time(dut, mode, seed):
    """Alerts at random times with no regard to recovery or catch-up, random traffic and
    latency-class reads; the model flags any debt above the postpone limit."""
    bench = await started(dut, seed=seed, refsb_mode=mode, t_refi_cyc=780, t_refisb_cyc=195,
                          ref_postpone=8, ref_pullin=2)
    rng = bench.rng
    bench.lat_churn = 0.02
    for _ in range(60):
        bench.demand = [rng.random() < 0.8 for _ in range(bench.n)]
        bench.lat_wait = [[int(rng.random() < 0.3) for _ in range(4)] for _ in range(bench.n)]
        bench.lat_extra = [rng.getrandbits(32) & rng.getrandbits(32) & rng.getrandbits(32)
                           for _ in range(bench.n)]
        if bench.model.abo is None and bench.alert_n and rng.random() < 0.3:
            bench.set_cfg(rfm_count=rng.randrange(4))
        bench.alert_n = int(rng.random() < 0.5)
        await bench.run(rng.choice((1, 2, 5, 30, 150, 400)))
    bench.alert_n = 1
    await bench.run(3000)
    bench.check()
    assert bench.model.stats.alerts >= 5, bench.model.stats.alerts
    assert max(bench.model.stats.max_debt) <= bench.cfg.ref_postpone


@cocotb.test()
async def refsb_alerts_any_time(dut):
    """REFsb mode: the debt stays within the postpone limit whatever the alert spacing."""
    await alerts_any_time(dut, 1, 39)


@cocotb.test()
async def refab_alerts_any_time(dut):
    """REFab mode: the debt stays within the postpone limit whatever the alert spacing."""
    await alerts_any_time(dut, 0, 40)


async def alerts_back_to_back(dut, mode, seed, offset):
    """A new alert as soon as each recovery's RFMs are out, `offset` cycles after the
    last RFM's tRFM ends (negative: while it still runs), for many intervals."""
    bench = await started(dut, seed=seed, refsb_mode=mode, rfm_count=0, t_refi_cyc=780,
                          t_refisb_cyc=195, ref_postpone=8, ref_pullin=0)
    set_demand(bench, 1)
    await bench.run(200)
    model = bench.model
    start = bench.cycle
    while bench.cycle - start < 40 * bench.cfg.interval:
        bench.alert_n = 0
        await wait_for(bench, lambda: model.abo is not None and model.rfms_done()
                       and model.abo.last_issue >= 0, 3000, "RFMs")
        bench.alert_n = 1
        await bench.step()
        end = max(model.abo.rfm_end, bench.cycle + 1) if model.abo is not None else bench.cycle
        while bench.cycle < end + offset:
            await bench.step()
    bench.alert_n = 1
    await bench.run(3000)
    bench.check()
    assert model.stats.alerts >= 20, model.stats.alerts
    refs = bench.count(ROW["REFAB"], since=start) + bench.count(ROW["REFSB"], since=start)
    assert refs > 0, "no refresh between back-to-back alerts"
    assert max(model.stats.max_debt) <= bench.cfg.ref_postpone


@cocotb.test()
async def refsb_alerts_back_to_back(dut):
    """REFsb mode, each new alert while the last RFM still runs."""
    await alerts_back_to_back(dut, 1, 44, -3)


@cocotb.test()
async def refsb_alerts_at_rfm_end(dut):
    """REFsb mode, each new alert in the cycle the last RFM's tRFM ends."""
    await alerts_back_to_back(dut, 1, 45, 0)


@cocotb.test()
async def refab_alerts_at_rfm_end(dut):
    """REFab mode, each new alert just after the last RFM's tRFM ends."""
    await alerts_back_to_back(dut, 0, 46, 1)


async def alert_during_last_rfm(dut, seed, mode, rfm_count, offset=None, alert_lat=2):
    """A second alert while the last RFMs of the first recovery may still run. With
    `offset` it is seen that many cycles after the earliest of those RFMs ends, otherwise
    three cycles after alert_n went high. A rank whose last RFMab had not ended when the
    device drove ALERT_n, ALERT_LAT cycles before, counts it as its first RFM and gets
    RFM_COUNT - 1 more."""
    bench = await started(dut, seed=seed, refsb_mode=mode, rfm_count=rfm_count, alert_lat=alert_lat)
    model = bench.model
    set_demand(bench, 1)
    await bench.run(40)
    bench.alert_n = 0
    await wait_for(bench, lambda: model.abo is not None and model.rfms_done(), 3000, "RFMs")
    bench.alert_n = 1
    await bench.step()
    ends = [model.rfm_at[r][1] for r in range(bench.n)]
    seen = bench.cycle + 2 if offset is None else min(ends) + offset
    assert seen >= bench.cycle + 2, (seen, bench.cycle)
    while bench.cycle < seen:
        await bench.step()
    running = [end > seen - alert_lat for end in ends]
    bench.alert_n = 0
    await bench.step()
    await wait_for(bench, lambda: model.rfms_done(), 3000, "RFMs of the second alert")
    await bench.run(4)
    bench.alert_n = 1
    await wait_for(bench, lambda: model.abo is None, 3000, "release")
    release = bench.cycle
    await bench.run(200)
    bench.check()
    assert model.stats.alerts == 2, model.stats.alerts
    num = bench.cfg.rfm_num
    for r in range(bench.n):
        issued = bench.count(ROW["RFMAB"], r, since=seen)
        assert issued == num - running[r], (r, issued, running, ends, seen)
        if running[r]:
            assert release > ends[r], (release, ends)
    dut._log.info("alert at cycle %d, RFMs ending at %s, running %s", seen, ends, running)


@cocotb.test()
async def refab_alert_during_last_rfm(dut):
    """REFab mode, two RFMs per alert: a rank with its last RFM running gets one more."""
    await alert_during_last_rfm(dut, 51, 0, 1)


@cocotb.test()
async def refsb_alert_during_last_rfm(dut):
    """REFsb mode, four RFMs per alert: a rank with its last RFM running gets three more."""
    await alert_during_last_rfm(dut, 52, 1, 2)


@cocotb.test()
async def abo_running_rfm_is_whole_recovery(dut):
    """One RFM per alert: the running RFMs are the whole recovery, and ACTs wait for them."""
    await alert_during_last_rfm(dut, 53, 0, 0)


@cocotb.test()
async def abo_alert_as_rfm_ends(dut):
    """An alert seen in the cycle the earliest last RFM's tRFM ends was driven while it ran,
    so that RFM counts."""
    await alert_during_last_rfm(dut, 54, 0, 1, 0)


@cocotb.test()
async def abo_alert_last_cycle_rfm_counts(dut):
    """An alert seen ALERT_LAT - 1 cycles after the earliest last RFM's tRFM ends, the last
    cycle in which that RFM still counts."""
    await alert_during_last_rfm(dut, 55, 0, 1, 1)


@cocotb.test()
async def abo_alert_last_cycle_rfm_counts_lat_6(dut):
    """The same at ALERT_LAT 6 in REFsb mode."""
    await alert_during_last_rfm(dut, 56, 1, 1, 5, alert_lat=6)


@cocotb.test()
async def abo_alert_first_cycle_rfm_done(dut):
    """An alert seen ALERT_LAT cycles after the earliest last RFM's tRFM ends was driven
    after it, so that rank gets every RFM again."""
    await alert_during_last_rfm(dut, 57, 0, 1, 2)


@cocotb.test()
async def abo_alert_first_cycle_rfm_done_lat_6(dut):
    """The same at ALERT_LAT 6 in REFsb mode."""
    await alert_during_last_rfm(dut, 58, 1, 1, 6, alert_lat=6)


@cocotb.test()
async def abo_alert_counts_two_rfms(dut):
    """At ALERT_LAT 6 and four RFMs per alert, a new alert seen one cycle after alert_n went
    high again following the last RFM of a recovery still counts a rank's RFM before its last,
    which ended as the last one was issued. That rank gets two more RFMs, and every rank gets
    four less its counted RFMs."""
    bench = Bench(dut, Cfg(rfm_count=2, alert_lat=6), seed=59, max_delay=0)
    await bench.start()
    model = bench.model
    set_demand(bench, 1)
    await bench.run(40)
    bench.alert_n = 0
    await wait_for(bench, lambda: model.abo is not None and model.rfms_done(), 3000, "RFMs")
    bench.alert_n = 1
    await bench.step()
    seen = bench.cycle
    counted = [len(bench.counted_rfms(r, seen)) for r in range(bench.n)]
    assert max(counted) == 2, counted
    bench.alert_n = 0
    await bench.step()
    await wait_for(bench, lambda: model.rfms_done(), 3000, "RFMs of the second alert")
    await bench.run(4)
    bench.alert_n = 1
    await wait_for(bench, lambda: model.abo is None, 3000, "release")
    await bench.run(200)
    bench.check()
    assert model.stats.alerts == 2, model.stats.alerts
    for r in range(bench.n):
        issued = bench.count(ROW["RFMAB"], r, since=seen)
        assert issued == 4 - counted[r], (r, issued, counted, seen)


@cocotb.test()
async def abo_alert_counts_rfm_overlapped_by_next(dut):
    """The scheduler times tRFM in tCK, so a rank's last RFM of a recovery can issue in the
    last cycle of the tRFM before, at a later phase. At ALERT_LAT 8 a new alert seen one
    cycle after alert_n went high again still counts that earlier RFM as well, and the rank
    gets two more RFMs of four."""
    bench = Bench(dut, Cfg(rfm_count=2, alert_lat=8, t_rfm=1123), seed=60, max_delay=0)
    await bench.start()
    model = bench.model
    set_demand(bench, 1)
    await bench.run(40)
    bench.alert_n = 0

    # Rank 0's last RFM in the cycle in which its third one's tRFM ends
    def last_rfm_due():
        return (model.abo is not None and model.abo.rfm_done[0] == 3
                and bench.cycle == bench.busy_until[0] - 1)
    await wait_for(bench, last_rfm_due, 3000, "rank 0's last RFM")
    end = bench.rfms[0][-1][2]
    assert end % 8, f"rank 0's third RFM ends at tCK {end}, on a cycle boundary"
    bench.force_row(ROW["RFMAB"], 0, 0, end % 8)
    await bench.step()
    await wait_for(bench, lambda: model.rfms_done(), 3000, "RFMs")
    bench.alert_n = 1
    await bench.step()
    seen = bench.cycle
    counted = [len(bench.counted_rfms(r, seen)) for r in range(bench.n)]
    assert counted[0] == 2, counted
    bench.alert_n = 0
    await bench.step()
    await wait_for(bench, lambda: model.rfms_done(), 3000, "RFMs of the second alert")
    await bench.run(4)
    bench.alert_n = 1
    await wait_for(bench, lambda: model.abo is None, 3000, "release")
    await bench.run(200)
    bench.check()
    for r in range(bench.n):
        issued = bench.count(ROW["RFMAB"], r, since=seen)
        assert issued == 4 - counted[r], (r, issued, counted, seen)


async def alert_stuck_long(dut, mode, seed):
    bench = await started(dut, seed=seed, refsb_mode=mode, abo_stuck_cyc=300, t_refi_cyc=780,
                          t_refisb_cyc=195, ref_postpone=8, ref_pullin=0)
    set_demand(bench, 1)
    await bench.run(300)
    bench.alert_n = 0
    await bench.run(30 * bench.cfg.interval)
    assert bench.prev["alert_stuck"] == 1
    bench.alert_n = 1
    await wait_for(bench, lambda: bench.prev["abo_active"] == 0, 3000, "release")
    await bench.run(500)
    bench.check()
    assert max(bench.model.stats.max_debt) <= bench.cfg.ref_postpone


@cocotb.test()
async def refsb_alert_stuck_long(dut):
    """REFsb mode, alert_n held low for many intervals: repeats keep the debt in bound."""
    await alert_stuck_long(dut, 1, 47)


@cocotb.test()
async def refab_alert_stuck_long(dut):
    """REFab mode, alert_n held low for many intervals: repeats keep the debt in bound."""
    await alert_stuck_long(dut, 0, 48)


# Timing commit


def commit_cycles(cfg, t_ras=52):
    """The specification's commit bound in clk cycles for this timing set."""
    return -(-(t_ras + cfg.t_wrp + cfg.t_rp + cfg.t_rfc) // 8) + 64


async def commit_over_urgent_refresh(dut, mode, seed):
    interval = 200
    bench = await started(dut, seed=seed, refsb_mode=mode, t_refi_cyc=interval,
                          t_refisb_cyc=interval, ref_postpone=8)
    set_demand(bench, 1)
    bench.lat_wait = [[1] * 4 for _ in range(bench.n)]
    level = bench.cfg.urgent_level
    await wait_for(bench, lambda: bench.model.debt[0] >= level, interval * 12, "urgent level")
    bench.lat_wait = [[0] * 4 for _ in range(bench.n)]
    bench.commit_hold = 1
    start = bench.cycle
    await bench.run(commit_cycles(bench.cfg))
    # Only a refresh picked before the hold may still issue, in its first cycles
    late = [c for c, x, r in bench.issued if c >= start + 4 and x in (ROW["REFAB"], ROW["REFSB"])]
    assert not late, late
    bench.commit_hold = 0
    release = bench.cycle
    await wait_for(bench, lambda: bench.count(ROW["REFAB"], 0, since=release)
                   + bench.count(ROW["REFSB"], 0, since=release) > 0, 40, "refresh after the commit")
    await bench.run(interval * 3)
    bench.check()
    assert max(bench.model.stats.max_debt) <= bench.cfg.ref_postpone, bench.model.stats.max_debt


@cocotb.test()
async def commit_holds_urgent_refab(dut):
    """No REFab starts while a commit holds, and one urgent at the start goes right after."""
    await commit_over_urgent_refresh(dut, 0, 41)


@cocotb.test()
async def commit_holds_urgent_refsb(dut):
    """No REFsb starts while a commit holds, and one urgent at the start goes right after."""
    await commit_over_urgent_refresh(dut, 1, 42)


@cocotb.test()
async def commit_holds_power_entry(dut):
    """Idle ranks do not enter power-down during a commit and do once it ends."""
    bench = await started(dut, seed=43, pd_en=1, pd_idle_cyc=32, t_refi_cyc=600, ref_pullin=1)
    await wait_for(bench, lambda: all(bench.model.debt[r] <= -1 for r in range(bench.n)), 3000,
                   "pull-in")
    set_demand(bench, 1)
    await bench.run(20)
    set_demand(bench, 0)
    bench.commit_hold = 1
    start = bench.cycle
    await bench.run(commit_cycles(bench.cfg))
    assert bench.count(ROW["PDE"], since=start) == 0, bench.issued[-6:]
    assert not any(bench.pd)
    bench.commit_hold = 0
    await wait_for(bench, lambda: all(bench.pd), 200, "power-down after the commit")
    bench.check()


@cocotb.test()
async def commit_holds_power_down(dut):
    """Closed ranks in power-down stay there through a commit, traffic or not, and leave for
    the traffic after it."""
    bench = await started(dut, seed=45, pd_en=1, pd_idle_cyc=32, t_refi_cyc=600, ref_pullin=1)
    await wait_for(bench, lambda: all(bench.pd), 3000, "power-down")
    assert all(bench.closed)
    bench.commit_hold = 1
    start = bench.cycle
    await bench.run(10)
    set_demand(bench, 1)
    await bench.run(commit_cycles(bench.cfg))
    assert bench.count(ROW["PDX"], since=start) == 0, bench.issued[-6:]
    assert all(bench.pd)
    bench.commit_hold = 0
    await wait_for(bench, lambda: not any(bench.pd), 200, "PDX after the commit")
    bench.check()


@cocotb.test()
async def commit_holds_self_refresh(dut):
    """Ranks in self-refresh stay there through a commit, traffic or not, and leave after it."""
    bench = await started(dut, seed=44, sr_en=1, pd_en=1, pd_idle_cyc=20, sr_idle_cyc=300,
                          t_refi_cyc=400, ref_pullin=1)
    await wait_for(bench, lambda: all(bench.sr), 4000, "self-refresh")
    at_sre = list(bench.model.debt)
    bench.commit_hold = 1
    start = bench.cycle
    await bench.run(20)
    set_demand(bench, 1)
    await bench.run(commit_cycles(bench.cfg))
    assert bench.count(ROW["SRX"], since=start) == 0, bench.issued[-6:]
    assert all(bench.sr) and bench.model.debt == at_sre
    bench.commit_hold = 0
    await wait_for(bench, lambda: not any(bench.sr), 200, "SRX after the commit")
    srx = max(c for c, x, _ in bench.issued if x == ROW["SRX"])
    await bench.run(cycles(bench.cfg.t_xs) + 40)
    for r in range(bench.n):
        refs = [c for c, x, rr in bench.issued if x == ROW["REFAB"] and rr == r and c > srx]
        assert refs, f"no refresh after SRX on rank {r}"
    bench.check()


# Timing-safe windows

SAFE_ENTERING, SAFE_ON = 1, 2


async def safe_run(bench, cycles):
    """Enter the mode, start a frame and run; returns the cycle of tau 0 and the CONFIG_ERR
    pulses. The model does not follow the windows, which own the refresh request in the mode."""
    bench.model.step = lambda *args: None
    bench.safe_state = SAFE_ENTERING
    await bench.run(5)
    bench.safe_state = SAFE_ON
    bench.safe_start = 1
    start = bench.cycle
    await bench.step()
    bench.safe_start = 0
    errors = 0
    for _ in range(cycles):
        out = await bench.step()
        errors += out["window_err"]
    return start, errors


async def safe_leave(bench):
    bench.safe_state = 0
    await wait_for(bench, lambda: not bench.prev["window_open"], 1000, "the last window to close")
    await bench.run(10)


def refreshes_since(bench, start):
    return [(c - start, x, r) for c, x, r in bench.issued
            if c > start and x in (ROW["REFAB"], ROW["RFMAB"])]


@cocotb.test()
async def safe_windows(dut):
    """Each REF window issues one REFab per rank, lower rank first, and each RFM window
    RFM_COUNT RFMab per rank with the ranks interleaved, all from W + LEAD to W + LENGTH.
    No other refresh goes and no CONFIG_ERR is raised. The second frame opens its first REF
    window two cycles after the frame start."""
    bench = await started(dut, seed=70, rfm_count=1, t_refi_cyc=600, cadence_cyc=1200, safe_lead=40,
                          ref_offset=40, ref_len=128, rfm_offset=180, rfm_len=360)
    await bench.run(50)
    cfg = bench.cfg
    for offset in (40, 2):
        bench.set_cfg(ref_offset=offset)
        await bench.run(2)
        start, errors = await safe_run(bench, 1220)
        ranks = list(range(bench.n))
        windows = [(offset + n * cfg.t_refi_cyc, cfg.ref_len, ROW["REFAB"], ranks) for n in range(2)]
        windows.append((cfg.rfm_offset, cfg.rfm_len, ROW["RFMAB"], ranks * cfg.rfm_num))
        issued = refreshes_since(bench, start)
        for opens, length, cmd, order in windows:
            inside = [(tau, x, r) for tau, x, r in issued if opens + cfg.safe_lead <= tau < opens + length]
            assert [x for _, x, _ in inside] == [cmd] * len(order), (opens, inside)
            assert [r for _, _, r in inside] == order, (opens, inside)
        assert len(issued) == sum(len(order) for *_, order in windows), issued
        assert errors == 0
        await safe_leave(bench)


@cocotb.test()
async def safe_window_errors(dut):
    """A REF and an RFM window due together open one after the other and set CONFIG_ERR,
    and so does a REF window too short for its REFabs, which stays open until they are issued."""
    bench = await started(dut, seed=71, rfm_count=0, t_refi_cyc=600, cadence_cyc=1200, safe_lead=40,
                          ref_offset=40, ref_len=128, rfm_offset=40, rfm_len=240)
    await bench.run(50)
    start, errors = await safe_run(bench, 500)
    issued = refreshes_since(bench, start)
    assert errors >= 1
    assert [x for _, x, _ in issued] == [ROW["REFAB"]] * bench.n + [ROW["RFMAB"]] * bench.n, issued
    await safe_leave(bench)

    bench.set_cfg(ref_len=50, rfm_offset=180)
    await bench.run(50)
    start, errors = await safe_run(bench, 150)
    issued = refreshes_since(bench, start)
    assert errors >= 1
    assert [(x, r) for _, x, r in issued] == [(ROW["REFAB"], r) for r in range(bench.n)], issued
    await safe_leave(bench)


@cocotb.test()
async def safe_alert_during_window_rfm(dut):
    """An alert seen while an RFM window's RFMab runs on rank 0 keeps ACTs to that rank blocked
    until the RFMab's T_RFM has elapsed, and every other rank takes its first RFM within 180 ns
    of the alert at the device."""
    bench = await started(dut, seed=72, rfm_count=1, t_refi_cyc=600, cadence_cyc=1200, safe_lead=40,
                          ref_offset=40, ref_len=128, rfm_offset=180, rfm_len=360)
    await bench.run(50)
    start, _ = await safe_run(bench, 0)
    await wait_for(bench, lambda: bench.count(ROW["RFMAB"], 0, since=start) > 0, 400, "the window's RFMab")
    running = max(c for c, x, r in bench.issued if x == ROW["RFMAB"] and r == 0)
    bench.alert_n = 0
    alert = bench.cycle
    deadline = alert - bench.cfg.alert_lat + ABO_WINDOW_CYC
    await bench.run(4)
    bench.alert_n = 1
    blocked_until = None
    for _ in range(600):
        await bench.step()
        if blocked_until is None and not bench.prev["abo_block_act"][0]:
            blocked_until = bench.cycle - 1
    assert blocked_until is not None, "ACTs still blocked 600 cycles after the alert"
    assert blocked_until >= running + cycles(bench.cfg.t_rfm), (running, blocked_until)
    for r in range(1, bench.n):
        first = min((c for c, x, rr in bench.issued if x == ROW["RFMAB"] and rr == r and c >= alert),
                    default=None)
        assert first is not None and first <= deadline, f"rank {r} first RFM at {first}, deadline {deadline}"
    await safe_leave(bench)


@cocotb.test()
async def safe_alert_at_window_rfm_end(dut):
    """An alert seen from 8 cycles before to 4 after the end of an RFM window's first RFMab,
    where the window's next RFMab goes, starts one recovery. Up to ALERT_LAT - 1 cycles after
    the end that RFMab counts for the alert. A window RFMab issued during the
    drain is one of its RFMs, so a low seen 10 cycles after the recovery's last RFM is a new
    alert and counts again."""
    bench = await started(dut, seed=73, rfm_count=1, t_refi_cyc=600, cadence_cyc=1200, safe_lead=40,
                          ref_offset=40, ref_len=128, rfm_offset=180, rfm_len=360)
    await bench.run(50)
    rfm_num = bench.cfg.rfm_num
    for offset in (-8, -3, 0, 1, 2, 4):
        start, _ = await safe_run(bench, 0)
        await wait_for(bench, lambda: bench.count(ROW["RFMAB"], 0, since=start) > 0, 400,
                       "the window's RFMab")
        await bench.run(offset + bench.busy_until[0] - bench.cycle)
        alert = bench.cycle
        running = [len(bench.counted_rfms(r, alert)) for r in range(bench.n)]
        bench.alert_n = 0
        events = 0
        for _ in range(4):
            events += (await bench.step())["abo_event"]
        bench.alert_n = 1

        def rfms_done():
            return all(running[r] + bench.count(ROW["RFMAB"], r, since=alert) >= rfm_num
                       for r in range(bench.n))

        for _ in range(600):
            if rfms_done():
                break
            events += (await bench.step())["abo_event"]
        assert rfms_done(), f"offset {offset}: RFMs of the alert at {alert} not complete"
        for _ in range(10):
            events += (await bench.step())["abo_event"]
        bench.alert_n = 0
        for _ in range(4):
            events += (await bench.step())["abo_event"]
        bench.alert_n = 1
        for _ in range(1500):
            out = await bench.step()
            events += out["abo_event"]
            if not out["abo_active"] and not out["abo_block_act"][0]:
                break
        assert events == 2, f"offset {offset}: {events} alerts counted for two"
        await safe_leave(bench)
        await bench.run(1200 - (bench.cycle - start) % 1200)


# A new alert right after a recovery, with a critical rank free


ABO_WAIT = 3
RFM_WAIT_W = 10


def abo_view(bench):
    """Sequencer state, and per rank: free of RFM and refresh timers with no RFMab that counts
    for an alert seen now, inside an RFMab, critical."""
    abo = bench.dut.u_refm.u_abo
    busy = int(abo.busy_left.value)
    rfm = int(abo.busy_rfm.value)
    critical = int(bench.dut.u_refm.critical.value)
    left = [(busy >> (RFM_WAIT_W * r)) & ((1 << RFM_WAIT_W) - 1) for r in range(bench.n)]
    return dict(state=int(abo.state.value), high=int(abo.high_since_rfm.value),
                free=[left[r] == 0 and not bench.counted_rfms(r, bench.cycle) for r in range(bench.n)],
                in_rfm=[left[r] != 0 and bool((rfm >> r) & 1) for r in range(bench.n)],
                critical=[bool((critical >> r) & 1) for r in range(bench.n)])


async def second_alert_on_critical_rank(bench, attempts, want_order):
    """Alerts whose RFMs are followed, once a critical rank is free again and before ACTs
    resume, by a new alert. Refreshes are left waiting from the end of the RFMs to that
    alert, so a critical rank is still owed its refresh. With `want_order` the alert is
    raised only while another critical rank is still inside its RFMab. Returns the hits,
    each with the alert cycle, the ranks that took a refresh first and the ranks inside
    an RFMab at the alert or with an RFMab that counts for it."""
    hits = []
    ref_first = bench.dut.u_refm.u_abo.ref_first
    for _ in range(attempts):
        await bench.run(bench.rng.randint(1, 300))
        bench.alert_n = 0
        await wait_for(bench, lambda: abo_view(bench)["state"] == ABO_WAIT, 3000, "RFMs")
        bench.ref_stall = True
        bench.alert_n = 1
        alert = None
        while alert is None:
            view = abo_view(bench)
            if view["state"] != ABO_WAIT:
                break
            ready = [view["free"][r] and view["critical"][r] for r in range(bench.n)]
            busy_critical = [view["in_rfm"][r] and view["critical"][r] for r in range(bench.n)]
            if want_order and not any(view["in_rfm"]):
                break
            if view["high"] and any(ready) and (any(busy_critical) or not want_order):
                bench.alert_n = 0
                alert = bench.cycle
                running = [bool(bench.counted_rfms(r, alert)) for r in range(bench.n)]
            await bench.step()
        bench.ref_stall = False
        if alert is None:
            continue
        # The alert is registered at the end of its cycle
        await bench.step()
        first = [False] * bench.n
        for _ in range(3000):
            taken = int(ref_first.value)
            first = [first[r] or bool((taken >> r) & 1) for r in range(bench.n)]
            if abo_view(bench)["state"] == ABO_WAIT:
                break
            await bench.step()
        else:
            raise AssertionError("no RFMs for the new alert")
        if any(first):
            bench.dut._log.info("alert at %d: refresh first %s, inside an RFMab %s", alert, first, running)
        bench.alert_n = 1
        await wait_for(bench, lambda: abo_view(bench)["state"] == 0, 3000, "release")
        if any(first):
            hits.append((alert, first, running))
    return hits


def check_first_rfms(bench, hits):
    """Every rank without an RFMab that counts for the alert starts its first RFM within 180 ns
    of the alert at the device, and a rank that took a refresh first took it before that RFM and
    ahead of the refresh of every rank that did not."""
    deadline_after = ABO_WINDOW_CYC - bench.cfg.alert_lat
    for alert, first, running in hits:
        for r in range(bench.n):
            if running[r]:
                continue
            rfm = min((c for c, x, rr in bench.issued if x == ROW["RFMAB"] and rr == r and c >= alert),
                      default=None)
            assert rfm is not None and rfm <= alert + deadline_after, \
                f"alert at {alert}: rank {r} first RFM at {rfm}, deadline {alert + deadline_after}"
            if not first[r]:
                continue
            refab = min((c for c, x, rr in bench.issued if x == ROW["REFAB"] and rr == r and c >= alert),
                        default=None)
            assert refab is not None and refab < rfm, (alert, r, refab, rfm)
            others = [c for c, x, rr in bench.issued if rr != r and not first[rr] and c >= alert
                      and x in (ROW["REFAB"], ROW["REFSB"])]
            assert all(c > refab for c in others), (alert, r, refab, others)


async def started_prompt(dut, seed, **cfg):
    """A bench whose scheduler issues every request as soon as it is legal. The first-RFM
    window after a refresh taken first has no room for the stand-in's random delays."""
    bench = Bench(dut, Cfg(**cfg), seed=seed, max_delay=0)
    await bench.start()
    return bench


@cocotb.test()
async def abo_refresh_first_ahead_of_rank_in_rfm(dut):
    """A new alert with one critical rank free and another critical rank still inside its last
    RFMab: the free rank's REFab goes first and its RFM starts within 180 ns, and the other
    rank's refresh follows. With one rank, the REFab and the RFM alone."""
    bench = await started_prompt(dut, 81, rfm_count=0, t_refi_cyc=300, ref_postpone=1, ref_pullin=0)
    await bench.run(50)
    hits = await second_alert_on_critical_rank(bench, 40, want_order=bench.n > 1)
    await bench.run(300)
    bench.check()
    assert hits, "no new alert met a free critical rank"
    if bench.n > 1:
        assert any(any(running) for _, _, running in hits), hits
    check_first_rfms(bench, hits)
    dut._log.info("%d alerts with a refresh taken first: %s", len(hits), hits)


async def safe_second_alert(dut, postpone, seed):
    # The REF windows pay each rank just before its timer ticks, so the rank owes one
    # refresh, the critical level at POSTPONE 1 and 2, for most of each interval
    bench = await started_prompt(dut, seed, rfm_count=0, ref_postpone=postpone, ref_pullin=0,
                                 t_refi_cyc=600, cadence_cyc=1200, safe_lead=40, ref_offset=480,
                                 ref_len=128, rfm_offset=640, rfm_len=360)
    await bench.run(50)
    await safe_run(bench, 0)
    hits = await second_alert_on_critical_rank(bench, 40, want_order=False)
    assert hits, "no new alert met a free critical rank"
    check_first_rfms(bench, hits)
    dut._log.info("%d alerts with a refresh taken first: %s", len(hits), hits)
    await safe_leave(bench)


@cocotb.test()
async def safe_refresh_first_postpone_one(dut):
    """Timing-safe mode at POSTPONE 1: a new alert right after a recovery finds a critical
    rank, which takes its REFab from the refresh manager and starts its RFM within 180 ns."""
    await safe_second_alert(dut, 1, 82)


@cocotb.test()
async def safe_refresh_first_postpone_two(dut):
    """The same at POSTPONE 2, where the REFab critical level is still one owed refresh."""
    await safe_second_alert(dut, 2, 83)


# Two critical ranks at a new alert


def first_after(bench, alert, r):
    """Cycles from the alert to rank r's first REFab and first RFMab."""
    def first(cmd):
        return min((c - alert for c, x, rr in bench.issued if x == cmd and rr == r and c >= alert),
                   default=None)
    return first(ROW["REFAB"]), first(ROW["RFMAB"])


async def both_critical_at_new_alert(dut, mode, postpones, seed, rounds=2):
    """New alerts that find every rank free and critical, each raised after the RFMs of
    a recovery and before ACTs resume, with the stand-in's random delays of up to one
    cycle on every request. With up to two, the delays of the two REFabs and of the
    switch between the two RFMs alone can take the second RFM past the window.
    Refreshes are left waiting until every rank is critical and until the new alert,
    so each rank takes its REFab before its first RFM. Runs `rounds` such alerts per
    POSTPONE value and returns the hits of check_first_rfms."""
    bench = Bench(dut, Cfg(refsb_mode=mode, rfm_count=0, ref_pullin=0, ref_postpone=postpones[0],
                           t_refi_cyc=300, t_refisb_cyc=260), seed=seed, max_delay=1)
    await bench.start()
    model = bench.model
    ref_first = bench.dut.u_refm.u_abo.ref_first
    set_demand(bench, 1)
    await bench.run(50)
    hits = []
    for postpone in postpones:
        bench.set_cfg(ref_postpone=postpone)
        # Pay what is owed at the old limit before the next one
        await bench.run(2 * bench.cfg.interval)
        for _ in range(rounds):
            bench.ref_stall = True
            await wait_for(bench, lambda: all(model.critical(r) for r in range(bench.n)),
                           20 * bench.cfg.interval, "every rank critical")
            bench.alert_n = 0
            await wait_for(bench, lambda: abo_view(bench)["state"] == ABO_WAIT, 3000, "RFMs")
            bench.alert_n = 1
            alert = None
            while alert is None:
                view = abo_view(bench)
                if view["state"] != ABO_WAIT:
                    break
                if view["high"] and all(view["free"][r] and view["critical"][r] for r in range(bench.n)):
                    bench.alert_n = 0
                    alert = bench.cycle
                await bench.step()
            bench.ref_stall = False
            assert alert is not None, f"POSTPONE {postpone}: recovery ended before every rank was free"
            # The alert is registered at the end of its cycle
            await bench.step()
            first = [False] * bench.n
            for _ in range(3000):
                taken = int(ref_first.value)
                first = [first[r] or bool((taken >> r) & 1) for r in range(bench.n)]
                if abo_view(bench)["state"] == ABO_WAIT:
                    break
                await bench.step()
            else:
                raise AssertionError("no RFMs for the new alert")
            assert all(first), f"alert at {alert}: refresh first only on {first}"
            bench.alert_n = 1
            await wait_for(bench, lambda: abo_view(bench)["state"] == 0, 3000, "release")
            hits.append((alert, first, [False] * bench.n))
            dut._log.info("POSTPONE %d: alert at %d, REFab and first RFM per rank %s", postpone, alert,
                          [first_after(bench, alert, r) for r in range(bench.n)])
            await bench.run(bench.rng.randint(50, 300))
    await bench.run(300)
    bench.check()
    check_first_rfms(bench, hits)
    return hits


@cocotb.test()
async def refab_both_critical_at_new_alert(dut):
    """REFab mode, every POSTPONE from 1 to 15: both ranks critical and free at a new alert
    take their REFabs first, and both first RFMs start within 180 ns."""
    await both_critical_at_new_alert(dut, 0, list(range(1, 16)), 96)


@cocotb.test()
async def refsb_both_critical_at_new_alert(dut):
    """The same in REFsb mode, where the REFabs inside the recovery pay four REFsb each."""
    await both_critical_at_new_alert(dut, 1, list(range(1, 16)), 92)


# A window RFMab in the cycle after a new alert


def debt_at(bench, since, debt, r, k):
    """Rank r's debt at the start of cycle k, from its debt at the start of cycle `since`,
    with a tick every T_REFI cycles counted from enable and one paid per REFab."""
    interval = bench.cfg.t_refi_cyc
    paid = sum(1 for c, x, rr in bench.issued if x == ROW["REFAB"] and rr == r and since <= c < k)
    return debt[r] + k // interval - since // interval - paid


async def window_rfm_at_new_alert(dut, postpone, seed, window_rank):
    """Timing-safe mode, every rank critical and free at a new alert seen after the RFMs of
    a recovery and before ACTs resume, with the RFM window's RFMab to `window_rank` issued
    in the cycle after the alert. That rank has its first RFM there. Every other rank takes
    its REFab first, ahead of the window rank's refresh, and starts its first RFM within
    180 ns. Rank 0's window RFMab goes as soon as it is requested, and the RFMab to a
    higher rank is left waiting by the scheduler until rank 0's has ended."""
    bench = await started_prompt(dut, seed, rfm_count=0, ref_postpone=postpone, ref_pullin=0,
                                 t_refi_cyc=600, cadence_cyc=1200, safe_lead=40, ref_offset=480,
                                 ref_len=128, rfm_offset=720, rfm_len=360)
    cfg = bench.cfg
    model = bench.model
    n = bench.n
    critical = cfg.critical_level
    set_demand(bench, 1)

    # Owe one refresh less than the critical level at entry, 100 cycles ahead of a tick.
    # The tick makes every rank critical. The REF window pays one and the next tick, 60
    # cycles ahead of the RFM window's claim, makes them critical again.
    entry = 7 * cfg.t_refi_cyc - 100
    while bench.cycle < entry - 5:
        bench.ref_stall = all(model.debt[r] < critical for r in range(n))
        await bench.step()
    since, debt = bench.cycle, list(model.debt)
    assert all(d == critical - 1 for d in debt), debt
    # The urgent refresh of the entry is still requested in the frame's first cycle
    start, _ = await safe_run(bench, 2)
    bench.ref_stall = False

    # First alert after the REF window's REFabs, RFMs done well before the RFM window's claim
    while bench.cycle < start + 570:
        await bench.step()
    bench.alert_n = 0
    first_alert = bench.cycle
    await wait_for(bench, lambda: all(bench.count(ROW["RFMAB"], r, since=first_alert) for r in range(n)),
                   600, "RFMs of the first alert")
    bench.held = {(ROW["REFAB"], r) for r in range(n)}
    if window_rank:
        bench.held.add((ROW["RFMAB"], window_rank))
    await bench.run(4)
    bench.alert_n = 1

    # The new alert once every rank is free and no RFMab counts for it, the window's
    # RFMab issued in the next cycle
    def window_rfm_ready():
        p = bench.prev
        return (p["ref_req_valid"] and p["ref_req_cmd"] == ROW["RFMAB"] and p["ref_req_rank"] == window_rank
                and all(bench.cycle >= bench.busy_until[r] and not bench.counted_rfms(r, bench.cycle)
                        for r in range(n)))
    await wait_for(bench, window_rfm_ready, 600, f"the RFM window's RFMab to rank {window_rank}")
    assert all(bench.prev["abo_block_act"]), "ACTs resumed before the window's RFMab"
    bench.alert_n = 0
    bench.row_idle = 1
    bench.held = set()
    alert = bench.cycle
    await bench.step()
    dut._log.info("new alert in cycle %d at %.0f ns", alert, get_sim_time("ns"))
    for r in range(n):
        owed = debt_at(bench, since, debt, r, alert)
        assert owed >= critical, f"rank {r} owes {owed} at the alert, critical level {critical}"

    await wait_for(bench, lambda: all(bench.count(ROW["RFMAB"], r, since=alert) for r in range(n)),
                   600, "first RFMs of the new alert")
    await bench.run(4)
    bench.alert_n = 1
    await wait_for(bench, lambda: not any(bench.prev["abo_block_act"]) and not bench.prev["abo_active"],
                   3000, "ACTs to resume")
    release = bench.cycle - 1
    await bench.run(100)

    def after(cmds, r):
        return [c for c, x, rr in bench.issued if x in cmds and rr == r and c > alert]

    refreshes = [after((ROW["REFAB"], ROW["REFSB"]), r) for r in range(n)]
    first_rfm = [after((ROW["RFMAB"],), r)[0] for r in range(n)]
    deadline = alert + ABO_WINDOW_CYC - cfg.alert_lat
    dut._log.info("POSTPONE %d: alert at %d, first RFMs %s, refreshes %s, ACTs resume at %d, deadline %d",
                  postpone, alert, first_rfm, refreshes, release, deadline)
    assert first_rfm[window_rank] == alert + 1, \
        f"window RFMab to rank {window_rank} at {first_rfm[window_rank]}, alert at {alert}"
    check_first_rfms(bench, [(alert, [r != window_rank for r in range(n)], [False] * n)])
    for r in range(n):
        ahead = [c for c in refreshes[r] if c < first_rfm[r]]
        taken_first = [c for c in ahead if (c, ROW["REFAB"], r) in bench.issued]
        assert len(ahead) == len(taken_first) == (r != window_rank), \
            f"alert at {alert}: rank {r} refreshes {ahead} ahead of its first RFM at {first_rfm[r]}"
        owed = debt_at(bench, since, debt, r, release)
        assert owed < critical, f"rank {r} owes {owed} when ACTs resume at {release}"
    await safe_leave(bench)
    bench.check()


@cocotb.test()
async def safe_window_rfm_to_rank_0_postpone_one(dut):
    """POSTPONE 1, where one owed refresh is critical and also the limit."""
    await window_rfm_at_new_alert(dut, 1, 84, 0)


@cocotb.test()
async def safe_window_rfm_to_rank_0_postpone_two(dut):
    """POSTPONE 2, where the REFab critical level is still one owed refresh."""
    await window_rfm_at_new_alert(dut, 2, 85, 0)


@cocotb.test()
async def safe_window_rfm_to_rank_0_reset_postpone(dut):
    """The reset POSTPONE of 8, critical at seven owed refreshes. The mode is entered owing
    six, which traffic leaves with the refreshes held, and which the controller's entry
    would have paid first."""
    await window_rfm_at_new_alert(dut, 8, 86, 0)


@cocotb.test()
async def safe_window_rfm_to_last_rank_postpone_one(dut):
    """The window's RFMab to the highest rank after the alert, at POSTPONE 1. With one rank
    this is rank 0 again."""
    await window_rfm_at_new_alert(dut, 1, 87, NUM_RANKS - 1)


@cocotb.test()
async def safe_window_rfm_to_last_rank_postpone_two(dut):
    """The same at POSTPONE 2."""
    await window_rfm_at_new_alert(dut, 2, 88, NUM_RANKS - 1)


@cocotb.test()
async def safe_window_rfm_to_last_rank_reset_postpone(dut):
    """The same at the reset POSTPONE, entered owing six refreshes."""
    await window_rfm_at_new_alert(dut, 8, 89, NUM_RANKS - 1)
