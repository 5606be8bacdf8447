"""Latency-class worst read under full mixed load, alerts and refresh."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_cases import seeded
from tb.vt_cover import sample_latency_across_recovery
from tb.vt_env import RFM_COUNTS, only_on
from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch, PortProbe, clock_cycle, line_key
from tb.vt_traffic import (Bench, HammerTraffic, LoopTraffic, RandomTraffic, fill_lines, latency_report,
                           named_seed)

TARGET_CYCLES = 120
ALERT_THRESHOLD = 32
RFM_COUNT_FIELD = 1
LOAD_CYCLES = 24000
LAT_PORT = 1
ABO_WINDOW_CYCLES = 72
POOL_ROWS = (0x700, 0x701, 0x702, 0x703)
HAMMER_ROWS = (0x500, 0x9A0)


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
            self.hammer_closes.add((bank[0], cycle))

    def hammer_alerts(self):
        """Alerts raised by closing a hammered row."""
        return [alert for device in self.env.dev for alert in device.alerts
                if (device.index, alert.cycle - 1 + self.offset) in self.hammer_closes]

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


class PairHammer(HammerTraffic):
    """The two-row hammer with one ID per row, apart from the other hammer's IDs."""

    def __init__(self, driver, name, first, second, first_ident):
        super().__init__(driver, name, first, second, depth=2)
        self.first_ident = first_ident

    def ident(self):
        return self.first_ident + self.issued % 2


class LatencyReads(RandomTraffic):
    """Whole-line reads, each outstanding one on its own ID so that none waits for another."""

    def ident(self):
        return self.issued % 16


def refresh_counts(env, kind):
    return sum(1 for device in env.dev for rank in device.ranks
               for command in rank.refresh_log if command.name == kind)


def index_lines(bench, rng, bank, count, rows):
    """Lines of one bank index of subchannel 0, rank 0, in every bank group."""
    amap = bench.model.map
    found = set()
    while len(found) < count:
        found.add(amap.address(bank_group=rng.randrange(8), bank=bank, row=rng.choice(rows),
                               column=rng.randrange(64)))
    return sorted(found)


def highest_debts(env):
    """Highest debt each rank reached, in refreshes of its mode, keyed (subchannel, rank)."""
    return {(device.index, index): rank.debt_max for device in env.dev for index, rank in enumerate(device.ranks)}


