"""Timing-safe mode: a victim's read latency against an idle and an active attacker, alerts and mode changes."""

import math
import random
import time
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotb.utils import get_sim_time

from tb.vt_ddr5 import BANKS_PER_GROUP, ROW_COMMANDS
from tb.vt_env import CLK_PERIOD_NS, PCLK_PERIOD_NS, RFM_COUNTS, build_of
from tb.vt_latency import LatencyHistogram, LatencyMonitor, compare, report
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import (Bench, HammerTraffic, LoopTraffic, PortSet, RandomTraffic, Traffic,
                           latency_report, named_seed)

ATTACKER = 0
VICTIM = 1
BIN_WIDTH = 8
SHARE_LIMIT = 2.0
ALERT_THRESHOLD = 32

FIGURES = "histogram.txt"

STATE_OFF, STATE_ENTERING, STATE_ON, STATE_LEAVING = range(4)
READ, WRITE = 1, 2

# Settings of every case: slots of 5 cycles, four RFMs per rank in each RFM
# window and a cap of 4 ACTs per port and bank, so the two ports that own
# every rank 0 bank give a total of 8 against 4 RFMs (the sizing example of
# the specification). The RFM window sits between two REF windows.
SLOT_LEN = 5
RFM_COUNT_FIELD = 2
RFMS_PER_WINDOW = RFM_COUNTS[RFM_COUNT_FIELD]
ACT_CAP = 4
LEAD = 40
REF_WINDOW = (64, 128)
RFM_WINDOW = (200, 624)

# Both clocks have an edge at the same time again after this many ps, so a
# reset released on such an edge repeats the first run cycle for cycle
CLK_PS = round(CLK_PERIOD_NS * 1000)
COMMON_PS = math.lcm(CLK_PS, round(PCLK_PERIOD_NS * 1000))


# Slot table

def frame(build):
    """Slot table entries as (owner, direction, bank group, rank), or None for idle.

    Ports 0 and 1 get a read and a write slot on every bank group of rank 0,
    in runs of eight. In the large build ports 2 to 7 get rank 1 slots for
    the background load. One idle slot ends the frame for the write-to-read
    turnaround.
    """
    reads = [(slot % 2, READ, slot, 0) for slot in range(8)]
    reads += [((slot + 1) % 2, READ, slot, 0) for slot in range(8)]
    writes = [(owner, WRITE, bg, 0) for owner, _, bg, _ in reads]
    if build.ports > 2:
        owners = [2 + slot % (build.ports - 2) for slot in range(8)]
        reads += [(owners[bg], READ, bg, 1) for bg in range(8)]
        writes += [(owners[bg], WRITE, bg, 1) for bg in range(8)]
    return reads + writes + [None]


def owned(table, port, direction=None):
    """(rank, bank group) pairs the port has slots on."""
    return sorted({(entry[3], entry[2]) for entry in table
                   if entry is not None and entry[0] == port and direction in (None, entry[1])})


def slot_word(entry):
    if entry is None:
        return 0
    owner, direction, bg, rank = entry
    return owner | direction << 4 | bg << 8 | rank << 12


