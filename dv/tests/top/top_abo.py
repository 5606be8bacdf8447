"""ABO isolation: the hammering tenant, measured Max, alert corner cases and ABO attribution."""

import math
import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_cases import seeded
from tb.vt_env import only_on, read
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, HammerTraffic, PacedTraffic, RandomTraffic, fill_lines, named_seed
from tb.vt_turns import keep_log

ALERT_THRESHOLD = 32
RFM_FIELD = {1: 0, 2: 1, 4: 2}
SHARE_TARGET = 0.85
RECOVERY_WAIT = 8000


def random_lines(bench, rng, count, rows=range(0x1000, 0xF000), subchannel=None):
    """Distinct lines on random subchannels (or the one given), ranks, banks and rows."""
    amap = bench.model.map
    found = set()
    while len(found) < count:
        where = rng.randrange(bench.build.subchannels) if subchannel is None else subchannel
        found.add(amap.address(subchannel=where, rank=rng.randrange(bench.build.ranks),
                               bank_group=rng.randrange(8), bank=rng.randrange(4),
                               row=rng.choice(rows), column=rng.randrange(64)))
    return sorted(found)


def start_all(generators, count=10 ** 6):
    return [cocotb.start_soon(generator.run(count=count)) for generator in generators]


async def stop_all(generators, tasks):
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task


def set_threshold(env, threshold=ALERT_THRESHOLD):
    for device in env.dev:
        device.alert_threshold = threshold


def all_alerts(env):
    return [alert for device in env.dev for alert in device.alerts]