class MixedLoad:
    """One run of the hammer, the random load and the measured latency-class reads."""

    def __init__(self, dut, name, refsb):
        self.dut = dut
        self.name = name
        self.refsb = refsb
        self.kind = "REFsb" if refsb else "REFab"
        self.rng = random.Random(named_seed(name))

    async def start(self, latency_bank=None):
        """Bring up the bench and the load. With `latency_bank` the latency-class port reads that bank index only."""
        dut = self.dut
        name = self.name
        self.bench = bench = await Bench(dut, name).start(ctrl={
            "REFSB_MODE": int(self.refsb), "RFM_COUNT": RFM_COUNT_FIELD, "LAT_EN": 1, "LAT_PORT": LAT_PORT})
        self.env = env = bench.env
        env.watchdog(LOAD_CYCLES + 400000)
        for device in env.dev:
            device.alert_threshold = ALERT_THRESHOLD
        load_ports = [port for port in range(bench.build.ports) if port != LAT_PORT]

        # Two rows of one bank for the hammer of each subchannel, a shared pool for everyone else
        amap = bench.model.map
        pairs = [[amap.address(subchannel=subchannel, bank_group=1, bank=1, row=row) for row in HAMMER_ROWS]
                 for subchannel in range(bench.build.subchannels)]
        self.hammer = hammer = [line for pair in pairs for line in pair]
        pool = spread_lines(bench, self.rng, 192, rows=POOL_ROWS)
        self.lines = pool
        if latency_bank is not None:
            self.lines = index_lines(bench, self.rng, latency_bank, 32, rows=POOL_ROWS)
            pool = sorted(set(pool) | set(self.lines))
        await fill_lines(bench.ports[0], hammer + pool, f"{name}-fill")
        for port in load_ports:
            await env.reg_write(f"QOS_BYTE_RATE({port})", 0xFFFF)

        # Throttling off, so the hammer keeps raising alerts for the whole measurement
        throttle = await env.reg_read("THROTTLE")
        await env.reg_write("THROTTLE", throttle & ~(1 << 24))

        # Load first, so the queues are full when the first latency-class read goes.
        # Each hammer keeps one read of each of its rows in flight, so that
        # every read of it misses and closes the other row.
        self.generators = [PairHammer(bench.ports[0], f"{name}-hammer{subchannel}", *rows, first_ident=2 * subchannel)
                           for subchannel, rows in enumerate(pairs)]
        for port in load_ports:
            self.generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", pool,
                                                 depth=16, ids=8))
        self.tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in self.generators]
        await ClockCycles(dut.clk, 1000)

    async def measure(self, during=None):
        """The measured window, with `during(self)` run alongside it."""
        dut = self.dut
        env = self.env
        bench = self.bench
        self.refreshes = refresh_counts(env, self.kind)
        self.alerts = sum(len(device.alerts) for device in env.dev)
        self.logs = {(device.index, index): len(rank.refresh_log)
                     for device in env.dev for index, rank in enumerate(device.ranks)}
        self.probe = probe = PortProbe(dut, LAT_PORT)
        self.slow = slow = SlowReadLog(bench, probe, self.lines, self.hammer)
        latency = LatencyReads(bench.ports[LAT_PORT], f"{self.name}-lat", self.lines, write_fraction=0.0,
                               narrow_fraction=0.0, depth=2)
        latency_task = cocotb.start_soon(latency.run(count=10 ** 6))
        side_task = cocotb.start_soon(during(self)) if during else None
        await ClockCycles(dut.clk, LOAD_CYCLES)
        if side_task is not None:
            await side_task
        latency.stop()
        await latency_task
        probe.stop()
        slow.watch.stop()
        for generator in self.generators:
            generator.stop()
        for task in self.tasks:
            await task

        self.alerts = sum(len(device.alerts) for device in env.dev) - self.alerts
        self.hammer_alerts = len(slow.hammer_alerts())
        for start, end, _ in probe.read_log:
            if any(start <= alert.cycle + slow.offset <= end for device in env.dev for alert in device.alerts):
                sample_latency_across_recovery(self.kind)
                break
        self.refreshes = refresh_counts(env, self.kind) - self.refreshes
        self.bound = TARGET_CYCLES + abo_recovery_cycles(env)
        self.worst, self.address = probe.worst_read
        self.count = len(probe.read_latencies)

    def window_refreshes(self, subchannel, rank):
        """Refreshes of one rank in the measured window."""
        log = self.env.dev[subchannel].ranks[rank].refresh_log
        return log[self.logs[subchannel, rank]:]

    async def finish(self):
        dut = self.dut
        env = self.env
        debts = highest_debts(env)
        dut._log.info("%s: %d latency-class reads, worst %d cycles (0x%x), bound %d "
                      "(%d plus recovery %d), %d alerts (%d from the hammer), %d %s, highest debt %s "
                      "(POSTPONE %d)\n%s",
                      self.name, self.count, self.worst, self.address or 0, self.bound, TARGET_CYCLES,
                      self.bound - TARGET_CYCLES, self.alerts, self.hammer_alerts, self.refreshes, self.kind,
                      max(debts.values()), env.dev[0].postpone, latency_report(self.bench.model))
        slowest = sorted(self.probe.read_log, key=lambda item: item[0] - item[1])[:6]
        dut._log.info("%s: slowest reads\n%s", self.name, "\n".join(self.slow.describe(*item) for item in slowest))
        await self.bench.finish()

    def check(self):
        assert self.hammer_alerts > 0, (
            f"the hammer raised none of the {self.alerts} alerts while the latency-class port was measured")
        assert self.refreshes > 0, f"no {self.kind} while the latency-class port was measured"
        assert self.count > 100, f"only {self.count} latency-class reads measured"
        assert self.worst <= self.bound, (
            f"latency-class read of 0x{self.address:x} took {self.worst} cycles, bound {self.bound}")


async def worst_read_under_mixed_load(dut, name, refsb):
    load = MixedLoad(dut, name, refsb)
    await load.start()
    await load.measure()
    await load.finish()
    load.check()


@cocotb.test()
async def worst_read_under_mixed_load_refab(dut):
    await worst_read_under_mixed_load(dut, "lat-worst-refab", refsb=False)


@cocotb.test()
async def worst_read_under_mixed_load_refsb(dut):
    await worst_read_under_mixed_load(dut, "lat-worst-refsb", refsb=True)


# Further seeds, one case each, listed in dv/tests/cases/latency_seeds.txt

@seeded("latency_seeds.txt")
async def worst_read_under_mixed_load_refab_seed(dut, seed):
    await worst_read_under_mixed_load(dut, f"lat-worst-refab-seed{seed}", refsb=False)


@seeded("latency_seeds.txt")
async def worst_read_under_mixed_load_refsb_seed(dut, seed):
    await worst_read_under_mixed_load(dut, f"lat-worst-refsb-seed{seed}", refsb=True)


# Drawn seeds on both builds, listed in dv/tests/cases/latency_seeds_drawn.txt

@seeded("latency_seeds_drawn.txt")
async def worst_read_under_mixed_load_refab_drawn_seed(dut, seed):
    await worst_read_under_mixed_load(dut, f"lat-worst-refab-drawn-seed{seed}", refsb=False)


