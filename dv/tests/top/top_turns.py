"""Bank turns between ports, seen from the ports and the command slots."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_probe import line_key
from tb.vt_traffic import Bench, HammerTraffic, LoopTraffic, RandomTraffic, named_seed
from tb.vt_turns import BankMisses, CommandLog, keep_log
from top_abo import (RFM_FIELD, all_alerts, cost_range, measure_bandwidth, set_threshold, start_all, stop_all,
                     throttle_state, wait_recovered)
from top_queue import FRONT_END, INSERT, ISSUE_SLACK, PULL_IN_SETTLE, QUIET_TIMING, admission_bound
from top_safe import preload_zero

SHARE_TARGET = 0.85
# ROW_TURN resets to 0, which turns the rule off
TURNS_ON = 8
BANK_CYCLE = 24
# A waiting turn counts the opener's hits from the third cycle after it is queued
COUNT_DELAY = 3
REFRESHES = ("PREab", "REFab", "REFsb", "RFMab")


async def quanta(env, ports):
    return [(await env.reg_read(f"QOS_QUANTUM({port})")) & 0xFFFF for port in range(ports)]


# One port keeps one miss queued at each of the 32 banks of a rank while the
# other seven stream row hits over those banks, one open row per bank, and
# send nothing else. The misses must not cost the streams more than their
# share, and an alert must never be charged to a streaming port. Port 0
# spreads its misses over 16 rows per bank, and each run streams from rows of
# its own, so a row reaches the alert threshold only when it is closed far
# more often than the age cap allows.

STREAM_ROWS = {"alone": 0x300, "with_misses": 0x340}
STREAM_COLUMNS = 64
STREAM_DEPTH = 4
MISS_ROWS = range(0x700, 0x710)
TURN_WARMUP = 1000
TURN_MEASURE = 8000


@cocotb.test()
@only_on("large")
async def misses_at_every_bank_against_row_hits(dut):
    name = "turn-every-bank"
    keep_log(dut)
    bench = await Bench(dut, name).start(ctrl={"RFM_COUNT": RFM_FIELD[2]})
    env = bench.env
    env.watchdog(200000)
    set_threshold(env)
    await env.reg_write("ROW_TURN", TURNS_ON)
    ports = bench.build.ports
    amap = bench.model.map
    banks = [(group, bank) for group in range(8) for bank in range(4)]

    def line(group, bank, row, column):
        return amap.address(subchannel=0, rank=0, bank_group=group, bank=bank, row=row, column=column)

    def stream_lines(port, row):
        return [line(group, bank, row, column) for column in range(STREAM_COLUMNS)
                for group, bank in banks[port - 1::ports - 1]]

    streams = {run: {port: stream_lines(port, row) for port in range(1, ports)} for run, row in STREAM_ROWS.items()}
    misses = [[line(group, bank, row, 0) for row in MISS_ROWS] for group, bank in banks]
    preload_zero(bench, [address for run in streams.values() for lines in run.values() for address in lines]
                 + [address for lines in misses for address in lines])

    def streaming(run):
        return [LoopTraffic(bench.ports[port], f"{name}-{run}{port}", lines, depth=STREAM_DEPTH, ids=4)
                for port, lines in streams[run].items()]

    # Streams alone
    load = streaming("alone")
    tasks = start_all(load)
    await ClockCycles(dut.clk, TURN_WARMUP)
    alone, _ = await measure_bandwidth(bench, TURN_MEASURE)
    await stop_all(load, tasks)
    alone_alerts = len(all_alerts(env))

    # Streams with port 0 missing at every bank
    load = streaming("with_misses")
    attacker = BankMisses(bench.ports[0], f"{name}-misses", misses, ids=8)
    tasks = start_all(load + [attacker])
    await ClockCycles(dut.clk, TURN_WARMUP)
    acts_before = [await env.reg_read(f"QOS_ACT_COUNT({port})") for port in range(ports)]
    alerts_before = len(all_alerts(env))
    contested, port0_reads = await measure_bandwidth(bench, TURN_MEASURE)
    alerts = len(all_alerts(env)) - alerts_before
    acts = [await env.reg_read(f"QOS_ACT_COUNT({port})") - before for port, before in enumerate(acts_before)]
    governor = await throttle_state(env, amap.decode(misses[0][0]))
    await stop_all(load + [attacker], tasks)
    await wait_recovered(env)
    cost = [await env.reg_read(f"QOS_ABO_COST({port})") for port in range(ports)]
    await bench.finish()

    rows = ["port  alone_B/cycle  with_misses_B/cycle  share  ACTs"]
    for port in range(ports):
        share = contested[port] / alone[port] if alone[port] else float("nan")
        rows.append(f"{port:>4} {alone[port]:>14.2f} {contested[port]:>20.2f} {share:>6.1%} {acts[port]:>5}")
    dut._log.info("%s: port 0 completed %d reads, %d alerts in the measured window and %d in all, "
                  "QOS_ABO_COST %s, %s\n%s", name, port0_reads, alerts, len(all_alerts(env)), cost,
                  governor, "\n".join(rows))

    short = [port for port in range(1, ports) if contested[port] < SHARE_TARGET * alone[port]]
    assert alone_alerts == 0, f"the streams alone raised {alone_alerts} alerts"
    assert port0_reads > 0, "port 0 completed no read in the measured window"
    assert not short, f"streaming ports {short} kept less than {SHARE_TARGET:.0%} of their bandwidth"
    assert not any(cost[1:]), f"ABO cost charged to streaming ports: {cost}"
    low, high = cost_range(env.dev[0], env.dev[0].alerts)
    assert low <= cost[0] <= high, f"QOS_ABO_COST(0) {cost[0]}, the recoveries add up to {low} to {high}"


# Mixed reads and writes of six ports at a few shared banks of both
# subchannels. Few writes, so the write queues stay below HIGH and drain by
# age, and a small set of lines, so many reads wait behind another port's read
# or write of the same line. Every RD and WR must keep the issue bound.

MIXED_PORTS = 6
MIXED_BANKS = ((0, 0), (1, 0), (2, 1), (3, 2))
MIXED_ROWS = range(0x40, 0x44)
MIXED_COLUMNS = 4
MIXED_DEPTH = 6
MIXED_WRITES = 0.08
MIXED_CYCLES = 20000


def match_issues(requests, commands):
    """Pair each request (port, cycle, key) with the first later unclaimed command of its line.

    Requests are taken in time order. Column commands of one line go in
    admission order, so this pairing never makes a wait longer than the true one.
    """
    cycles = {}
    for cycle, _, key in commands:
        cycles.setdefault(key, []).append(cycle)
    taken = {key: 0 for key in cycles}
    pairs = []
    for port, start, key in sorted(requests, key=lambda request: request[1]):
        issued = cycles.get(key, [])
        index = taken.get(key, 0)
        while index < len(issued) and issued[index] <= start:
            index += 1
        if index < len(issued):
            pairs.append((port, start, key, issued[index]))
            taken[key] = index + 1
        else:
            pairs.append((port, start, key, None))
    return pairs


def late_issues(pairs, bound, older=None):
    """Requests over `bound(port)` cycles from the later of their own start and the port's previous
    command on that subchannel, each with its wait and bound."""
    last = {}
    late = []
    for pair in pairs:
        port, start, key, issued = pair
        if issued is None:
            late.append((None, bound(port), port, key, start))
            continue
        since = max(start, last.get((port, key[0]), start))
        last[(port, key[0])] = max(issued, last.get((port, key[0]), issued))
        limit = bound(port)
        if issued - since > limit and older:
            limit += older(pair, since)
        if issued - since > limit:
            late.append((issued - since, limit, port, key, start))
    return late


def queued_writes(writes, wrs, subchannel):
    """Most writes of a subchannel answered with B and not yet written, over the run."""
    events = sorted([(cycle, 1) for _, cycle, key in writes if key[0] == subchannel]
                    + [(cycle, -1) for cycle, _, key in wrs if key[0] == subchannel])
    level = most = 0
    for _, step in events:
        level += step
        most = max(most, level)
    return most


@cocotb.test()
@only_on("large")
async def mixed_traffic_at_shared_banks(dut):
    name = "turn-mixed"
    keep_log(dut)
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(MIXED_CYCLES + 40000)
    await env.reg_write("ROW_TURN", TURNS_ON)
    ports = bench.build.ports
    amap = bench.model.map
    lines = [amap.address(subchannel=subchannel, rank=0, bank_group=group, bank=bank, row=row, column=column)
             for subchannel in range(bench.build.subchannels) for group, bank in MIXED_BANKS
             for row in MIXED_ROWS for column in range(MIXED_COLUMNS)]
    preload_zero(bench, lines)
    weights = await quanta(env, ports)
    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    write_age_cap = (await env.reg_read("WR_AGE_CAP")) & 0xFFFF
    high = (await env.reg_read("WATERMARK")) & 0x3F
    admitted = {port: FRONT_END + admission_bound(weights, port) + INSERT for port in range(ports)}

    log = CommandLog(env, range(MIXED_PORTS))
    load = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, write_fraction=MIXED_WRITES,
                          partial_fraction=0.0, narrow_fraction=0.0, depth=MIXED_DEPTH, ids=4)
            for port in range(MIXED_PORTS)]
    tasks = start_all(load)
    await ClockCycles(dut.clk, MIXED_CYCLES)
    await stop_all(load, tasks)
    await ClockCycles(dut.clk, write_age_cap + ISSUE_SLACK + 200)
    log.stop()
    await bench.finish()

    rds = log.of_kind(("RD",))
    wrs = log.of_kind(("WR",))
    reads = match_issues(log.reads, rds)
    writes = match_issues(log.writes, wrs)

    def older_aged(pair, since):
        port, start, key, issued = pair
        return BANK_CYCLE * sum(1 for other in reads if other is not pair and other[2][:4] == key[:4]
                                and other[1] <= since + admitted[port] and other[3] is not None
                                and start + age_cap < other[3] < issued)

    late_reads = late_issues(reads, lambda port: admitted[port] + age_cap + ISSUE_SLACK, older_aged)
    late_writes = late_issues(writes, lambda port: write_age_cap + ISSUE_SLACK)
    read_waits = [issued - start for _, start, _, issued in reads if issued is not None]
    write_waits = [issued - start for _, start, _, issued in writes if issued is not None]
    queued = [queued_writes(log.writes, wrs, subchannel) for subchannel in range(bench.build.subchannels)]
    chained = sum(1 for index, (_, start, key, _) in enumerate(reads)
                  if any(other[2] == key and other[1] < start and (other[3] or 0) > start
                         for other in reads[max(0, index - 64):index]))
    dut._log.info("%s: %d reads (%d queued behind an earlier read of their line), %d writes; AR to RD at most "
                  "%d cycles, B to WR at most %d; most writes queued per subchannel %s against HIGH %d; "
                  "alerts %d", name, len(reads), chained, len(writes), max(read_waits, default=0),
                  max(write_waits, default=0), queued, high, len(all_alerts(env)))

    failures = []
    if late_reads:
        failures.append(f"{len(late_reads)} reads over their issue bound, worst (wait, bound, port, key, AR) "
                        f"{sorted(late_reads, key=lambda late: -(late[0] or 10 ** 9))[:4]}")
    if late_writes:
        failures.append(f"{len(late_writes)} writes over WR_AGE_CAP + {ISSUE_SLACK} after B, worst "
                        f"{sorted(late_writes, key=lambda late: -(late[0] or 10 ** 9))[:4]}")
    if max(queued) >= high:
        failures.append(f"the write queues reached {queued} entries, the case needs them below HIGH {high}")
    if not chained:
        failures.append("no read was queued behind another read of its line")
    assert not failures, "\n".join(failures)


# ROW_TURN set and then changed under traffic. Port 0 alternates two rows of
# one bank with 32 reads in flight, so it always has hits and a miss queued
# there, and port 1 now and then reads a third row of the bank. Once port 1's read waits for its
# turn, port 0 may issue at most ROW_TURN more reads at the bank and no ACT
# there before port 1's ACT. Refresh is pushed out, because a refresh close
# can lapse a turn, and probes that meet an aged read of port 0 are left out.

PROBE_BANK = {"subchannel": 0, "rank": 0, "bank_group": 5, "bank": 1}
HAMMER_ROWS = (0x610, 0x9C4)
PROBE_ROWS = range(0x200, 0x240)
PROBES = 16
PROBE_GAP = 240
ROW_TURNS = (TURNS_ON, 4)


async def probe_turns(bench, log, rows, count, rng):
    """`count` lone reads of port 1, one row each, and the AR cycle and row of each."""
    amap = bench.model.map
    probes = []
    for _ in range(count):
        address = amap.address(row=rows.pop(0), column=rng.randrange(64), **PROBE_BANK)
        await bench.ports[1].read(address, length=2)
        _, start, key = [read for read in log.reads if read[0] == 1][-1]
        assert key == line_key(bench.env, address), f"the last AR of port 1 is not the probe's: {key}"
        probes.append((start, key[4]))
        await ClockCycles(bench.dut.clk, PROBE_GAP + rng.randrange(32))
    return probes


def turn_outcomes(log, probes, bank, timing):
    """(AR cycle, reads of the open row, ACTs of other rows, ACT cycle, RD cycles) of each probe, from
    the cycle port 1's read waits for its turn to its ACT.

    A probe gives a reason instead where the rule does not apply: no ACT
    seen, a refresh or an RFM of its rank in between, a read of port 0 at the
    bank that may be older than AGE_CAP there (it owns the bank ahead of the
    turn), or no read of port 0 to its other row surely queued.
    """
    waiting_after, queued_after, age_cap = timing
    hammer = match_issues([read for read in log.reads if read[0] == 0 and read[2][:4] == bank],
                          [command for command in log.of_kind(("RD",)) if command[2][:4] == bank])
    acts = [(cycle, key[4]) for cycle, kind, key in log.commands if kind == "ACT" and key[:4] == bank]
    outcomes = []
    for start, row in probes:
        waiting = start + waiting_after
        act = min((cycle for cycle, opened in acts if opened == row and cycle > start), default=None)
        if act is None:
            outcomes.append((start, "no ACT", None, None, None))
            continue
        _, open_row = max(((cycle, opened) for cycle, opened in acts if cycle <= waiting), default=(0, None))
        between = [(cycle, kind, key) for cycle, kind, key in log.commands if waiting < cycle < act]
        refreshed = any(kind in REFRESHES and key[:2] == bank[:2] for _, kind, key in between)
        owned = any(ar + age_cap < min(issued or act, act) and (issued is None or issued > waiting)
                    for _, ar, _, issued in hammer)
        missing = any(key[4] != open_row and ar + queued_after <= waiting and (issued is None or issued > waiting)
                      for _, ar, key, issued in hammer)
        reason = "refresh" if refreshed else "aged" if owned else "no miss" if not missing else None
        if reason:
            outcomes.append((start, reason, None, None, None))
            continue
        reads = [cycle for cycle, kind, key in between if kind == "RD" and key[:4] == bank]
        others = sum(1 for _, kind, key in between if kind == "ACT" and key[:4] == bank)
        outcomes.append((start, len(reads), others, act, reads))
    return outcomes


@cocotb.test()
@only_on("large")
async def row_turn_changed_under_traffic(dut):
    name = "turn-row-turn"
    keep_log(dut)
    bench = await Bench(dut, name).start(timing=QUIET_TIMING)
    await ClockCycles(dut.clk, PULL_IN_SETTLE)
    env = bench.env
    env.watchdog(200000)
    rng = random.Random(named_seed(name))
    ports = bench.build.ports
    amap = bench.model.map
    hammer = [amap.address(row=row, **PROBE_BANK) for row in HAMMER_ROWS]
    preload_zero(bench, hammer + [amap.address(row=row, column=column, **PROBE_BANK)
                                  for row in PROBE_ROWS for column in range(64)])
    weights = await quanta(env, ports)
    active = [weight if port < 2 else 0 for port, weight in enumerate(weights)]
    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    timing = (FRONT_END + admission_bound(active, 1) + INSERT + COUNT_DELAY,
              FRONT_END + admission_bound(active, 0) + INSERT, age_cap)
    bank = line_key(env, hammer[0])[:4]

    log = CommandLog(env, (0, 1))
    attacker = HammerTraffic(bench.ports[0], f"{name}-hammer", *hammer, depth=32, ids=8)
    tasks = start_all([attacker])
    await ClockCycles(dut.clk, 500)
    rows = list(PROBE_ROWS)
    probes = {}
    readback = []
    for limit in ROW_TURNS:
        await env.reg_write("ROW_TURN", limit)
        readback.append(await env.reg_read("ROW_TURN"))
        probes[limit] = await probe_turns(bench, log, rows, PROBES, rng)
    await stop_all([attacker], tasks)
    log.stop()
    await bench.finish()

    phases = [(limit, turn_outcomes(log, probes[limit], bank, timing)) for limit in ROW_TURNS]
    for limit, outcomes in phases:
        dut._log.info("%s: ROW_TURN %d, port 0 reads and other ACTs at the bank from %d cycles after each "
                      "probe's AR to its ACT %s", name, limit, timing[0], [outcome[1:3] for outcome in outcomes])
    failures = []
    if readback != list(ROW_TURNS):
        failures.append(f"ROW_TURN reads {readback} after writing {list(ROW_TURNS)}")
    for limit, outcomes in phases:
        checked = [outcome for outcome in outcomes if not isinstance(outcome[1], str)]
        if len(checked) < PROBES // 2:
            failures.append(f"ROW_TURN {limit}: only {len(checked)} of {PROBES} probes could be checked")
        over = [(start, act, cycles) for start, reads, _, act, cycles in checked if reads > limit]
        jumped = [(start, act, others) for start, _, others, act, _ in checked if others]
        if over:
            failures.append(f"ROW_TURN {limit}: port 0 read more often while a turn waited, "
                            f"(AR cycle, ACT cycle, RD cycles) {over}")
        if jumped:
            failures.append(f"ROW_TURN {limit}: another row was opened before the waiting port's ACT, "
                            f"(AR cycle, ACT cycle, ACTs) {jumped}")
    assert not failures, "\n".join(failures)