async def wait_recovered(env, cycles=RECOVERY_WAIT):
    """Wait until every alert so far has its RFMs and the ACT gate is open again."""
    for _ in range(cycles // 16):
        if all(alert.release is not None and 8 * env.cycle >= alert.release
               for alert in all_alerts(env)):
            return
        await ClockCycles(env.dut.clk, 16)
    pending = [(device.index, alert.cycle) for device in env.dev for alert in device.alerts
               if alert.release is None]
    raise AssertionError(f"alerts (subchannel, cycle) {pending} not recovered within {cycles} cycles")


async def wait_first_rfms(env, alert, cycles=2000):
    """Wait until every rank of an alert has had its first RFM, so its banks are closed."""
    for _ in range(cycles):
        if all(alert.first_rfm[rank] is not None for rank in alert.ranks):
            return
        await ClockCycles(env.dut.clk, 1)
    raise AssertionError(f"alert at cycle {alert.cycle}: no RFM on every rank within {cycles} cycles")


def max_bounds(env):
    """README bounds on ACTs per rank and per bank between an alert at the device and its first RFM."""
    device = env.dev[0]
    window = 8 * (device.alert_latency + 5)
    per_rank = min(math.ceil(window / device.t("T_RRD_S")), 4 * math.ceil(window / device.t("T_FAW")))
    per_bank = math.ceil(window / device.t("T_RC"))
    return per_rank, per_bank


async def check_abo_status(env, log, name):
    """ABO_MAX_RANK, ABO_MAX_BANK and ABO_COUNT against the device models and the README bounds."""
    rank_bound, bank_bound = max_bounds(env)
    max_rank = await env.reg_read("ABO_MAX_RANK")
    max_bank = await env.reg_read("ABO_MAX_BANK")
    count = await env.reg_read("ABO_COUNT")
    rows = ["subchannel rank  alerts  device_rank  ABO_MAX_RANK  device_bank  ABO_MAX_BANK"]
    failures = []
    for device in env.dev:
        alerts = (count >> (16 * device.index)) & 0xFFFF
        if alerts != min(len(device.alerts), 0xFFFF):
            failures.append(f"ABO_COUNT subchannel {device.index} is {alerts}, the device raised "
                            f"{len(device.alerts)} alerts")
        for rank in range(env.rank_count):
            shift = 8 * (2 * device.index + rank)
            seen_rank = (max_rank >> shift) & 0xFF
            seen_bank = (max_bank >> shift) & 0xFF
            expected_rank = device.abo_max_rank[rank]
            expected_bank = device.abo_max_bank[rank]
            rows.append(f"{device.index:>10} {rank:>4} {alerts:>7} {expected_rank:>12} {seen_rank:>13} "
                        f"{expected_bank:>12} {seen_bank:>13}")
            where = f"subchannel {device.index} rank {rank}"
            if expected_rank > rank_bound or expected_bank > bank_bound:
                failures.append(f"{where}: the device counted {expected_rank} ACTs per rank and "
                                f"{expected_bank} per bank before the first RFM, bounds "
                                f"{rank_bound} and {bank_bound}")
            if seen_rank != expected_rank:
                failures.append(f"{where}: ABO_MAX_RANK reads {seen_rank}, the device counted {expected_rank}")
            if seen_bank != expected_bank:
                failures.append(f"{where}: ABO_MAX_BANK reads {seen_bank}, the device counted {expected_bank}")
    log.info("%s: Max against bounds %d per rank, %d per bank\n%s", name, rank_bound, bank_bound,
             "\n".join(rows))
    assert not failures, "\n".join(failures)


def check_rfm_counts(env, count):
    """Every recovery that was not held by a stuck alert gave each rank exactly `count` RFMs."""
    for device in env.dev:
        for alert in device.alerts:
            if alert.stuck_until is not None or alert.release is None:
                continue
            for rank in alert.ranks:
                assert alert.rfms[rank] == count, (
                    f"subchannel {device.index} alert at cycle {alert.cycle}: rank {rank} got "
                    f"{alert.rfms[rank]} RFMs, CTRL.RFM_COUNT asks for {count}")


async def finish_abo(bench, name, rfms=None):
    env = bench.env
    await bench.finish()
    await wait_recovered(env)
    env.check()
    if rfms is not None:
        check_rfm_counts(env, rfms)
    await check_abo_status(env, bench.dut._log, name)


def act_this_cycle(device, cycle):
    return any(rank.last.get("ACT") is not None and rank.last["ACT"].cycle == cycle for rank in device.ranks)


def cost_range(device, alerts):
    """Bounds on the ABO cost of `alerts`: from the cycle the alert is seen to the gate opening.

    The gate opens no earlier than a few cycles before the last RFM's tRFM has
    passed, and no later than the first ACT after it. Without such an ACT we
    allow one REFab that fell due during the recovery.
    """
    low = high = 0
    for alert in alerts:
        seen = alert.cycle + device.alert_latency
        low += math.ceil(alert.release / 8) - seen - 4
        if alert.first_act is not None:
            high += alert.first_act // 8 - seen
        else:
            high += math.ceil(alert.release / 8) - seen + math.ceil(device.t("T_RFC") / 8) + 16
    return low, high


async def force_alerts(env, rng, period, stop):
    """Raise ALERT_n on random subchannels about every `period` cycles, each in the cycle after an
    ACT, and again right after half of the recoveries, when the queued row misses all want an ACT."""
    due = env.cycle + rng.randrange(period)
    target = None
    followed = set()
    while not stop[0]:
        await ClockCycles(env.dut.clk, 1)
        for device in env.dev:
            alert = device.alert
            if alert is None or not device.alert_n or (device.index, alert.cycle) in followed:
                continue
            if 8 * env.cycle >= alert.release:
                followed.add((device.index, alert.cycle))
                if rng.random() < 0.5:
                    device.force_alert()
        if target is None and env.cycle >= due:
            target = rng.choice(env.dev)
            due = env.cycle + rng.randrange(period // 2, 3 * period // 2)
        if target is not None and target.alert_n and act_this_cycle(target, target.cycle):
            if target.alert is None or 8 * env.cycle > target.alert.release + 8:
                target.force_alert()
                target = None


# Hammering tenant: port 0 alternates two rows of one bank at full rate while
# ports 1 to 7 read at random at their weights. Each of them must keep 85% of
# the bandwidth it gets while port 0 sends the same request rate as row hits.
# A port's weight is its quantum, and it keeps one read in flight per 32 bytes
# of it, so its bandwidth follows its latency and every ABO stall costs it.

WEIGHTS = (256, 128, 256, 384, 512, 128, 256, 512)
BYTES_PER_READ_IN_FLIGHT = 32
VICTIM_LINES = 8192

# The throttle reaches its floor after three charged ABOs, about 10000 cycles
# at an alert per 64 hammer reads. The measurement then covers five alert
# periods, so one alert more or less moves a share by about 2%.
WARMUP_CYCLES = 12000
BASELINE_WARMUP_CYCLES = 1000
MEASURE_CYCLES = 14000


async def measure_bandwidth(bench, cycles, watch=None):
    """Read bytes per cycle of every port over `cycles`, with the port-0 reads completed."""
    stats = bench.model.stats
    before = [(port.read_bytes, port.reads) for port in stats]
    if watch is not None:
        watch.open_window()
    await ClockCycles(bench.dut.clk, cycles)
    if watch is not None:
        watch.close_window()
    return ([(port.read_bytes - bytes_before) / cycles for port, (bytes_before, _) in zip(stats, before)],
            stats[0].reads - before[0][1])


class ReadWatch:
    """Reads of every port from the AR handshake to the RLAST handshake, matched per ID, sampled at
    the rising edge as the cocotbext-axi channels sample them."""

    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        dut = bench.dut
        self.ports = range(bench.build.ports)
        self.handles = [[getattr(dut, f"s{port}_axi_{name}")
                         for name in ("arvalid", "arready", "arid", "araddr", "rvalid", "rready", "rlast", "rid")]
                        for port in self.ports]
        self.pending = [defaultdict(deque) for _ in self.ports]
        self.past_ar = [0] * len(self.ports)
        self.done = []
        self.windows = []
        self.window = None
        self.task = cocotb.start_soon(self._sample())

    def open_window(self):
        count = len(self.ports)
        self.window = dict(start=self.env.cycle, end=None, cycles=0, past_ar=[0] * count,
                           held=[0] * count, stalled=[0] * count)

    def close_window(self):
        self.window["end"] = self.env.cycle
        self.windows.append(self.window)
        self.window = None

    def stop(self):
        self.task.cancel()

    async def _sample(self):
        clock = RisingEdge(self.bench.dut.clk)
        drivers = self.bench.ports
        while True:
            await clock
            cycle = self.env.cycle
            window = self.window
            for port, (arvalid, arready, arid, araddr, rvalid, rready, rlast, rid) in enumerate(self.handles):
                if read(arvalid):
                    if read(arready):
                        self.pending[port][read(arid)].append((cycle, read(araddr)))
                        self.past_ar[port] += 1
                    elif window is not None:
                        window["stalled"][port] += 1
                if read(rvalid) and read(rready) and read(rlast):
                    start, address = self.pending[port][read(rid)].popleft()
                    self.done.append((port, start, cycle, address))
                    self.past_ar[port] -= 1
                if window is not None:
                    window["past_ar"][port] += self.past_ar[port]
                    window["held"][port] += drivers[port].reads_in_flight
            if window is not None:
                window["cycles"] += 1

    @staticmethod
    def header():
        groups = " ".join(f"{group + '_mean':>10} {group + '_max':>9}" for group in ("bank", "subch", "other"))
        return (f"{'run':<8} {'port':>4} {'held':>5} {'past_AR':>7} {'AR_stall':>8} {'reads/cycle':>11} "
                f"{'AR_to_R':>7} {'bank_n':>6} {groups}")

    def table(self, run, window, bank):
        """One row per port of the reads whose AR handshake fell in `window`."""
        amap = self.bench.model.map
        latencies = defaultdict(lambda: ([], [], []))
        for port, start, end, address in self.done:
            if not window["start"] <= start < window["end"]:
                continue
            where = amap.decode(address)
            place = (where.subchannel, where.rank, where.bank_group, where.bank)
            group = 0 if place == bank else 1 if where.subchannel == bank[0] else 2
            latencies[port][group].append(end - start)
        cycles = window["cycles"]
        rows = []
        for port in self.ports:
            groups = latencies[port]
            every = [value for group in groups for value in group]
            figures = [f"{run:<8} {port:>4}", f"{window['held'][port] / cycles:>5.1f}",
                       f"{window['past_ar'][port] / cycles:>7.1f}", f"{window['stalled'][port] / cycles:>8.2%}",
                       f"{len(every) / cycles:>11.4f}", f"{mean(every):>7.1f}"]
            for index, group in enumerate(groups):
                if index == 0:
                    figures.append(f"{len(group):>6}")
                figures.append(f"{mean(group):>10.1f} {max(group, default=0):>9}")
            rows.append(" ".join(figures))
        return rows


def mean(values):
    return sum(values) / len(values) if values else float("nan")


async def throttle_state(env, location, port=0):
    """THROTTLE_RATE, QOS_ABO_COST and the ACT governor's counts of a port at one bank, as text."""
    await select_counter(env, port, location)
    counts = await env.reg_read("ACTGOV_COUNT")
    rate = await env.reg_read(f"THROTTLE_RATE({port})")
    cost = await env.reg_read(f"QOS_ABO_COST({port})")
    return (f"THROTTLE_RATE({port}) 0x{rate & 0xFFFF:04x}, QOS_ABO_COST({port}) {cost}, ACTGOV_COUNT "
            f"{counts & 0xFFFF} ACTs to subchannel {location.subchannel} bank 0x{location.bank_index:02x} "
            f"and hot-bank maximum {counts >> 16} in this epoch")


async def hammering(dut, name, depth=2):
    keep_log(dut)
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[2]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    set_threshold(env)
    ports = bench.build.ports
    for port in range(ports):
        await env.reg_write(f"QOS_QUANTUM({port})", WEIGHTS[port])

    amap = bench.model.map
    hammer = [amap.address(bank_group=1, bank=2, row=row) for row in (0x500, 0x9A0)]
    await fill_lines(bench.ports[0], hammer, f"{name}-fill")
    victims = random_lines(bench, rng, VICTIM_LINES)

    def victim_load():
        return [RandomTraffic(bench.ports[port], f"{name}-victim{port}", victims, write_fraction=0.0,
                              narrow_fraction=0.0, depth=WEIGHTS[port] // BYTES_PER_READ_IN_FLIGHT, ids=8)
                for port in range(1, ports)]

    # Hammering run. With two reads in flight port 0 keeps one read of each
    # row queued, so every read is a row miss. A deeper queue lets the
    # scheduler serve the reads of one row as hits and lowers the ACT rate,
    # but keeps more of the queue.
    watch = ReadWatch(bench)
    load = victim_load()
    attacker = HammerTraffic(bench.ports[0], f"{name}-attacker", *hammer, depth=depth, ids=8)
    tasks = start_all(load + [attacker])
    await ClockCycles(dut.clk, WARMUP_CYCLES)
    acts_before = await env.reg_read("QOS_ACT_COUNT(0)")
    floor = settled = None
    if "THROTTLE" in env.regs:
        floor = (await env.reg_read("THROTTLE")) & 0xFFFF
        settled = await env.reg_read("THROTTLE_RATE(0)")
    alerts_before = len(all_alerts(env))
    hammered, port0_reads = await measure_bandwidth(bench, MEASURE_CYCLES, watch)
    alerts = len(all_alerts(env)) - alerts_before
    port0_acts = await env.reg_read("QOS_ACT_COUNT(0)") - acts_before
    governor = await throttle_state(env, amap.decode(hammer[0]))
    await stop_all(load + [attacker], tasks)
    await wait_recovered(env)
    rate = port0_reads / MEASURE_CYCLES

    # Baseline: the same victim streams, port 0 sending row hits at the rate it
    # got above. Each row serves eight hits per visit and one pass over every
    # bank, because every reopen after a refresh or a conflict counts in PRAC.
    alerts_before = len(all_alerts(env))
    load = victim_load()
    stream = [amap.address(subchannel=subchannel, rank=rank, bank_group=bg, bank=bank, row=row,
                           column=column)
              for row in range(0x2A0, 0x2A8) for subchannel in range(bench.build.subchannels)
              for rank in range(bench.build.ranks) for bank in range(4) for bg in range(8)
              for column in range(8)]
    hits = PacedTraffic(bench.ports[0], f"{name}-hits", stream, rate, depth=32, ids=8)
    tasks = start_all(load + [hits])
    await ClockCycles(dut.clk, BASELINE_WARMUP_CYCLES)
    baseline, _ = await measure_bandwidth(bench, MEASURE_CYCLES, watch)
    baseline_alerts = len(all_alerts(env)) - alerts_before
    await stop_all(load + [hits], tasks)
    watch.stop()

    rows = ["port  weight  baseline_B/cycle  hammer_B/cycle  share"]
    for port in range(ports):
        share = hammered[port] / baseline[port] if baseline[port] else float("nan")
        rows.append(f"{port:>4} {WEIGHTS[port]:>7} {baseline[port]:>17.2f} {hammered[port]:>15.2f} "
                    f"{share:>6.1%}")
    lowest, low_port = min((hammered[port] / baseline[port] if baseline[port] else 0.0, port)
                           for port in range(1, ports))
    throttle = "unread" if floor is None else f"0x{settled:04x} at the start, floor 0x{floor:04x}"
    dut._log.info("%s: %d alerts in %d measured cycles, port 0 at %.4f requests per cycle and "
                  "%.2f ACTs per read, THROTTLE_RATE(0) %s, lowest share %.1f%% (port %d)\n%s", name, alerts,
                  MEASURE_CYCLES, rate, port0_acts / max(port0_reads, 1), throttle, 100 * lowest, low_port,
                  "\n".join(rows))
    dut._log.info("%s: port 0 at the end of the measured window: %s", name, governor)

    # Read latency by destination, in cycles from AR to the last R beat
    hot = amap.decode(hammer[0])
    bank = (hot.subchannel, hot.rank, hot.bank_group, hot.bank)
    rows = [watch.header()]
    rows += watch.table("baseline", watch.windows[1], bank)
    rows += watch.table("hammer", watch.windows[0], bank)
    dut._log.info("%s: reads by port over each measured window. held and past_AR are the mean reads "
                  "the master holds and the mean past their AR handshake, AR_stall the share of cycles "
                  "with ARVALID and no ARREADY, bank the hammered bank (subchannel %d rank %d bank group "
                  "%d bank %d), subch the rest of its subchannel, other the other subchannel\n%s",
                  name, *bank, "\n".join(rows))

    cost = [await env.reg_read(f"QOS_ABO_COST({port})") for port in range(ports)]
    low, high = cost_range(env.dev[0], env.dev[0].alerts)
    dut._log.info("%s: QOS_ABO_COST %s, port 0 expected %d to %d", name, cost, low, high)
    await finish_abo(bench, name, rfms=2)
    assert floor is not None, "the register header has no THROTTLE"
    assert low <= cost[0] <= high, f"QOS_ABO_COST(0) {cost[0]}, the recoveries add up to {low} to {high}"

    # Only an attacker whose every read is an ACT charges three ABOs in the
    # warm-up and keeps its hot-bank count above twice every victim's. A
    # deeper one serves most reads as hits, so the victims share its ABOs.
    if depth == 2:
        assert settled == floor, f"THROTTLE_RATE(0) 0x{settled:04x} after the warm-up, floor 0x{floor:04x}"
        assert not any(cost[1:]), f"ABO cost charged {cost}, expected port 0 only"

    # The shares last, because the deep attacker misses them
    assert alerts > 0, "the hammer raised no alert in the measured window"
    assert baseline_alerts == 0, f"the baseline raised {baseline_alerts} alerts"
    short = [port for port in range(1, ports) if hammered[port] < SHARE_TARGET * baseline[port]]
    assert not short, (f"ports {short} got less than {SHARE_TARGET:.0%} of their baseline bandwidth, "
                       f"lowest {lowest:.1%} (port {low_port})")


@cocotb.test()
@only_on("large")
async def hammering_tenant(dut):
    await hammering(dut, "abo-hammer")


@cocotb.test()
@only_on("large")
async def hammering_tenant_deep_attacker(dut):
    await hammering(dut, "abo-hammer-deep", depth=32)


# Further seeds, one case each, listed in dv/tests/cases/hammer_seeds.txt

@seeded("hammer_seeds.txt")
@only_on("large")
async def hammering_tenant_seed(dut, seed):
    await hammering(dut, f"abo-hammer-seed{seed}")


# Further seeds of the deep attacker, listed in dv/tests/cases/hammer_deep_seeds.txt

@seeded("hammer_deep_seeds.txt")
@only_on("large")
async def hammering_tenant_deep_attacker_seed(dut, seed):
    await hammering(dut, f"abo-hammer-deep-seed{seed}", depth=32)


# Max: ACTs per rank and per bank between the alert at the device and the
# first RFM, under random row misses on every port, a row hammer on port 0 and
# extra alerts raised at random times

async def measured_max(dut, rfms):
    name = f"abo-max-rfm{rfms}"
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[rfms]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    set_threshold(env)

    amap = bench.model.map
    hammer = [amap.address(bank_group=6, bank=1, row=row) for row in (0x310, 0x7C4)]
    lines = random_lines(bench, rng, 2048)
    await fill_lines(bench.ports[0], hammer, f"{name}-fill")
    generators = [HammerTraffic(bench.ports[0], f"{name}-hammer", *hammer, depth=16)]
    for port in range(1, bench.build.ports):
        generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines,
                                        write_fraction=0.3, partial_fraction=0.1, depth=16, ids=8))
    tasks = start_all(generators)
    stop = [False]
    forcing = cocotb.start_soon(force_alerts(env, rng, 900, stop))
    await ClockCycles(dut.clk, 12000)
    stop[0] = True
    await forcing
    await stop_all(generators, tasks)

    await finish_abo(bench, name, rfms=rfms)
    assert len(all_alerts(env)) >= 4, f"only {len(all_alerts(env))} alerts raised"
    worst = max(count for device in env.dev for count in device.abo_max_rank)
    assert worst > 0, "no alert had an ACT between its assertion and the first RFM, so Max was not exercised"

    # ABO_MAX_CLEAR clears both maxima and leaves ABO_COUNT alone
    count = await env.reg_read("ABO_COUNT")
    await env.reg_write("ABO_MAX_CLEAR", 1)
    for device in env.dev:
        device.clear_abo_max()
    cleared = [await env.reg_read(reg) for reg in ("ABO_MAX_RANK", "ABO_MAX_BANK", "ABO_COUNT")]
    assert cleared == [0, 0, count], f"after ABO_MAX_CLEAR: {[hex(value) for value in cleared]}"


@cocotb.test()
async def max_with_one_rfm(dut):
    await measured_max(dut, 1)


@cocotb.test()
async def max_with_two_rfms(dut):
    await measured_max(dut, 2)


@cocotb.test()
async def max_with_four_rfms(dut):
    await measured_max(dut, 4)


# ALERT_n raised while a REFab runs, at several offsets into its tRFC. The
# first RFM of every rank must still start within 180 ns of the alert.

REFAB_OFFSETS = (0, 1, 2, 5, 17, 33, 50, 60)


async def next_refab(env, device, rank, limit):
    count = len(device.ranks[rank].refresh_log)
    for _ in range(limit):
        await ClockCycles(env.dut.clk, 1)
        log = device.ranks[rank].refresh_log
        if len(log) != count and log[-1].name == "REFab":
            return log[-1]
    raise AssertionError(f"no REFab on rank {rank} within {limit} cycles")


@cocotb.test()
async def alert_during_refab(dut):
    name = "abo-in-refab"
    bench = await Bench(dut, name).start(ctrl={"REFSB_MODE": 0, "RFM_COUNT": RFM_FIELD[2]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    lines = random_lines(bench, rng, 1024)
    generators = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=8)
                  for port in range(bench.build.ports)]
    tasks = start_all(generators)

    # A REFab may be postponed up to REF_CFG.POSTPONE intervals under traffic
    wait = (env.dev[0].postpone + 2) * env.timing_shadow["T_REFI"]
    refresh_cycles = math.ceil(env.dev[0].t("T_RFC") / 8)
    outside = []
    for index, offset in enumerate(REFAB_OFFSETS):
        device = env.dev[index % len(env.dev)]
        rank = (index // len(env.dev)) % bench.build.ranks
        refab = await next_refab(env, device, rank, wait)
        if offset:
            await ClockCycles(dut.clk, offset)
        device.force_alert()
        await ClockCycles(dut.clk, 2)
        alert = device.alert
        if 8 * alert.cycle - refab.time >= device.t("T_RFC"):
            outside.append(f"alert at cycle {alert.cycle} fell outside the REFab at {refab.time} tCK")
        dut._log.info("%s: alert %d cycles into a REFab of subchannel %d rank %d (tRFC %d cycles)",
                      name, alert.cycle - refab.cycle, device.index, rank, refresh_cycles)
        await wait_recovered(env)

    await stop_all(generators, tasks)
    await finish_abo(bench, name, rfms=2)
    assert not outside, "; ".join(outside)


# A second alert right after the first recovery: a forced one a few cycles
# after the gate opens, and the natural one that a single RFM leaves behind
# (the other row of the hammered pair is one ACT short of the threshold)

SECOND_ALERT_GAPS = (0, 1, 3, 8, 40)


@cocotb.test()
async def second_alert_after_recovery(dut):
    name = "abo-second-alert"
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[1]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    lines = random_lines(bench, rng, 1024)
    generators = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=8)
                  for port in range(1, bench.build.ports)]
    tasks = start_all(generators)

    for index, gap in enumerate(SECOND_ALERT_GAPS):
        device = env.dev[index % len(env.dev)]
        device.force_alert()
        await ClockCycles(dut.clk, 2)
        first = device.alert
        await wait_recovered(env)
        while 8 * env.cycle < first.release + 8 * gap:
            await ClockCycles(dut.clk, 1)
        device.force_alert()
        await ClockCycles(dut.clk, 2)
        assert device.alert is not first
        await wait_recovered(env)
        await ClockCycles(dut.clk, rng.randrange(200, 400))

    # Natural: one RFM mitigates only the hotter row of the pair
    set_threshold(env)
    amap = bench.model.map
    hammer = [amap.address(bank_group=3, bank=0, row=row) for row in (0x420, 0x8B1)]
    await fill_lines(bench.ports[0], hammer, f"{name}-fill")
    before = len(env.dev[0].alerts)
    attacker = HammerTraffic(bench.ports[0], f"{name}-hammer", *hammer, depth=8)
    attack = start_all([attacker])
    for _ in range(200):
        await ClockCycles(dut.clk, 200)
        if len(env.dev[0].alerts) >= before + 3:
            break
    await stop_all([attacker], attack)
    await stop_all(generators, tasks)

    # An alert sooner than a threshold's worth of ACTs at tRC after the release
    # can only come from the row that the single RFM left at the threshold
    device = env.dev[0]
    limit = ALERT_THRESHOLD * math.ceil(device.t("T_RC") / 8)
    natural = device.alerts[before:]
    gaps = [second.cycle - math.ceil(first.release / 8) for first, second in zip(natural, natural[1:])]
    back_to_back = [gap for gap in gaps if gap < limit]
    dut._log.info("%s: hammer alerts %s cycles after the previous gate release, limit %d",
                  name, gaps, limit)
    await finish_abo(bench, name, rfms=1)
    assert back_to_back, "the hammer raised no alert right after a recovery"