@seeded("latency_seeds_drawn.txt")
async def worst_read_under_mixed_load_refsb_drawn_seed(dut, seed):
    await worst_read_under_mixed_load(dut, f"lat-worst-refsb-drawn-seed{seed}", refsb=True)


# Large build only, listed in dv/tests/cases/latency_seeds_large.txt

@seeded("latency_seeds_large.txt")
@only_on("large")
async def worst_read_under_mixed_load_refab_large_seed(dut, seed):
    await worst_read_under_mixed_load(dut, f"lat-worst-refab-large-seed{seed}", refsb=False)


@seeded("latency_seeds_large.txt")
@only_on("large")
async def worst_read_under_mixed_load_refsb_large_seed(dut, seed):
    await worst_read_under_mixed_load(dut, f"lat-worst-refsb-large-seed{seed}", refsb=True)


# Same-line predecessor. An ordinary port reads line X on row R of bank B and
# the latency-class port reads X one cycle later, so its read chains behind
# the ordinary one, while a miss to another row of B waits to close R. A
# stream of hits to R holds the miss back until it passes AGE_CAP, and the
# pair goes at a sweep of offsets around that cycle. No PRE or ACT to B may
# come between the two RDs of X.

SAME_LINE_AGE_CAP = 64
SAME_LINE_OFFSETS = range(SAME_LINE_AGE_CAP - 16, SAME_LINE_AGE_CAP + 16)
SAME_LINE_SETTLE = 48
SAME_LINE_MIN_TRIALS = 4

# AR handshake to insert of a latency-class read that is granted at once:
# the port front end, the grant cycle and the insert. The two cycles added
# where it is used cover the sampling edges of the probes.
INSERT_CYCLES = 6 + 1 + 1


class RowHits(LoopTraffic):
    """Reads of one row on IDs 4 to 7, clear of the IDs of the pair and the miss."""

    def ident(self):
        return 4 + self.issued % 4


class SameLineTrial:
    """The port and command-slot events of one offset of the sweep."""

    def __init__(self, offset, start, end):
        self.offset = offset
        self.start = start
        self.end = end

    def _ar(self, probe, address):
        (start, end), = [(start, end) for start, end, logged in probe.read_log
                         if logged == address and self.start <= start <= self.end]
        return start, end

    def _rds(self, events, key):
        return [cycle for kind, cycle, seen in events
                if kind == "RD" and seen == key and self.start <= cycle <= self.end]

    def classify(self, events, probes, places, return_cycles):
        """Which RD of X is whose, and what came to the bank between them."""
        self.first_ar, _ = self._ar(probes["ordinary"], places["line"])
        self.lat_ar, lat_end = self._ar(probes["lat"], places["line"])
        self.miss_ar, _ = self._ar(probes["miss"], places["miss"])
        self.latency = lat_end - self.lat_ar
        self.rds = self._rds(events, places["line key"])
        miss_rds = self._rds(events, places["miss key"])
        self.miss_rd = miss_rds[0] if miss_rds else None
        self.lat_rd = lat_end - return_cycles
        self.paired = len(self.rds) == 2 and self.lat_rd in self.rds
        self.after_first = self.paired and self.lat_rd == self.rds[1]
        self.queued = self.after_first and self.rds[0] >= self.lat_ar + INSERT_CYCLES + 2
        self.refresh = []
        self.closes = []
        self.aged = False
        if not self.after_first:
            return
        first_rd = self.rds[0]
        bank = places["line key"][:4]
        self.aged = (self.miss_rd is not None and self.miss_rd > first_rd
                     and first_rd >= self.miss_ar + INSERT_CYCLES + SAME_LINE_AGE_CAP)
        self.refresh = [cycle for kind, cycle, key in events
                        if kind == "PREab" and key[:2] == bank[:2] and first_rd < cycle <= self.lat_rd]
        self.closes = [(kind, cycle, key[4]) for kind, cycle, key in events
                       if kind in ("PRE", "ACT") and key[:4] == bank and first_rd < cycle <= self.lat_rd]

    @property
    def covered(self):
        return self.queued and self.aged and not self.refresh

    @property
    def closed(self):
        return self.queued and bool(self.closes) and not self.refresh

    def describe(self):
        rds = ", ".join(f"{rd - self.lat_ar:+d}" for rd in self.rds)
        line = (f"offset {self.offset}: ARs {self.first_ar - self.miss_ar:+d} (ordinary) and "
                f"{self.lat_ar - self.miss_ar:+d} (latency class) from the miss's, RDs of X at {rds} from "
                f"the latency-class AR, latency {self.latency}")
        if not self.after_first:
            return line + ", latency-class RD first"
        first_rd = self.rds[0]
        miss = "none" if self.miss_rd is None else f"{self.miss_rd - first_rd:+d}"
        closes = ", ".join(f"{kind} {cycle - first_rd:+d}" + (f" 0x{row:x}" if kind == "ACT" else "")
                           for kind, cycle, row in self.closes) or "none"
        refresh = f", PREab {self.refresh}" if self.refresh else ""
        return f"{line}; from the first RD: bank PRE/ACT {closes}, miss RD {miss}{refresh}"


