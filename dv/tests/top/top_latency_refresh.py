"""Latency-class reads against refresh holds: one busy bank index and refresh mode changes."""

import cocotb
from cocotb.triggers import ClockCycles

from top_latency import LOAD_CYCLES, MixedLoad, highest_debts
from top_refmode import pay_bound

# The hammer sits at bank index 1, so the latency-class port takes index 2
LATENCY_BANK = 2
MODE_CHANGES = 2


def debt_faults(load):
    postpone = load.env.dev[0].postpone
    return [f"subchannel {subchannel} rank {rank}: debt reached {debt}, POSTPONE {postpone}"
            for (subchannel, rank), debt in highest_debts(load.env).items() if debt > postpone]


# The latency-class port keeps reads queued at one bank index of subchannel 0,
# rank 0, so a holder waits there nearly all the time. Refreshes below the
# urgent level wait once for such holders and must still go, and urgent ones
# must not wait at all.

async def one_bank_index(dut, name, refsb):
    load = MixedLoad(dut, name, refsb)
    await load.start(latency_bank=LATENCY_BANK)
    await load.measure()
    await load.finish()

    window = load.window_refreshes(0, 0)
    if refsb:
        served = [command for command in window if command.name == "REFsb" and command.bank == LATENCY_BANK]
        what = f"REFsb of bank index {LATENCY_BANK}"
    else:
        served = [command for command in window if command.name == "REFab"]
        what = "REFab"
    dut._log.info("%s: %d %s on subchannel 0, rank 0 in the window, %d refreshes there in all",
                  name, len(served), what, len(window))
    faults = debt_faults(load)
    assert not faults, "; ".join(faults)
    assert served, f"no {what} on subchannel 0, rank 0 while the latency-class port read it"
    load.check()


@cocotb.test()
async def one_bank_index_refsb(dut):
    await one_bank_index(dut, "lat-index-refsb", refsb=True)


@cocotb.test()
async def one_bank_index_refab(dut):
    await one_bank_index(dut, "lat-index-refab", refsb=False)


# CTRL.REFSB_MODE flips twice in the window, REFsb to REFab and back. The
# refreshes owed at each change go at once as urgent ones of the old kind,
# whatever latency-class read waits, and every rank must switch within the
# pay bound of the refresh mode cases.

async def change_modes(load):
    env = load.env
    load.changes = []
    for _ in range(MODE_CHANGES):
        await ClockCycles(env.dut.clk, LOAD_CYCLES // (MODE_CHANGES + 1))
        await env.reg_write("CTRL", env.ctrl ^ env.regs["CTRL_REFSB_MODE"])
        load.changes.append(env.cycle)


def switch_faults(load):
    env = load.env
    rows = []
    faults = []
    for device in env.dev:
        for index, rank in enumerate(device.ranks):
            changes = [change for change in rank.mode_changes if change.cycle in load.changes]
            if len(changes) != MODE_CHANGES:
                faults.append(f"subchannel {device.index} rank {index} saw {len(changes)} of the "
                              f"{MODE_CHANGES} changes")
            for change in changes:
                kind = "to REFsb" if change.to_refsb else "to REFab"
                if change.switched is None:
                    faults.append(f"subchannel {device.index} rank {index} never switched {kind}")
                    continue
                alerts = sum(1 for alert in device.alerts if alert.cycle <= change.switched
                             and (alert.release is None or alert.release >= 8 * change.cycle))
                took = change.switched - change.cycle
                bound = pay_bound(env, change, alerts)
                rows.append(f"sc{device.index} r{index} {kind}: owed {change.debt}, paid "
                            f"{change.old_kind_paid}, switched after {took} (bound {bound}, {alerts} alerts)")
                if took > bound:
                    faults.append(f"subchannel {device.index} rank {index} switched {kind} {took} cycles "
                                  f"after the change, owing {change.debt}, bound {bound}")
    return rows, faults


@cocotb.test()
async def refresh_mode_change_under_latency_load(dut):
    name = "lat-mode-change"
    load = MixedLoad(dut, name, refsb=True)
    await load.start()
    await load.measure(during=change_modes)
    await load.finish()

    rows, faults = switch_faults(load)
    dut._log.info("%s: changes at cycles %s\n%s", name, load.changes, "\n".join(rows))
    faults += debt_faults(load)
    assert not faults, "; ".join(faults)
    load.check()