# Write drain with a full write queue while ACTs are gated: every port writes
# full lines into closed rows during a four-RFM recovery, so the write queues
# fill and every write waits for the gate to open

@cocotb.test()
async def write_drain_while_gated(dut):
    name = "abo-gated-drain"
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[4]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    build = bench.build
    # Each port writes into one subchannel only, because a port returns B in AW
    # order across subchannels and a write held in the other would hide admissions
    per_subchannel = [random_lines(bench, rng, 4 * build.wq_depth, subchannel=k)
                      for k in range(build.subchannels)]
    writers = build.ports // build.subchannels
    per_port = [per_subchannel[port % build.subchannels][port // build.subchannels::writers]
                for port in range(build.ports)]

    for device in env.dev:
        device.force_alert()
    await ClockCycles(dut.clk, 2)
    for device in env.dev:
        await wait_first_rfms(env, device.alert)

    requests = [bench.ports[port].issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=1)
                for port, port_lines in enumerate(per_port) for line in port_lines]

    # Counted in the cycle the gate opens, before any WR can free an entry
    while not all(device.alert.release is not None and 8 * env.cycle >= device.alert.release
                  for device in env.dev):
        await ClockCycles(dut.clk, 1)
    accepted = sum(1 for request in requests if request.done.is_set())
    dut._log.info("%s: %d of %d writes acknowledged while ACTs were gated", name, accepted, len(requests))
    # Every port holds entries, so each queue keeps its reserve of one entry per
    # other port free (admission rules of the specification)
    held = build.wq_depth - (build.ports - 1)

    await bench.ports.drain()
    for port, port_lines in enumerate(per_port):
        reader = bench.ports[(port + 1) % build.ports]
        for line in port_lines:
            reader.issue_read(line, length=2, ident=1)
    await finish_abo(bench, name, rfms=4)
    assert accepted == held * build.subchannels, (
        f"{accepted} writes acknowledged during the gate, the write queues take "
        f"{held} per subchannel")