@cocotb.test()
async def same_line_predecessor_keeps_row(dut):
    name = "lat-same-line"
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_COUNT_FIELD, "LAT_EN": 1, "LAT_PORT": LAT_PORT})
    env = bench.env
    env.watchdog(1000 * len(SAME_LINE_OFFSETS) + 40000)
    await env.reg_write("AGE_CAP", SAME_LINE_AGE_CAP)
    others = [port for port in range(bench.build.ports) if port != LAT_PORT]
    ordinary, miss_port, hit_port = others[0], others[1 % len(others)], others[2 % len(others)]

    # Rows 0x640 and 0x660 share the bits that the bank hash takes
    amap = bench.model.map
    bank = dict(subchannel=0, rank=0, bank_group=2, bank=3)
    line = amap.address(row=0x640, column=17, **bank)
    miss = amap.address(row=0x660, column=5, **bank)
    hits = [amap.address(row=0x640, column=column, **bank) for column in range(64) if column != 17]
    lone = amap.address(bank_group=5, bank=0, row=0x123)
    places = {"line": line, "miss": miss, "line key": line_key(env, line), "miss key": line_key(env, miss)}
    assert places["miss key"][:4] == places["line key"][:4] and places["miss key"][4] != places["line key"][4], (
        "the miss is not on another row of the line's bank")
    await fill_lines(bench.ports[0], [line, miss, lone] + hits, f"{name}-fill")

    events = []
    watch = ColumnWatch(env, lambda kind, cycle, key: events.append((kind, cycle, key)), rows=True)
    probes = {"ordinary": PortProbe(dut, ordinary), "lat": PortProbe(dut, LAT_PORT)}
    probes["miss"] = probes["ordinary"] if miss_port == ordinary else PortProbe(dut, miss_port)

    # RD to last R beat of a latency-class read with the port to itself
    await bench.ports[LAT_PORT].read(lone)
    lone_rd = [cycle for kind, cycle, key in events if kind == "RD" and key == line_key(env, lone)]
    return_cycles = probes["lat"].read_log[-1][1] - lone_rd[-1]

    stream = RowHits(bench.ports[hit_port], f"{name}-hits", hits, depth=16)
    stream_task = cocotb.start_soon(stream.run(count=10 ** 6))
    await ClockCycles(dut.clk, SAME_LINE_SETTLE)
    trials = []
    for offset in SAME_LINE_OFFSETS:
        start = clock_cycle()
        requests = [bench.ports[miss_port].issue_read(miss, ident=1)]
        await ClockCycles(dut.clk, offset)
        requests.append(bench.ports[ordinary].issue_read(line, ident=0))
        await ClockCycles(dut.clk, 1)
        requests.append(bench.ports[LAT_PORT].issue_read(line, ident=0))
        for request in requests:
            await request.wait()
        trials.append(SameLineTrial(offset, start, clock_cycle()))
        await ClockCycles(dut.clk, SAME_LINE_SETTLE)
    stream.stop()
    await stream_task
    watch.stop()
    for probe in probes.values():
        probe.stop()

    for trial in trials:
        trial.classify(events, probes, places, return_cycles)
    covered = [trial for trial in trials if trial.covered]
    closed = [trial for trial in trials if trial.closed]
    worst = max(trials, key=lambda trial: trial.latency)
    bound = TARGET_CYCLES + abo_recovery_cycles(env)
    dut._log.info("%s: %d offsets, %d with the latency-class read queued behind the ordinary RD and the "
                  "miss aged and queued, %d with the row closed in between, worst latency %d against %d, "
                  "RD to last beat %d\n%s", name, len(trials), len(covered), len(closed), worst.latency,
                  bound, return_cycles, "\n".join(trial.describe() for trial in trials))
    await bench.finish()
    unpaired = "\n".join(trial.describe() for trial in trials if not trial.paired)
    assert not unpaired, f"offsets without two RDs of X, one of them the latency-class read's:\n{unpaired}"
    closes = "\n".join(trial.describe() for trial in closed)
    assert not closed, f"bank closed between a latency-class read's predecessor RD and its own RD:\n{closes}"
    assert worst.latency <= bound, f"latency-class read took {worst.latency} cycles, bound {bound}"
    assert len(covered) >= SAME_LINE_MIN_TRIALS, (
        f"only {len(covered)} offsets put an aged miss against a queued latency-class read's row")
