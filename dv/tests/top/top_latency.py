"""Latency-class worst read under full mixed load, alerts and refresh."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_cover import sample_latency_across_recovery
from tb.vt_env import RFM_COUNTS
from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch, PortProbe, clock_cycle, line_key
from tb.vt_traffic import Bench, HammerTraffic, RandomTraffic, fill_lines, latency_report, named_seed

TARGET_CYCLES = 120
ALERT_THRESHOLD = 32
RFM_COUNT_FIELD = 1
LOAD_CYCLES = 24000
LAT_PORT = 1
ABO_WINDOW_CYCLES = 72


def abo_recovery_cycles(env):
    """One ABO recovery with the configured RFM count, in clk cycles, as the specification defines it.

    The 180 ns window, then each rank's RFMs back to back with a cycle of phase
    slack each, and the ranks interleaved one cycle apart.
    """
    rfms = RFM_COUNTS[(env.ctrl & env.regs["CTRL_RFM_COUNT_MASK"]) >> env.regs["CTRL_RFM_COUNT_SHIFT"]]
    return ABO_WINDOW_CYCLES + rfms * (-(-env.timing_shadow["T_RFM"] // 8) + 1) + env.rank_count - 1


def spread_lines(bench, rng, count, rows):
    amap = bench.model.map
    found = set()
    while len(found) < count:
        found.add(amap.address(subchannel=rng.randrange(bench.build.subchannels),
                               rank=rng.randrange(bench.build.ranks),
                               bank_group=rng.randrange(8), bank=rng.randrange(4),
                               row=rng.choice(rows), column=rng.randrange(64)))
    return sorted(found)


class SlowReadLog:
    """What each latency-class read met, for the log of the slowest ones.

    It keeps the other ports' requests to the read's line, the column commands
    of the line, the row commands of its bank and rank, and every close of a
    hammered row, which tells the hammer's alerts from the others.
    """

    def __init__(self, bench, probe, lines, hammer):
        self.bench = bench
        self.env = bench.env
        self.hammer = {line_key(bench.env, line) for line in hammer}
        self.hammer_banks = {key[:4] for key in self.hammer}
        self.open_rows = {}
        self.hammer_closes = set()
        self.pending = {}
        self.columns = {line_key(self.env, line): [] for line in lines}
        self.banks = {key[:4]: [] for key in self.columns}
        self.ranks = {key[:2]: [] for key in self.columns}
        self.offset = clock_cycle() - self.env.cycle
        probe.listeners.append(self._port_event)
        self.watch = ColumnWatch(self.env, self._command, rows=True)

    def _port_event(self, kind, cycle, address):
        if kind != "ar":
            return
        line = address - address % LINE_BYTES
        counts = []
        for table in (self.bench.model.writes, self.bench.model.reads):
            counts.append(sum(1 for (port, _), queue in table.items() if port != LAT_PORT
                              for transaction in queue
                              if any(access.line == line for access in transaction.accesses)))
        self.pending[cycle, address] = counts

    def _command(self, kind, cycle, key):
        if kind in ("RD", "WR"):
            if key in self.columns:
                self.columns[key].append((kind, cycle))
        elif kind in ("ACT", "PRE"):
            if key[:4] in self.banks:
                self.banks[key[:4]].append((kind, cycle, key[4]))
            if key[:4] in self.hammer_banks:
                self._hammer_row(kind, cycle, key[:4], key[4])
        else:
            if key[:2] in self.ranks:
                self.ranks[key[:2]].append((kind, cycle, None))
            if kind == "PREab":
                for bank in self.hammer_banks:
                    if bank[:2] == key[:2]:
                        self._hammer_row("PRE", cycle, bank, None)

    def _hammer_row(self, kind, cycle, bank, row):
        if kind == "ACT":
            self.open_rows[bank] = row
            return
        if bank + (self.open_rows.pop(bank, None),) in {key[:5] for key in self.hammer}:
            self.hammer_closes.add(cycle)

    def hammer_alerts(self):
        """Alerts raised by closing a hammered row."""
        return [alert for device in self.env.dev for alert in device.alerts
                if alert.cycle - 1 + self.offset in self.hammer_closes]

    def describe(self, start, end, address):
        env = self.env
        location = self.bench.model.map.decode(address)
        key = line_key(env, address)
        columns = [f"{kind} {cycle - start:+d}" for kind, cycle in self.columns.get(key, ())
                   if start - 200 <= cycle <= end]
        rows = [f"{kind} {cycle - start:+d}" + (f" 0x{row:x}" if kind == "ACT" else "")
                for kind, cycle, row in sorted(self.banks.get(key[:4], []) + self.ranks.get(key[:2], []),
                                               key=lambda item: item[1])
                if start - 200 <= cycle <= end]
        alerts = []
        for device in env.dev:
            for alert in device.alerts:
                begin = alert.cycle + self.offset
                release = None if alert.release is None else alert.release // 8 + self.offset
                if begin <= end and (release is None or release >= start):
                    until = "open" if release is None else f"{release - start:+d}"
                    alerts.append(f"sc{device.index} {begin - start:+d}..{until}")
        writes, reads = self.pending.get((start, address), (0, 0))
        return (f"0x{address:x} sc{location.subchannel} r{location.rank} bg{location.bank_group} "
                f"b{location.bank} row 0x{location.row:x}: {end - start} cycles, other ports had "
                f"{writes} writes and {reads} reads of the line outstanding, alerts {alerts or 'none'}"
                f"\n    line {columns}\n    bank {rows}")


class LatencyReads(RandomTraffic):
    """Whole-line reads, each outstanding one on its own ID so that none waits for another."""

    def ident(self):
        return self.issued % 16


def refresh_counts(env, kind):
    return sum(1 for device in env.dev for rank in device.ranks
               for command in rank.refresh_log if command.name == kind)


async def worst_read_under_mixed_load(dut, name, refsb):
    bench = await Bench(dut, name).start(ctrl={"REFSB_MODE": int(refsb), "RFM_COUNT": RFM_COUNT_FIELD,
                                              "LAT_EN": 1, "LAT_PORT": LAT_PORT})
    env = bench.env
    env.watchdog(LOAD_CYCLES + 400000)
    rng = random.Random(named_seed(name))
    for device in env.dev:
        device.alert_threshold = ALERT_THRESHOLD
    load_ports = [port for port in range(bench.build.ports) if port != LAT_PORT]

    # Two rows of one bank for the hammer, a shared pool for everyone else
    amap = bench.model.map
    hammer = [amap.address(bank_group=1, bank=1, row=row) for row in (0x500, 0x9A0)]
    lines = spread_lines(bench, rng, 192, rows=(0x700, 0x701, 0x702, 0x703))
    await fill_lines(bench.ports[0], hammer + lines, f"{name}-fill")
    for port in load_ports:
        await env.reg_write(f"QOS_BYTE_RATE({port})", 0xFFFF)

    # Throttling off, so the hammer keeps raising alerts for the whole measurement
    throttle = await env.reg_read("THROTTLE")
    await env.reg_write("THROTTLE", throttle & ~(1 << 24))

    # Load first, so the queues are full when the first latency-class read goes
    generators = [HammerTraffic(bench.ports[0], f"{name}-hammer", *hammer, depth=8)]
    for port in load_ports:
        generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines,
                                        depth=16, ids=8))
    tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in generators]
    await ClockCycles(dut.clk, 1000)

    kind = "REFsb" if refsb else "REFab"
    refreshes = refresh_counts(env, kind)
    alerts = sum(len(device.alerts) for device in env.dev)
    probe = PortProbe(dut, LAT_PORT)
    slow = SlowReadLog(bench, probe, lines, hammer)
    latency = LatencyReads(bench.ports[LAT_PORT], f"{name}-lat", lines, write_fraction=0.0,
                           narrow_fraction=0.0, depth=2)
    latency_task = cocotb.start_soon(latency.run(count=10 ** 6))
    await ClockCycles(dut.clk, LOAD_CYCLES)
    latency.stop()
    await latency_task
    probe.stop()
    slow.watch.stop()
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task

    alerts = sum(len(device.alerts) for device in env.dev) - alerts
    hammer_alerts = len(slow.hammer_alerts())
    for start, end, _ in probe.read_log:
        if any(start <= alert.cycle + slow.offset <= end for device in env.dev for alert in device.alerts):
            sample_latency_across_recovery(kind)
            break
    refreshes = refresh_counts(env, kind) - refreshes
    recovery = abo_recovery_cycles(env)
    bound = TARGET_CYCLES + recovery
    worst, address = probe.worst_read
    count = len(probe.read_latencies)
    dut._log.info("%s: %d latency-class reads, worst %d cycles (0x%x), bound %d "
                  "(%d plus recovery %d), %d alerts (%d from the hammer), %d %s\n%s",
                  name, count, worst, address or 0, bound, TARGET_CYCLES, recovery, alerts,
                  hammer_alerts, refreshes, kind, latency_report(bench.model))
    slowest = sorted(probe.read_log, key=lambda item: item[0] - item[1])[:6]
    dut._log.info("%s: slowest reads\n%s", name, "\n".join(slow.describe(*item) for item in slowest))
    await bench.finish()
    assert hammer_alerts > 0, f"the hammer raised none of the {alerts} alerts while the latency-class port was measured"
    assert refreshes > 0, f"no {kind} while the latency-class port was measured"
    assert count > 100, f"only {count} latency-class reads measured"
    assert worst <= bound, f"latency-class read of 0x{address:x} took {worst} cycles, bound {bound}"


@cocotb.test()
async def worst_read_under_mixed_load_refab(dut):
    await worst_read_under_mixed_load(dut, "lat-worst-refab", refsb=False)


@cocotb.test()
async def worst_read_under_mixed_load_refsb(dut):
    await worst_read_under_mixed_load(dut, "lat-worst-refsb", refsb=True)