# A same-line RAW between two ports across an RFM. The write either reaches
# the device before the alert, or is acknowledged into the write queue after
# the banks closed and goes only after the RFMs. The reads from the other port
# must return the data of the write they follow, in order.

@cocotb.test()
async def same_line_raw_across_rfm(dut):
    name = "abo-raw"
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[4]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    writer, reader = bench.ports[0], bench.ports[1]
    lines = random_lines(bench, rng, 24)
    await fill_lines(writer, lines, f"{name}-fill")

    for round_index in range(4):
        chosen = rng.sample(lines, 6)
        early, held = chosen[:3], chosen[3:]

        # Written and stored before the alert
        for line in early:
            await writer.write(line, rng.randbytes(LINE_BYTES), length=2, ident=1)
            await env.wait_line(line)
        device = env.dev[round_index % len(env.dev)]
        device.force_alert()
        await ClockCycles(dut.clk, 2)
        await wait_first_rfms(env, device.alert)

        # Written into the queue behind closed banks, then read by the other port
        reads = [reader.issue_read(line, length=2, ident=2) for line in early]
        for line in held:
            await writer.write(line, rng.randbytes(LINE_BYTES), length=2, ident=1)
            reads.append(reader.issue_read(line, length=2, ident=2))
            # A second version after the read: a read issued after its B must return it
            writer.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=1)
        assert device.alert.release is None or 8 * env.cycle < device.alert.release, (
            "the recovery ended before the reads were issued; the case needs a longer gate")
        await writer.drain()
        for line in held:
            reads.append(reader.issue_read(line, length=2, ident=3))
        for request in reads:
            await request.wait()
        await wait_recovered(env)

    await finish_abo(bench, name, rfms=4)