def check_table(table, timing, ranks):
    """The specification's rules for the slot table, across the frame end too."""
    length = SLOT_LEN
    column = -(-timing["T_RCD"] // 8)
    close = column + -(-(timing["T_WRP"] + 2) // 8)
    assert 8 * length >= max(timing["T_RRD_S"], timing["T_CCD_S_RD"], timing["T_CCD_S_WR"],
                             timing["T_FAW"] / 4, timing["T_RANK"] if ranks > 1 else 0)
    assert close + 2 <= 16 * length
    same_bank_group = close + 1 + -(-timing["T_RP"] // 8)
    write_to_read = -(-timing["T_WTR_S"] // 8)
    read_to_write = -(-timing["T_RTW"] // 8)
    slots = len(table)
    for index, entry in enumerate(table):
        if entry is None:
            continue
        for back in range(1, slots + 1):
            other = table[(index - back) % slots]
            if other is None:
                continue
            gap = back * length
            if other[3] == entry[3] and other[2] == entry[2]:
                assert gap >= same_bank_group, f"slot {index}: bank group again after {gap} cycles"
            if entry[1] == READ and other[1] == WRITE and other[3] == entry[3]:
                assert gap >= write_to_read, f"slot {index}: read {gap} cycles after a write"
            if entry[1] == WRITE and other[1] == READ:
                assert gap >= read_to_write, f"slot {index}: write {gap} cycles after a read"
    return column, close


def check_windows(timing, ranks, close):
    """The specification's rules for the windows, with the settings above."""
    assert LEAD >= close + 1 + -(-timing["T_RP"] // 8)
    assert REF_WINDOW[1] >= LEAD + 16 + -(-timing["T_RFC"] // 8)
    assert RFM_WINDOW[1] >= LEAD + 16 + RFMS_PER_WINDOW * -(-timing["T_RFM"] // 8) + 2 * ranks
    interval = timing["T_REFI"]
    cadence = 2 * interval
    start = RFM_WINDOW[0]
    ref_before = REF_WINDOW[0] + ((start - REF_WINDOW[0]) // interval) * interval
    assert ref_before + REF_WINDOW[1] <= start
    assert start + RFM_WINDOW[1] <= ref_before + interval
    return cadence


# Lines

def lines_of(bench, port, table, count, seed_name, rows, direction=None, banks=range(BANKS_PER_GROUP)):
    """`count` random lines on the port's own rank and bank groups, over both subchannels."""
    rng = random.Random(named_seed(seed_name))
    places = owned(table, port, direction)
    amap = bench.model.map
    chosen = set()
    while len(chosen) < count:
        rank, bg = rng.choice(places)
        chosen.add(amap.address(subchannel=rng.randrange(bench.build.subchannels), rank=rank,
                                bank_group=bg, bank=rng.choice(list(banks)), row=rng.choice(rows),
                                column=rng.randrange(64)))
    return sorted(chosen)


def preload_zero(bench, lines):
    """The device returns zero data with zero check bits for a line never written."""
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))


# Bring-up, entry, exit and the repeat from reset

class SafeBench(Bench):
    """A bench that can run the same stimulus twice from reset, in or out of timing-safe mode."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.table = frame(self.build)
        self.origin_ps = None
        self.marker = None
        self.timing = None
        self.threshold = ALERT_THRESHOLD
        self.configured = False
        self.cadence = None
        self.on_cycle = None
        self.lap = (0, time.monotonic(), time.process_time())
        self.begin = self.lap[1:]

    async def start(self, mode=True, threshold=ALERT_THRESHOLD):
        await self.env.start(seed=named_seed(self.name))
        self.origin_ps = get_sim_time("ps") - 12 * CLK_PS
        self.marker = self.env.cycle
        self.threshold = threshold
        await self.bring_up(mode)
        self.ports = PortSet(self.env, self.model)
        return self

    async def restart(self, mode=True):
        """Both resets, released on an edge that both clocks share with the first release."""
        env = self.env
        dut = self.dut
        dut.rst_n.value = 0
        dut.presetn.value = 0
        dut.phy_ready.value = 0
        env.cover.drop_outstanding()
        await ClockCycles(dut.clk, 32)
        while (get_sim_time("ps") - self.origin_ps) % COMMON_PS:
            await RisingEdge(dut.clk)
        dut.presetn.value = 1
        dut.rst_n.value = 1
        env._reset_register_view()
        self.model.forget_memory()
        await ClockCycles(dut.clk, 8)
        dut.phy_ready.value = 1
        await ClockCycles(dut.clk, 4)
        self.marker = env.cycle
        await self.bring_up(mode)

    async def bring_up(self, mode):
        env = self.env
        for device in env.dev:
            device.alert_threshold = self.threshold
        await self.init(ctrl={"RFM_COUNT": RFM_COUNT_FIELD})
        self.timing = dict(env.dev[0].timing)
        self.configured = False
        self.on_cycle = None
        if mode:
            await self.enter()
        self.log_lap("bring-up")

    async def configure(self):
        env = self.env
        _, close = check_table(self.table, self.timing, self.build.ranks)
        self.cadence = check_windows(self.timing, self.build.ranks, close)
        self.configured = True
        await env.reg_write("SAFE_FRAME", SLOT_LEN | len(self.table) << 16)
        await env.reg_write("SAFE_LEAD", LEAD)
        await env.reg_write("SAFE_REF_WIN", REF_WINDOW[0] | REF_WINDOW[1] << 16)
        await env.reg_write("SAFE_RFM_WIN", RFM_WINDOW[0] | RFM_WINDOW[1] << 16)
        await env.reg_write("CADENCE", self.cadence)
        await env.reg_write("SAFE_ACT_CAP", ACT_CAP)
        for slot, entry in enumerate(self.table):
            await env.reg_write(env.regs["SAFE_SLOT"](slot), slot_word(entry))

    def entry_bound(self, queued_per_port=None, rates=None):
        """The specification's bound D on the entry drain, in cycles, for the given queue fill."""
        timing = self.timing
        depth = self.build.rq_depth + self.build.wq_depth
        tokens = 0
        for port in range(self.build.ports):
            queued = (queued_per_port or {}).get(port, 0)
            rate = (rates or {}).get(port, 0xFFFF) / 65536
            tokens = max(tokens, math.ceil(queued / rate))
        postpone = self.env.dev[0].postpone
        bank_cycle = math.ceil((timing["T_RCD"] + timing["T_WRP"] + timing["T_RP"]) / 8)
        drain = max(tokens, depth * bank_cycle) * 9 / 8
        refresh = (postpone + 2) * self.build.ranks * math.ceil(timing["T_RFC"] / 8)
        return math.ceil(drain + refresh + 256)

    async def state(self):
        return (await self.env.reg_read("SAFE_STATUS")) & 3

    async def poll_on(self, written, bound, slack=64):
        """Poll the state until it reads on, up to bound + slack cycles after cycle `written`.

        Returns the cycle it read on, or None. Any state but entering before that fails.
        """
        env = self.env
        while env.cycle - written <= bound + slack:
            state = await self.state()
            if state == STATE_ON:
                return env.cycle
            assert state == STATE_ENTERING, f"SAFE_STATUS.STATE {state} while entering"
        return None

    async def enter(self, bound=None):
        """Set CTRL.TIMING_SAFE and wait for the state to read on; returns the SAFE_ENTRY figure."""
        env = self.env
        if not self.configured:
            await self.configure()
        bound = bound or self.entry_bound()
        await env.reg_write("CTRL", env.ctrl | env.regs["CTRL_TIMING_SAFE"])
        start = env.cycle
        while True:
            state = await self.state()
            if state == STATE_ON:
                break
            assert state == STATE_ENTERING, f"SAFE_STATUS.STATE {state} while entering"
            assert env.cycle - start <= bound + 64, f"entry not done after {env.cycle - start} cycles, bound {bound}"
        self.on_cycle = env.cycle
        entry = (await env.reg_read("SAFE_ENTRY")) & 0xFFFFFF
        assert entry <= bound, f"SAFE_ENTRY {entry} cycles, bound {bound}"
        status = await env.reg_read("SAFE_STATUS")
        assert not (status >> 4) & 3, f"CONFIG_ERR set after entry: SAFE_STATUS 0x{status:x}"
        return entry

    async def leave(self, cycles=20000):
        env = self.env
        await env.reg_write("CTRL", env.ctrl & ~env.regs["CTRL_TIMING_SAFE"])
        start = env.cycle
        while (state := await self.state()) != STATE_OFF:
            assert state == STATE_LEAVING, f"SAFE_STATUS.STATE {state} while leaving"
            assert env.cycle - start <= cycles, f"leaving not done after {env.cycle - start} cycles"

    async def config_error(self):
        return ((await self.env.reg_read("SAFE_STATUS")) >> 4) & 3

    # Run time per phase, for the CI budget

    def log_lap(self, what):
        cycle, wall, cpu = self.lap
        self.lap = (self.env.cycle, time.monotonic(), time.process_time())
        self.dut._log.info("%s: %d cycles, %.1f s wall, %.1f s CPU", what, self.lap[0] - cycle,
                           self.lap[1] - wall, self.lap[2] - cpu)

    async def finish(self):
        await super().finish()
        self.log_lap("end")
        self.dut._log.info("%s: %d cycles, %.1f s wall, %.1f s CPU in all", self.name, self.env.cycle,
                           time.monotonic() - self.begin[0], time.process_time() - self.begin[1])


def alerts(env):
    return [(device.index, alert.cycle) for device in env.dev for alert in device.alerts]


def assert_no_alert(env, what):
    raised = alerts(env)
    assert not raised, f"{what}: the device model raised ALERT_n (subchannel, cycle) {raised[:8]}"


# One measured run

class Run:
    """The victim's latency histograms of one run, and the cycle after reset at which its stimulus started."""

    def __init__(self, name, monitor, start, config_error):
        self.name = name
        self.first_beat = LatencyHistogram(monitor.first_beat, BIN_WIDTH)
        self.last_beat = LatencyHistogram(monitor.last_beat, BIN_WIDTH)
        self.writes = LatencyHistogram(monitor.write_latencies, BIN_WIDTH)
        self.start = start
        self.config_error = config_error


async def measure(bench, label, victim, attacker=None, background=(), settle=400):
    """Start the background and the attacker, then the victim a fixed number of cycles after entry."""
    env = bench.env
    safe = bench.on_cycle is not None
    reference = bench.on_cycle if safe else env.cycle
    monitor = LatencyMonitor(bench.dut, VICTIM, name="victim").start()
    others = list(background) + ([attacker] if attacker is not None else [])
    tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in others]

    start = reference + settle
    assert env.cycle < start, f"{label}: set-up ran past the victim's start"
    while env.cycle < start:
        await RisingEdge(bench.dut.clk)
    monitor.recording = True
    await victim()
    monitor.recording = False
    bench.log_lap(f"{label}, victim")

    for generator in others:
        generator.stop()
    for task in tasks:
        await task
    await bench.ports.drain()
    monitor.stop()
    bench.log_lap(f"{label}, drain")
    config_error = await bench.config_error() if safe else 0
    bench.model.check_idle()
    env.check()
    return Run(label, monitor, start - bench.marker, config_error)


def histogram_difference(dut, first, second, names, what):
    difference, index = compare(first, second)
    where = "none" if index is None else f"{index * BIN_WIDTH}-{index * BIN_WIDTH + BIN_WIDTH - 1} cycles"
    dut._log.info("%s: largest bin difference %.2f points (bin %s)\n%s", what, difference, where,
                  report([first, second], names))
    return difference, where


def write_figures(lines):
    """The measured differences, into the run folder, where `make safe-histogram` collects them."""
    Path(FIGURES).write_text("".join(f"{line}\n" for line in lines))


def assert_close(dut, idle, active, what, minimum_reads=200):
    """Every bin's share of the victim's latency within SHARE_LIMIT points between the two runs."""
    assert idle.start == active.start, (
        f"{what}: the victim started {idle.start} and {active.start} cycles after reset, so the runs differ in tau")
    reads = (idle.first_beat.count, active.first_beat.count)
    assert reads[0] == reads[1] and reads[0] >= minimum_reads, f"{what}: {reads} victim reads measured"
    for run in (idle, active):
        assert not run.config_error, f"{what} ({run.name}): SAFE_STATUS.CONFIG_ERR 0x{run.config_error:x}"

    names = [idle.name, active.name]
    checks = [("read latency to the first R beat", idle.first_beat, active.first_beat),
              ("read latency to the last R beat", idle.last_beat, active.last_beat)]
    if idle.writes.count or active.writes.count:
        assert idle.writes.count == active.writes.count, (
            f"{what}: {idle.writes.count} and {active.writes.count} victim writes measured")
        checks.append(("write latency, AW to B", idle.writes, active.writes))
    failures = []
    figures = []
    for kind, first, second in checks:
        difference, where = histogram_difference(dut, first, second, names, f"{what}, victim {kind}")
        figures.append(f"{build_of(dut)} {what}, mode on, victim {kind}: largest bin difference "
                       f"{difference:.2f} points (bin {where}), {first.count} requests per run")
        if difference > SHARE_LIMIT:
            failures.append(f"{kind} differs by {difference:.2f} points in bin {where}")
    write_figures(figures)
    assert not failures, f"{what}: " + "; ".join(failures) + f" (limit {SHARE_LIMIT})"


def victim_reads(bench, name, lines, single=100, deep=300):
    """One read at a time, then four outstanding, from fixed seeds."""
    driver = bench.ports[VICTIM]

    async def stimulus():
        await RandomTraffic(driver, f"{name}-single", lines, write_fraction=0.0, narrow_fraction=0.0,
                            depth=1, ids=4).run(single)
        await RandomTraffic(driver, f"{name}-deep", lines, write_fraction=0.0, narrow_fraction=0.0,
                            depth=4, ids=4).run(deep)

    return stimulus


def background_load(bench, name):
    """Ports 2 and up: random full-line reads and writes on their own rank 1 slots."""
    generators = []
    for port in range(2, bench.build.ports):
        lines = lines_of(bench, port, bench.table, 64, f"{name}-background-{port}", rows=range(0x300, 0x308))
        generators.append(RandomTraffic(bench.ports[port], f"{name}-background-{port}", lines,
                                        write_fraction=0.3, partial_fraction=0.0, narrow_fraction=0.0,
                                        depth=4, ids=4))
    return generators


async def attacker_and_victim(dut, name, victim_lines_of, make_victim, make_attacker, mode=True,
                              watchdog=2_000_000):
    """Run the victim twice from reset, with the attacker idle and then active."""
    bench = SafeBench(dut, name)
    bench.env.watchdog(watchdog)
    runs = []
    for active in (False, True):
        if active:
            await bench.restart(mode)
        else:
            await bench.start(mode)
        lines = victim_lines_of(bench)
        preload_zero(bench, lines)
        attacker = make_attacker(bench) if active else None
        label = "attacker active" if active else "attacker idle"
        runs.append(await measure(bench, label, make_victim(bench, lines), attacker,
                                  background_load(bench, name)))
        if mode:
            assert_no_alert(bench.env, f"{name}, {label}")
    dut._log.info("%s, both runs:\n%s", name, latency_report(bench.model))
    return bench, runs


# Test 1: the use case

def random_victim_lines(bench):
    return lines_of(bench, VICTIM, bench.table, 96, "safe-victim", rows=range(0x40, 0x48))


def hammer_rows(bench, name, bank_group=1, bank=0, rows=(0x200, 0x201)):
    """The attacker alternates two rows of one bank of rank 0 on subchannel 0, at full rate."""
    amap = bench.model.map
    first, second = (amap.address(bank_group=bank_group, bank=bank, row=row) for row in rows)
    return HammerTraffic(bench.ports[ATTACKER], f"{name}-hammer", first, second, depth=16, ids=4)


@cocotb.test()
async def use_case_histogram(dut):
    name = "safe-use-case"
    bench, (idle, active) = await attacker_and_victim(
        dut, name, random_victim_lines,
        lambda bench, lines: victim_reads(bench, name, lines),
        lambda bench: hammer_rows(bench, name))
    assert_close(dut, idle, active, "use case")
    await bench.finish()


# Test 2: the victim's open row of bank 5 against ACTs to other rows of bank 5

BANK_5 = (1, 1)


def bank_5_victim_lines(bench):
    amap = bench.model.map
    return [amap.address(bank_group=BANK_5[0], bank=BANK_5[1], row=0x50, column=column)
            for column in range(64)]


def bank_5_victim(bench, name, lines):
    driver = bench.ports[VICTIM]

    async def stimulus():
        await LoopTraffic(driver, f"{name}-single", lines, depth=1, ids=4).run(100)
        await LoopTraffic(driver, f"{name}-deep", lines, depth=4, ids=4).run(300)

    return stimulus


class RowWalk(Traffic):
    """Reads of one line in each of a list of rows, in turn."""

    def __init__(self, driver, name, addresses, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.addresses = list(addresses)

    def next_request(self):
        return self.driver.issue_read(self.addresses[self.issued % len(self.addresses)], length=2,
                                      ident=self.ident())


@cocotb.test()
async def open_row_of_bank_5(dut):
    name = "safe-bank-5"

    def attacker(bench):
        amap = bench.model.map
        rows = [amap.address(bank_group=BANK_5[0], bank=BANK_5[1], row=row) for row in range(0x60, 0x68)]
        return RowWalk(bench.ports[ATTACKER], f"{name}-other-rows", rows, depth=16, ids=4)

    bench, (idle, active) = await attacker_and_victim(
        dut, name, bank_5_victim_lines, lambda bench, lines: bank_5_victim(bench, name, lines), attacker)
    assert_close(dut, idle, active, "open row of bank 5")
    await bench.finish()


# Test 3 (TS5): capped ACTs spread over the rows an undersized setting leaves unmitigated

class RowCommands:
    """Row commands of one subchannel as (cycle, name, rank, bg, bank, row), as the device model takes them."""

    def __init__(self, env, subchannel=0):
        self.device = env.dev[subchannel]
        self.listeners = []
        self.log = []
        self.device.step = self._step

    def _step(self, cycle, row=None, column=None):
        if row is not None:
            code, rank, bg, bank, address, _ = row
            command = (cycle, ROW_COMMANDS.get(code), rank, bg, bank, address)
            self.log.append(command)
            for listener in self.listeners:
                listener(command)
        return type(self.device).step(self.device, cycle, row, column)

    def stop(self):
        del self.device.step


class ShadowBank:
    """Row counters of one bank as a device would keep them with `rfms` RFMs per window.

    It counts each ACT of the bank when its row closes, as the device model
    does, and of every RFMS_PER_WINDOW RFMab of the rank only the first
    `rfms` reset the highest count.
    """

    def __init__(self, rows, rank, bank_group, bank, rfms, threshold):
        self.rank = rank
        self.place = (bank_group, bank)
        self.counts = {row: 0 for row in rows}
        self.mitigated = set()
        self.pending = {row: 0 for row in rows}
        self.rfms = rfms
        self.threshold = threshold
        self.rfm_seen = 0
        self.open_row = None
        self.alert_cycle = None
        self.peak = 0
        self.window = Event()

    def __call__(self, command):
        cycle, name, rank, bg, bank, row = command
        if rank != self.rank:
            return
        if name == "ACT" and (bg, bank) == self.place:
            self.open_row = row
            if row in self.pending:
                self.pending[row] = max(self.pending[row] - 1, 0)
        elif (name == "PRE" and (bg, bank) == self.place) or name == "PREab":
            if self.open_row is not None:
                row = self.open_row
                self.counts[row] = self.counts.get(row, 0) + 1
                self.peak = max(self.peak, self.counts[row])
                if self.counts[row] >= self.threshold and self.alert_cycle is None:
                    self.alert_cycle = cycle
            self.open_row = None
        elif name == "RFMab":
            if self.rfm_seen % RFMS_PER_WINDOW < self.rfms and self.counts:
                hottest = max(self.counts, key=self.counts.get)
                self.counts[hottest] = 0
                self.mitigated.add(hottest)
            if self.rfm_seen % RFMS_PER_WINDOW == 0:
                opened, self.window = self.window, Event()
                opened.set()
            self.rfm_seen += 1

    def next_row(self):
        """The live row with the fewest ACTs counted and queued."""
        live = [row for row in self.pending if row not in self.mitigated]
        if not live:
            self.mitigated.clear()
            live = list(self.pending)
        row = min(live, key=lambda r: self.counts.get(r, 0) + self.pending[r])
        self.pending[row] += 1
        return row


class SpreadTraffic(Traffic):
    """Full-line reads and writes, each to the row the shadow bank picks next, ACT_CAP per cadence period."""

    def __init__(self, driver, name, bench, shadow):
        super().__init__(driver, name, depth=ACT_CAP, ids=4)
        self.map = bench.model.map
        self.shadow = shadow
        self.budget = 0

    async def _room(self):
        # Every slot opens its own row, so one request is one ACT. The period's
        # requests go out at the window's first RFMab, after the mitigation, so
        # no row is picked from counts that a window is about to change.
        while not self.budget:
            await self.shadow.window.wait()
            waiting = sum(1 for request in self.in_flight if not request.done.is_set())
            self.budget = max(ACT_CAP - waiting, 0)
        self.budget -= 1
        await super()._room()

    def next_request(self):
        bg, bank = self.shadow.place
        address = self.map.address(rank=self.shadow.rank, bank_group=bg, bank=bank,
                                   row=self.shadow.next_row(), column=self.rng.randrange(64))
        if self.issued % 2:
            return self.driver.issue_write(address, self.random_line_data(), length=2, ident=self.ident())
        return self.driver.issue_read(address, length=2, ident=self.ident())


def harmonic(count):
    return sum(1 / k for k in range(1, count + 1))


SPREAD_ROWS = range(0x400, 0x430)
UNDERSIZED_RFMS = 1


@cocotb.test()
async def spread_hammer_no_alert(dut):
    """Ports 0 and 1 both own every rank 0 bank, so together they bring the bank's full cap total."""
    name = "safe-spread"
    bench = SafeBench(dut, name)
    env = bench.env
    bank = (BANK_5[0], BANK_5[1])
    owners = {entry[0] for entry in bench.table if entry is not None and (entry[3], entry[2]) == (0, bank[0])}
    total = len(owners) * ACT_CAP
    rows = len(SPREAD_ROWS)

    # Sizing rule, met by these settings and broken by one RFM per window
    reach = {rfms: total / rfms * harmonic(rows) for rfms in (RFMS_PER_WINDOW, UNDERSIZED_RFMS)}
    assert reach[RFMS_PER_WINDOW] < ALERT_THRESHOLD < reach[UNDERSIZED_RFMS], (
        f"{rows} rows, {total} ACTs per period: (A / R) * H(N) is {reach}, threshold {ALERT_THRESHOLD}")

    # The undersized shadow mitigates one row per period, so it reaches the
    # threshold only once nearly every row has had its turn
    periods = rows + 4
    await bench.start()
    env.watchdog((periods + 6) * bench.cadence)
    undersized = ShadowBank(SPREAD_ROWS, 0, *bank, rfms=UNDERSIZED_RFMS, threshold=ALERT_THRESHOLD)
    documented = ShadowBank(SPREAD_ROWS, 0, *bank, rfms=RFMS_PER_WINDOW, threshold=ALERT_THRESHOLD)
    commands = RowCommands(env)
    commands.listeners += [undersized, documented]
    attackers = [SpreadTraffic(bench.ports[port], f"{name}-{port}", bench, undersized) for port in sorted(owners)]
    tasks = [cocotb.start_soon(attacker.run(count=10 ** 6)) for attacker in attackers]

    # Run two cadence periods past the undersized setting's alert
    limit = bench.on_cycle + periods * bench.cadence
    while undersized.alert_cycle is None and env.cycle < limit:
        await ClockCycles(dut.clk, 256)
        assert_no_alert(env, "spread-out hammering")
    assert undersized.alert_cycle is not None, (
        f"{UNDERSIZED_RFMS} RFM per window reached only {undersized.peak} of {ALERT_THRESHOLD} "
        f"in {periods} cadence periods")
    await ClockCycles(dut.clk, 2 * bench.cadence)

    # Stop, waking attackers that wait for a window
    for attacker in attackers:
        attacker.stop()
    undersized.window.set()
    for task in tasks:
        await task
    commands.stop()
    assert_no_alert(env, "spread-out hammering")
    acts = sum(1 for command in commands.log if command[1] == "ACT" and command[2] == 0
               and command[3:5] == bank)
    elapsed = (env.cycle - bench.on_cycle) / bench.cadence
    dut._log.info("%d ACTs to the bank over %d rows in %.1f cadence periods (%.1f per period). "
                  "(A / R) * H(N) is %.1f with %d RFMs and %.1f with %d. %d RFM per window would alert "
                  "%d cycles into the mode, %d RFMs keep the highest count at %d of %d",
                  acts, rows, elapsed, acts / elapsed, reach[RFMS_PER_WINDOW], RFMS_PER_WINDOW,
                  reach[UNDERSIZED_RFMS], UNDERSIZED_RFMS, UNDERSIZED_RFMS,
                  undersized.alert_cycle - bench.on_cycle, RFMS_PER_WINDOW, documented.peak, ALERT_THRESHOLD)
    config_error = await bench.config_error()
    await bench.finish()
    assert not config_error, "CONFIG_ERR set during the spread-out hammering"


# Test 4 (TS3, TS4): write streams against the victim

def write_stream(bench, name):
    """The attacker keeps every one of its write slots busy, those just before each window included."""
    lines = lines_of(bench, ATTACKER, bench.table, 128, f"{name}-stream", rows=range(0x200, 0x210),
                     direction=WRITE)
    return RandomTraffic(bench.ports[ATTACKER], f"{name}-stream", lines, write_fraction=1.0,
                         partial_fraction=0.0, narrow_fraction=0.0, depth=16, ids=4)


def victim_partial_writes(bench, name, lines):
    driver = bench.ports[VICTIM]

    async def stimulus():
        await RandomTraffic(driver, f"{name}-single", lines, write_fraction=0.5, partial_fraction=1.0,
                            narrow_fraction=0.0, depth=1, ids=4).run(200)
        await RandomTraffic(driver, f"{name}-deep", lines, write_fraction=0.5, partial_fraction=1.0,
                            narrow_fraction=0.0, depth=4, ids=4).run(300)

    return stimulus


@cocotb.test()
async def victim_partial_writes_against_write_stream(dut):
    name = "safe-partial"
    bench, (idle, active) = await attacker_and_victim(
        dut, name, random_victim_lines, lambda bench, lines: victim_partial_writes(bench, name, lines),
        lambda bench: write_stream(bench, name))
    assert_close(dut, idle, active, "victim partial writes", minimum_reads=150)
    await bench.finish()


@cocotb.test()
async def attacker_writes_before_windows(dut):
    name = "safe-windows"
    bench, (idle, active) = await attacker_and_victim(
        dut, name, random_victim_lines, lambda bench, lines: victim_reads(bench, name, lines),
        lambda bench: write_stream(bench, name))
    assert_close(dut, idle, active, "attacker writing before the windows")
    await bench.finish()


# Test 5 (TS2): entry and exit under traffic

THROTTLED_RATE = 0x0625


def max_debt(env):
    return max(device.debt(rank) for device in env.dev for rank in range(env.rank_count))


@cocotb.test()
async def entry_and_exit_under_traffic(dut):
    name = "safe-entry"
    bench = SafeBench(dut, name)
    env = bench.env
    env.watchdog(600_000)
    await bench.start(mode=False, threshold=ALERT_THRESHOLD)
    await env.reg_write(f"QOS_ACT_RATE({ATTACKER})", THROTTLED_RATE)
    postpone = env.dev[0].postpone

    generators = []
    for port in range(bench.build.ports):
        lines = lines_of(bench, port, bench.table, 96, f"{name}-{port}", rows=range(0x500, 0x520))
        preload_zero(bench, lines)
        depth = 64 if port == ATTACKER else 12
        generators.append(RandomTraffic(bench.ports[port], f"{name}-{port}", lines, write_fraction=0.4,
                                        partial_fraction=0.2, narrow_fraction=0.0, depth=depth, ids=8))
    tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in generators]

    # Enter only once the debt is within two refreshes of the postpone limit
    limit = env.cycle + 200_000
    while max_debt(env) < postpone - 2:
        assert env.cycle < limit, f"refresh debt reached only {max_debt(env)} under traffic, postpone {postpone}"
        await ClockCycles(dut.clk, 16)
    debt_at_entry = max_debt(env)
    queued = (bench.build.rq_depth + bench.build.wq_depth) * bench.build.subchannels
    bound = bench.entry_bound({port: queued for port in range(bench.build.ports)}, {ATTACKER: THROTTLED_RATE})
    entry = await bench.enter(bound)
    dut._log.info("entry with debt %.2f (postpone %d) took %d cycles (SAFE_ENTRY), bound %d",
                  debt_at_entry, postpone, entry, bound)

    await ClockCycles(dut.clk, 3 * bench.cadence)
    assert not await bench.config_error(), "CONFIG_ERR set in the mode"
    await bench.leave()
    await ClockCycles(dut.clk, 4000)

    for generator in generators:
        generator.stop()
    for task in tasks:
        await task
    worst = max(rank.debt_max for device in env.dev for rank in device.ranks)
    dut._log.info("highest refresh debt seen %.2f, postpone limit %d\n%s", worst, postpone,
                  latency_report(bench.model))
    await bench.finish()


# Test 6: the same measurement with the mode off, as evidence that the comparison can fail

@cocotb.test()
async def mode_off_histogram(dut):
    name = "safe-use-case"
    bench, (idle, active) = await attacker_and_victim(
        dut, name, random_victim_lines,
        lambda bench, lines: victim_reads(bench, name, lines),
        lambda bench: hammer_rows(bench, name), mode=False)
    difference, where = histogram_difference(dut, idle.first_beat, active.first_beat,
                                             [idle.name, active.name], "mode off")
    count = len(alerts(bench.env))
    dut._log.info("mode off: largest bin difference %.2f points (bin %s), %d alerts over both runs",
                  difference, where, count)
    write_figures([f"{build_of(dut)} use case, mode off, victim read latency to the first R beat: largest "
                   f"bin difference {difference:.2f} points (bin {where}), {idle.first_beat.count} reads per "
                   f"run, {count} alerts"])
    await bench.finish()


# TS1 at the top level: alerts while an RFMab runs

async def wait_for(env, condition, cycles, what):
    for _ in range(cycles):
        if condition():
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{what} not seen within {cycles} cycles")


def running_rfm(device, rank, cycle):
    last = device.ranks[rank].last.get("RFMab")
    return last is not None and last.time + device.t("T_RFM") > 8 * (cycle + 2)


async def recover(bench, device, alert):
    env = bench.env
    await wait_for(env, lambda: alert.release is not None and 8 * env.cycle > alert.release, 20000,
                   f"release of the alert at cycle {alert.cycle}")
    assert alert.running_rfm, f"no RFMab was running at the alert of cycle {alert.cycle}"
    env.dut._log.info("alert at cycle %d: RFMs running on ranks %s, RFMs per rank %s", alert.cycle,
                      sorted(alert.running_rfm), alert.rfms)


async def log_config_error(bench):
    """A recovery may hold a window open past its length, which sets CONFIG_ERR, so it is only logged."""
    bench.dut._log.info("SAFE_STATUS.CONFIG_ERR 0x%x after the alerts", await bench.config_error())


def traffic_in_table(bench, name, ports):
    generators = []
    for port in ports:
        lines = lines_of(bench, port, bench.table, 64, f"{name}-{port}", rows=range(0x600, 0x610))
        preload_zero(bench, lines)
        generators.append(RandomTraffic(bench.ports[port], f"{name}-{port}", lines, write_fraction=0.4,
                                        partial_fraction=0.0, narrow_fraction=0.0, depth=8, ids=4))
    return generators, [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in generators]


async def stop_traffic(generators, tasks):
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task


@cocotb.test()
async def alert_during_cadence_rfm(dut):
    name = "safe-alert-cadence"
    bench = SafeBench(dut, name)
    env = bench.env
    env.watchdog(300_000)
    await bench.start(threshold=1 << 30)
    generators, tasks = traffic_in_table(bench, name, range(bench.build.ports))
    device = env.dev[0]

    # Inject once the first RFMab of a cadence window has run for 40 cycles
    await wait_for(env, lambda: running_rfm(device, 0, env.cycle), 4 * bench.cadence, "cadence RFMab")
    await ClockCycles(dut.clk, 40)
    assert running_rfm(device, 0, env.cycle), "cadence RFMab ended before the injection"
    device.inject_alert()
    await recover(bench, device, device.alerts[-1])
    assert 0 in device.alerts[-1].running_rfm

    await ClockCycles(dut.clk, bench.cadence)
    await stop_traffic(generators, tasks)
    await log_config_error(bench)
    await bench.finish()


@cocotb.test()
async def alert_during_recovery_rfms(dut):
    """A second alert while the last RFMs of the first recovery run, out of the mode and in it."""
    name = "safe-alert-recovery"
    bench = SafeBench(dut, name)
    env = bench.env
    env.watchdog(300_000)
    await bench.start(mode=False, threshold=1 << 30)
    generators, tasks = traffic_in_table(bench, name, range(bench.build.ports))
    device = env.dev[0]
    commands = RowCommands(env)

    for mode in ("off", "on"):
        if mode == "on":
            await stop_traffic(generators, tasks)
            await bench.enter()
            generators, tasks = traffic_in_table(bench, f"{name}-on", range(bench.build.ports))
        await ClockCycles(dut.clk, 500)
        device.inject_alert()
        first = device.alerts[-1]
        await wait_for(env, lambda: device.alert_n == 1, 4000, f"end of the RFMs of the alert at cycle {first.cycle}")
        await ClockCycles(dut.clk, 4)
        assert running_rfm(device, env.rank_count - 1, env.cycle), "last recovery RFMab ended before the injection"
        device.inject_alert()
        second = device.alerts[-1]
        assert second is not first
        await recover(bench, device, second)
        dut._log.info("mode %s: second alert %d cycles after the first", mode, second.cycle - first.cycle)
        await ClockCycles(dut.clk, 1000)
        if mode == "off":
            check_rfms_after(device, commands.log, second)

    commands.stop()
    await stop_traffic(generators, tasks)
    await log_config_error(bench)
    await bench.finish()


def check_rfms_after(device, log, alert):
    """A rank whose RFMab runs from the alert at the device until the controller sees it gets one RFM fewer.

    A rank whose RFMab ends in between may count it or not, so it is not checked.
    """
    seen = alert.cycle + device.alert_latency + 1
    expected = device.rfm_per_alert
    for rank in alert.ranks:
        issued = sum(1 for cycle, name, command_rank, *_ in log
                     if name == "RFMab" and command_rank == rank and cycle >= alert.cycle)
        running = alert.running_rfm.get(rank)
        if running is not None and running.time + device.t("T_RFM") <= 8 * seen + 7:
            continue
        wanted = expected - 1 if running is not None else expected
        assert issued == wanted, (
            f"rank {rank}: {issued} RFMab after the alert at cycle {alert.cycle}, expected {wanted}"
            f" ({'an' if running is not None else 'no'} RFMab running when it was seen)")
