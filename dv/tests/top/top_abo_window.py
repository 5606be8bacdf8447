"""Column commands in the ABO drain window and the first RFM of the recovery, under row-hit traffic."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, LineWrites, LoopTraffic, answered_within

WINDOW_CYCLES = 72
HIT_ROW = 0x2C0
RECOVERY_WAIT = 4000


def preload_zero(bench, lines):
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))


class ColumnCycles:
    """Cycle of every column command of one subchannel, in the device model's own cycle count."""

    def __init__(self, device):
        self.device = device
        self.cycles = []
        self.step = device.step

        def watched(cycle, row=None, column=None):
            if column is not None and column[0] in (0, 1):
                self.cycles.append((cycle, "RD" if column[0] == 0 else "WR"))
            return self.step(cycle, row, column)

        device.step = watched

    def between(self, first, last):
        return [(cycle, kind) for cycle, kind in self.cycles if first <= cycle <= last]

    def stop(self):
        self.device.step = self.step


def drain_cap(env):
    """Cycles of column commands the specification allows after an alert at these settings."""
    timing = env.timing_shadow
    alert_latency = env.dev[0].alert_latency
    return WINDOW_CYCLES - alert_latency - -(-timing["T_WRP"] // 8) - -(-timing["T_RP"] // 8) - 5


async def wait_recovered(env, device, cycles=RECOVERY_WAIT):
    for _ in range(cycles // 8):
        if all(alert.release is not None and 8 * env.cycle >= alert.release for alert in device.alerts):
            return
        await ClockCycles(env.dut.clk, 8)
    raise AssertionError(f"alerts on subchannel {device.index} not recovered within {cycles} cycles")


async def alerts_under_hits(bench, device, drains, columns):
    """Force one alert per ABO_DRAIN value.

    Returns (ABO_DRAIN, a, last allowed cycle, late columns, tCK from the alert
    at the device to the last rank's first RFM, last column after a) for each.
    """
    env = bench.env
    cap = drain_cap(env)
    results = []
    for drain in drains:
        await env.reg_write("ABO_DRAIN", drain)
        await ClockCycles(env.dut.clk, 40)

        # Alert while the column slot is busy
        for _ in range(200):
            if columns.cycles and columns.cycles[-1][0] >= env.cycle - 1:
                break
            await ClockCycles(env.dut.clk, 1)
        device.force_alert()
        await ClockCycles(env.dut.clk, 2)
        alert = device.alerts[-1]
        seen = alert.cycle + device.alert_latency
        await ClockCycles(env.dut.clk, WINDOW_CYCLES)
        drained = columns.between(seen, seen + WINDOW_CYCLES)
        env.log.info("ABO_DRAIN %d: alert at the device in cycle %d, a %d, last column a + %s", drain,
                     alert.cycle, seen, drained[-1][0] - seen if drained else None)
        await wait_recovered(env, device)
        last_allowed = seen + max(min(drain, cap), 1) - 1
        first_rfm = max(alert.first_rfm[rank] for rank in alert.ranks)
        drained = columns.between(seen, first_rfm // 8)
        late = [column for column in drained if column[0] > last_allowed]
        last = drained[-1][0] - seen if drained else None
        results.append((drain, seen, last_allowed, late, first_rfm - 8 * alert.cycle, last))
    return results


def report(results):
    return "; ".join(f"ABO_DRAIN {drain}: a {seen}, last allowed {allowed}, last column a + {last}, "
                     f"late {late[:3]}, first RFM {rfm} tCK"
                     for drain, seen, allowed, late, rfm, last in results)


# Row hits from every port keep the column slot busy, and one alert is
# forced for each ABO_DRAIN value, from none up to past the cap.

DRAINS = (0, 1, 2, 3, 5, 8, 16, 30, 38, 39, 60, 0xFFFF)


@cocotb.test()
@only_on("small")
async def columns_stop_at_abo_drain(dut):
    name = "abo-window-drains"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(80000)
    amap = bench.model.map
    device = env.dev[0]
    hits = [amap.address(bank_group=group, bank=bank, row=HIT_ROW, column=column)
            for column in range(8) for group in range(8) for bank in range(4)]
    preload_zero(bench, hits)
    columns = ColumnCycles(device)
    readers = [LoopTraffic(bench.ports[0], f"{name}-reads", hits[0::2], depth=16)]
    writers = [LineWrites(bench.ports[1], f"{name}-writes", hits[1::2])]
    tasks = [cocotb.start_soon(reader.run(count=10 ** 6)) for reader in readers]
    tasks += [cocotb.start_soon(writer.run()) for writer in writers]
    await ClockCycles(dut.clk, 300)

    results = await alerts_under_hits(bench, device, DRAINS, columns)
    for reader in readers:
        reader.stop()
    for writer in writers:
        writer.stopped = True
    for task in tasks:
        await task
    await answered_within(bench, 4000, name)
    columns.stop()
    await bench.finish()

    dut._log.info("%s: cap %d cycles; %s", name, drain_cap(env), report(results))
    late = [result for result in results if result[3]]
    assert not late, f"column commands after a + max(min(ABO_DRAIN, cap), 1) - 1: {report(late)}"


# Write streams on both ranks at ABO_DRAIN 0xFFFF, with T_WRP and T_RP at the
# top of their range for the cap, so that a drain past the cap pushes the
# PREab and the first RFMab past 576 tCK.

LONG_TIMING = {"T_WRP": 96, "T_RP": 120, "T_RC": 176}
LONG_ALERTS = 4


@cocotb.test()
@only_on("large")
async def first_rfm_in_window_after_long_drain(dut):
    name = "abo-window-long"
    bench = await Bench(dut, name).start(timing=LONG_TIMING)
    env = bench.env
    env.watchdog(60000)
    amap = bench.model.map
    device = env.dev[0]
    lines = [amap.address(subchannel=0, rank=rank, bank_group=group, bank=bank, row=HIT_ROW, column=column)
             for column in range(8) for rank in range(bench.build.ranks) for group in range(8) for bank in range(4)]
    columns = ColumnCycles(device)
    ports = bench.build.ports
    writers = [LineWrites(bench.ports[port], f"{name}-{port}", lines[port::ports]) for port in range(ports)]
    tasks = [cocotb.start_soon(writer.run()) for writer in writers]
    await ClockCycles(dut.clk, 400)

    results = await alerts_under_hits(bench, device, [0xFFFF] * LONG_ALERTS, columns)
    for writer in writers:
        writer.stopped = True
    for task in tasks:
        await task
    await answered_within(bench, 4000, name)
    columns.stop()
    await bench.finish()

    dut._log.info("%s: cap %d cycles; %s", name, drain_cap(env), report(results))
    late = [result for result in results if result[3]]
    assert not late, f"column commands after a + max(min(ABO_DRAIN, cap), 1) - 1: {report(late)}"
    slow = [result for result in results if result[4] > 576]
    assert not slow, f"first RFM more than 576 tCK after the alert at the device: {report(slow)}"