# A stuck alert: ALERT_n stays low long past ABO_STUCK after the RFMs. The RFMs
# repeat, STATUS.ALERT_STUCK is set, no ACT goes while ALERT_n is low, and
# traffic resumes once it clears.

ABO_STUCK = 400
STUCK_HOLD = 1500


@cocotb.test()
async def stuck_alert(dut):
    name = "abo-stuck"
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[1]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    await env.reg_write("ABO_STUCK", ABO_STUCK)
    await env.reg_write("INT_STATUS", 0xFFFFFFFF)
    lines = random_lines(bench, rng, 512)
    await fill_lines(bench.ports[0], lines, f"{name}-fill")
    generators = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=8)
                  for port in range(bench.build.ports)]
    tasks = start_all(generators)
    await ClockCycles(dut.clk, 500)

    device = env.dev[-1]
    stuck_bit = 1 << (env.regs["STATUS_ALERT_STUCK_SHIFT"] + device.index)
    device.force_alert(hold=STUCK_HOLD)
    await ClockCycles(dut.clk, 2)
    alert = device.alert
    for _ in range(RECOVERY_WAIT // 8):
        if alert.stuck_until is not None:
            break
        await ClockCycles(dut.clk, 8)
    assert alert.stuck_until is not None, f"the RFMs of the alert at cycle {alert.cycle} did not complete"
    await ClockCycles(dut.clk, ABO_STUCK + 200)
    status = await env.reg_read("STATUS")
    interrupt = await env.reg_read("INT_STATUS")
    reads_before = [stats.reads + stats.writes for stats in bench.model.stats]
    await wait_recovered(env)
    await ClockCycles(dut.clk, 1500)
    progress = [stats.reads + stats.writes - before for stats, before in zip(bench.model.stats, reads_before)]
    after = await env.reg_read("STATUS")
    await stop_all(generators, tasks)

    rounds = device.rfm_rounds(alert)
    dut._log.info("%s: %d RFM rounds while ALERT_n was held low %d cycles (ABO_STUCK %d), STATUS 0x%08x "
                  "while stuck and 0x%08x after, requests completed after the release %s",
                  name, rounds, STUCK_HOLD, ABO_STUCK, status, after, progress)
    await finish_abo(bench, name)

    assert status & stuck_bit, f"STATUS 0x{status:08x} has no ALERT_STUCK for subchannel {device.index}"
    assert interrupt & env.regs["INT_ALERT_STUCK"], f"INT_STATUS 0x{interrupt:08x} has no ALERT_STUCK"
    assert not after & stuck_bit, f"STATUS 0x{after:08x} still shows ALERT_STUCK after the release"
    assert 2 <= rounds <= 1 + math.ceil(STUCK_HOLD / ABO_STUCK), (
        f"{rounds} RFM rounds in a hold of {STUCK_HOLD} cycles with ABO_STUCK {ABO_STUCK}")
    assert all(progress), f"requests completed per port after the release: {progress}"


# The second review's case 6: port 0 builds an alert in one epoch and trips it
# just after the boundary, while the other ports make a few ACTs in the new
# epoch. Only port 0 is charged and throttled.

EPOCH = 8192


async def select_counter(env, port, location):
    await env.reg_write("ACTGOV_SEL", port | location.subchannel << 3 | location.bank_index << 4)


async def next_epoch(env, limit):
    """Wait for the selected counter to drop back to zero, the sign of a new epoch."""
    start = env.cycle
    while env.cycle - start < limit:
        if (await env.reg_read("ACTGOV_COUNT")) & 0xFFFF == 0:
            return env.cycle
    raise AssertionError(f"ACTGOV_COUNT did not restart within {limit} cycles")


async def read_closed(driver, device, location, address):
    """One read under closed-page policy, returned once its bank is closed again."""
    await driver.read(address, length=2)
    rank = device.ranks[location.rank]
    bank_id = location.bank_group * 4 + location.bank
    while rank.open_row[bank_id] is not None:
        await ClockCycles(driver.env.dut.clk, 1)


@cocotb.test()
async def alert_after_epoch_boundary(dut):
    name = "abo-epoch"
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[2], "PAGE_POLICY": 1})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    await env.reg_write("EPOCH", EPOCH)
    ports = bench.build.ports
    amap = bench.model.map
    rows = (0x5A0, 0xC31)
    hammer = [amap.address(bank_group=4, bank=3, row=row) for row in rows]
    location = amap.decode(hammer[0])
    device = env.dev[location.subchannel]
    await fill_lines(bench.ports[0], hammer, f"{name}-fill")
    set_threshold(env)
    counters = device.ranks[location.rank].counters[location.bank_group * 4 + location.bank]

    # Closed pages: every read is one ACT and one close. Build both rows up to
    # one below the threshold within a single epoch.
    driver = bench.ports[0]
    await select_counter(env, 0, location)
    await read_closed(driver, device, location, hammer[0])
    await next_epoch(env, 2 * EPOCH)
    reads = 0
    while min(counters.get(row, 0) for row in rows) < ALERT_THRESHOLD - 1:
        row_index = 0 if counters.get(rows[0], 0) <= counters.get(rows[1], 0) else 1
        await read_closed(driver, device, location, hammer[row_index])
        reads += 1
    assert not device.alerts, "an alert came before the build-up was complete"
    built = (await env.reg_read("ACTGOV_COUNT")) >> 16
    boundary = await next_epoch(env, 2 * EPOCH)

    # A few random ACTs from every other port, then the alert from port 0
    for port in range(1, ports):
        bank = dict(bank_group=rng.randrange(8), bank=rng.randrange(4))
        for row in rng.sample(range(0x1000, 0x8000), 3):
            await bench.ports[port].read(amap.address(row=row, **bank), length=2)
    await read_closed(driver, device, location, hammer[0])
    assert len(device.alerts) == 1, f"{len(device.alerts)} alerts, expected the one port 0 built"
    alert = device.alerts[0]
    await wait_recovered(env)

    cost = [await env.reg_read(f"QOS_ABO_COST({port})") for port in range(ports)]
    rates = [await env.reg_read(f"THROTTLE_RATE({port})") for port in range(ports)]
    limits = [await env.reg_read(f"QOS_ACT_RATE({port})") & 0xFFFF for port in range(ports)]
    throttle = await env.reg_read("THROTTLE")
    floor, step = throttle & 0xFFFF, (throttle >> 16) & 0xF
    dut._log.info("%s: port 0 hot-bank count %d after %d reads in the build-up epoch, alert %d cycles "
                  "after the next boundary was seen, QOS_ABO_COST %s, THROTTLE_RATE %s", name, built,
                  reads, alert.cycle - boundary, cost, [f"0x{rate:04x}" for rate in rates])
    await finish_abo(bench, name, rfms=2)

    low, high = cost_range(device, [alert])
    assert built == reads, f"ACTGOV_COUNT hot-bank maximum {built} after {reads} ACTs of port 0"
    assert low <= cost[0] <= high, f"QOS_ABO_COST(0) {cost[0]}, the recovery gives {low} to {high}"
    assert not any(cost[1:]), f"ports other than 0 charged: {cost}"
    assert rates[0] == max(floor, limits[0] >> step), (
        f"THROTTLE_RATE(0) 0x{rates[0]:04x} after one ABO, expected 0x{max(floor, limits[0] >> step):04x}")
    assert rates[1:] == limits[1:], f"other ports throttled: {rates[1:]} against QOS_ACT_RATE {limits[1:]}"


# A QOS_ACT_RATE below THROTTLE.FLOOR is legal: the rate in force is then
# QOS_ACT_RATE itself, on every port, and traffic runs on at that rate.
@cocotb.test()
async def act_rate_below_floor(dut):
    name = "abo-low-rate"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(100000)
    rng = random.Random(named_seed(name))
    ports = bench.build.ports
    throttle = await env.reg_read("THROTTLE")
    floor = throttle & 0xFFFF
    limits = [rng.randrange(0x0100, floor) for _ in range(ports)]
    for port, limit in enumerate(limits):
        await env.reg_write(f"QOS_ACT_RATE({port})", limit)
    await ClockCycles(dut.clk, 16)
    written = [await env.reg_read(f"THROTTLE_RATE({port})") for port in range(ports)]

    # Row misses from every port at the low rates
    lines = random_lines(bench, rng, 8 * ports)
    tasks = [cocotb.start_soon(bench.ports[port].read(address, length=2))
             for port in range(ports) for address in lines[port::ports]]
    for task in tasks:
        await task
    rates = [await env.reg_read(f"THROTTLE_RATE({port})") for port in range(ports)]
    await bench.finish()

    assert throttle >> 24 & 1, f"THROTTLE 0x{throttle:08x} has EN clear at reset"
    assert written == limits, f"THROTTLE_RATE {written} against QOS_ACT_RATE {limits}, floor 0x{floor:04x}"
    assert rates == limits, f"THROTTLE_RATE {rates} after traffic, QOS_ACT_RATE {limits}"


# ALERT_n around self-refresh entry and with ranks in power-down or
# self-refresh. Traffic comes in short bursts to rank 0, so between bursts the
# ranks power down and then enter self-refresh, and rank 1 of the large build
# never wakes. Each idle period gets one alert at a random point of it, unless
# every rank of the subchannel is already in self-refresh, where no ACT could
# have raised it and no rank would take an RFM.

SR_IDLE = 256
PD_IDLE = 32
IDLE_ROUNDS = 12


@cocotb.test()
async def alert_around_self_refresh_entry(dut):
    name = "abo-asleep"
    bench = await Bench(dut, name).start(ctrl={"SR_EN": 1, "PD_EN": 1, "RFM_COUNT": RFM_FIELD[2]})
    env = bench.env
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    await env.reg_write("SR_IDLE", SR_IDLE)
    await env.reg_write("PD_IDLE", PD_IDLE)

    # No pull-in, which would keep an idle rank refreshing until SR_IDLE
    # and so skip power-down
    await env.reg_write("REF_CFG", env.regs["REF_CFG_RESET"] & 0xF)
    lines = random_lines(bench, rng, 64)
    lines = [line for line in lines if bench.model.map.decode(line).rank == 0]
    driver = bench.ports[0]
    await fill_lines(driver, lines, f"{name}-fill")

    modes = {"active": 0, "pd": 0, "sr": 0}
    for _ in range(IDLE_ROUNDS):
        for line in rng.sample(lines, 8):
            driver.issue_read(line, length=2, ident=rng.randrange(4))
        await driver.drain()
        await ClockCycles(dut.clk, rng.randrange(0, SR_IDLE + 400))
        device = env.dev[rng.randrange(len(env.dev))]
        if all(rank.mode == "sr" for rank in device.ranks):
            modes["skipped"] = modes.get("skipped", 0) + 1
            continue
        for rank in device.ranks:
            modes[rank.mode] += 1
        device.force_alert()
        await ClockCycles(dut.clk, 2)
        await wait_recovered(env)

    dut._log.info("%s: rank states at the alerts %s", name, modes)
    needed = ("pd", "sr") if bench.build.ranks > 1 else ("pd",)
    await finish_abo(bench, name, rfms=2)
    assert all(modes[mode] for mode in needed), f"rank states at the alerts {modes}, need {needed}"
