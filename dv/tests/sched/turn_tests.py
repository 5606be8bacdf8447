"""Bank turns between ports: vt_sched against the turn rule of the queue model."""

import cocotb

from queue_model import TURN_START
from sched_tests import Bench
from tests.sched.sched_bench import PORTS
from tests.tcheck.timing_model import RESET_TIMING

BANK = (0, 2, 1)
OPEN_ROW, OWN_ROW, TURN_ROW = 5, 9, 7


def other(port):
    """A port other than port 0, the opener of most cases; the small build has ports 0 and 1 only."""
    return port if 0 < port < PORTS else 1


async def open_by(bench, bank, port, row=OPEN_ROW):
    """One read of `port` opens the row, so that port is the bank's opener."""
    bench.model.insert(False, *bank, row, 63, port=port)
    await bench.run_until_empty()
    assert bench.turn.opener[bank] == port


def row_events(bench, bank, kind, since):
    return [c for c, row in bench.rows if row[0] == kind and row[1:4] == bank and c >= since]


def act_ports(bench, bank, since):
    return [port for c, port, row in bench.act_ports if row[1:4] == bank and c >= since]


def served_at(bench, entries):
    names = {e.name() for e in entries}
    return [c for c, _, e in bench.cols if e is not None and e.name() in names]


async def queue_hits(bench, bank, count, port=0):
    """Hits to the open row, queued a few cycles ahead of the misses so that stage 1 has seen them."""
    hits = [bench.model.insert(False, *bank, OPEN_ROW, c, port=port) for c in range(count)]
    await bench.step(2)
    return hits


async def keep_hits_until(bench, entry, cycles):
    """Keep four of port 0's hits to the open row queued until the entry is served."""
    m = bench.model
    for cycle in range(cycles):
        pending = [e for e in m.rq if e is not None and e.line[:4] == (*BANK, OPEN_ROW)]
        if len(pending) < 4:
            m.insert(False, *BANK, OPEN_ROW, 10 + cycle % 50, port=0)
        await bench.step()
        if entry.done:
            break


async def hammer(bench, bank=BANK, hits=20, victim_port=None):
    """The opener (port 0) has hits to its open row and a miss to another row, and another port misses."""
    m = bench.model
    await open_by(bench, bank, 0)
    hit_entries = await queue_hits(bench, bank, hits)
    own = m.insert(False, *bank, OWN_ROW, 1, port=0)
    victim = m.insert(False, *bank, TURN_ROW, 2, port=other(3) if victim_port is None else victim_port)
    return own, hit_entries, victim, m.cycle


@cocotb.test()
async def turn_after_row_turn_hits(dut):
    """The opener's hits take at most ROW_TURN column commands once a turn waits, then the bank is the turn's."""
    bench = Bench(dut, row_turn=6)
    await bench.start()
    own, hits, victim, start = await hammer(bench)
    assert bench.turn.waiting(victim)
    await bench.run_until_empty()

    pre = row_events(bench, BANK, "PRE", start)[0]
    counted = [c for c in served_at(bench, hits) if start + TURN_START <= c < pre]
    low, high = bench.turn.hit_limit()
    dut._log.info("PRE %d cycles after the miss, %d counted hits (expected %d to %d)", pre - start, len(counted),
                  low, high)
    assert low <= len(counted) <= high, f"{len(counted)} hits after the turn started, expected {low} to {high}"
    assert sum(c < pre for c in served_at(bench, hits)) < len(hits), "every hit went before the close"
    assert act_ports(bench, BANK, start)[0] == victim.port, f"ACT ports {act_ports(bench, BANK, start)}"


@cocotb.test()
async def opener_act_held(dut):
    """The opener's older miss gets no ACT until the waiting turn has had its ACT."""
    bench = Bench(dut, row_turn=8)
    await bench.start()
    m = bench.model
    bank = (0, 3, 2)
    await open_by(bench, bank, 0)
    start = m.cycle
    own = m.insert(False, *bank, OWN_ROW, 1, port=0)
    victim = m.insert(False, *bank, TURN_ROW, 2, port=other(2))
    expected = bench.turn.order(bank, [victim.port]) + [own.port]
    await bench.run_until_empty()
    assert act_ports(bench, bank, start)[:2] == expected, f"ACT ports {act_ports(bench, bank, start)}"


@cocotb.test()
async def waiting_ports_in_port_order(dut):
    """Several waiting ports take the bank in port order after the opener, the opener's own miss last."""
    bench = Bench(dut, row_turn=8)
    await bench.start()
    m = bench.model
    bank = (0, 5, 3)
    opener = other(5)
    await open_by(bench, bank, opener)
    start = m.cycle
    ports = sorted({p for p in (2, 6, 7, 0) if p < PORTS} - {opener})
    m.insert(False, *bank, 20, 0, port=opener)
    for n, port in enumerate(ports):
        m.insert(False, *bank, 21 + n, 1 + n, port=port)

    # Each ACT makes its port the opener, and the next turn follows it
    expected = []
    left = set(ports) | {opener}
    current = opener
    while left - {current}:
        bench.turn.opener[bank] = current
        current = bench.turn.order(bank, left - {current})[0]
        expected.append(current)
        left.discard(current)
    await bench.run_until_empty()
    seen = act_ports(bench, bank, start)
    dut._log.info("ACT ports %s, expected %s", seen, expected)
    assert seen == expected


async def uncut(bench, bank, entry, hits, start):
    """No turn waits for `entry`: the opener's hits keep the row until they have all gone."""
    assert not bench.turn.waiting(entry, read_mode=True, held=bench.act_hold)
    await bench.step(120)
    pre = row_events(bench, bank, "PRE", start)
    last_hit = max(served_at(bench, hits))
    assert all(h.done for h in hits), "hits left while a miss that cannot go waited"
    assert not pre or pre[0] > last_hit, f"bank closed at {pre[0]} before the last hit at {last_hit}"


@cocotb.test()
async def no_turn_for_write_below_high_or_chained_read(dut):
    """A write below HIGH and a read chained behind the opener's read of its line start no turn (BT1)."""
    bench = Bench(dut, row_turn=2)
    await bench.start()
    m = bench.model

    # Write miss of another port in read mode
    bank = (0, 4, 1)
    await open_by(bench, bank, 0)
    hits = await queue_hits(bench, bank, 16)
    m.insert(False, *bank, OWN_ROW, 1, port=0)
    write = m.insert(True, *bank, TURN_ROW, 2, port=other(2))
    await uncut(bench, bank, write, hits, m.cycle)
    await bench.run_until_empty()

    # Read chained behind the opener's read of the same line
    bank = (0, 5, 2)
    await open_by(bench, bank, 0)
    hits = await queue_hits(bench, bank, 16)
    first = m.insert(False, *bank, OWN_ROW, 3, port=0)
    chained = m.insert(False, *bank, OWN_ROW, 3, port=other(2))
    await uncut(bench, bank, chained, hits, m.cycle)
    await bench.run_until_empty()
    order = [n for n in bench.order() if n in (first.name(), chained.name())]
    assert order == [first.name(), chained.name()], f"chain order {order}"


@cocotb.test()
async def no_turn_for_throttled_port(dut):
    """A miss of a port with no ACT token starts no turn."""
    bench = Bench(dut, row_turn=2)
    await bench.start()
    m = bench.model
    bank = (0, 6, 1)
    await open_by(bench, bank, 0)
    port = other(2)
    bench.act_hold = 1 << port
    hits = await queue_hits(bench, bank, 16)
    m.insert(False, *bank, OWN_ROW, 1, port=0)
    victim = m.insert(False, *bank, TURN_ROW, 2, port=port)
    assert not bench.turn.waiting(victim, held=bench.act_hold)
    await uncut(bench, bank, victim, hits, m.cycle)
    bench.act_hold = 0
    await bench.run_until_empty()


@cocotb.test()
async def one_turn_per_token(dut):
    """A port with a miss at several banks waits at one bank at a time, so the banks close one by one (BT2)."""
    bench = Bench(dut, row_turn=4)
    await bench.start()
    m = bench.model
    banks = [(0, 1, 0), (0, 2, 0), (0, 3, 0), (0, 6, 0)]
    victims = [1 + k % (PORTS - 1) for k in range(len(banks))]
    for bank, port in zip(banks, victims):
        await open_by(bench, bank, port)
    start = m.cycle
    for bank, port in zip(banks, victims):
        m.insert(False, *bank, OWN_ROW, 1, port=port)
    attacker = [m.insert(False, *bank, TURN_ROW, 2, port=0) for bank in banks]

    # The victims stream hits to their open rows throughout
    column = 0
    for _ in range(400):
        for bank, port in zip(banks, victims):
            pending = [e for e in m.rq if e is not None and e.line[:4] == (*bank, OPEN_ROW)]
            if len(pending) < 4 and m.free_slots(False):
                m.insert(False, *bank, OPEN_ROW, 10 + column % 50, port=port)
                column += 1
        await bench.step()
    assert all(a.done for a in attacker), "the attacker's misses did not all get the bank"
    spans = []
    for bank in banks:
        act = next(c for c, port, row in bench.act_ports if row[1:4] == bank and port == 0 and c >= start)
        pre = max(c for c in row_events(bench, bank, "PRE", start) if c < act)
        spans.append((pre, act, bank))
    spans.sort()
    dut._log.info("close and ACT per bank: %s", spans)
    for (_, act, bank), (pre, _, later) in zip(spans, spans[1:]):
        assert pre > act, f"bank {later} closed at {pre} before the turn at {bank} had its ACT at {act}"
    await bench.run_until_empty(limit=3000)


@cocotb.test()
async def turn_lapses(dut):
    """A turn whose ACT cannot follow the close lapses, and the bank goes by age order again."""
    timing = dict(RESET_TIMING, t_faw=1200)
    bench = Bench(dut, timing=timing, row_turn=6)
    await bench.start()
    m = bench.model
    await open_by(bench, BANK, 0)
    # Let the opening ACT leave the four-ACT window
    await bench.step(160)
    start = m.cycle
    hits = await queue_hits(bench, BANK, 12)
    own = m.insert(False, *BANK, OWN_ROW, 1, port=0)
    victim = m.insert(False, *BANK, TURN_ROW, 2, port=other(2))
    # Four ACTs elsewhere fill the window, so the turn's ACT cannot follow the close
    for bg in (4, 5, 6, 7):
        m.insert(False, 0, bg, 0, 30, 0, port=other(3))
    await bench.run_until_empty(limit=3000)

    pre = row_events(bench, BANK, "PRE", start)[0]
    acts = [(c, port) for c, port, row in bench.act_ports if row[1:4] == BANK and c > pre]
    lapse = bench.turn.lapse_cycles(timing["t_rp"])
    dut._log.info("close at %d, ACTs after it %s, lapse after %d cycles", pre, acts, lapse)
    assert acts[0][0] - pre > lapse, "the turn's ACT was not held past the lapse"
    assert acts[0][1] == own.port, f"first ACT after the lapse went to port {acts[0][1]}, not the oldest miss"
    assert own.done and victim.done and all(h.done for h in hits)


@cocotb.test()
async def latency_class_before_turn(dut):
    """A latency-class miss of the opener goes ahead of a waiting turn."""
    bench = Bench(dut, row_turn=2, lat_en=1, lat_port=0)
    await bench.start()
    m = bench.model
    await open_by(bench, BANK, 0)
    start = m.cycle
    await queue_hits(bench, BANK, 8)
    victim = m.insert(False, *BANK, TURN_ROW, 2, port=other(3))
    lat = m.insert(False, *BANK, OWN_ROW, 3, port=0, lat=True)
    await bench.run_until_empty()
    order = [n for n in bench.order() if n in (lat.name(), victim.name())]
    assert order == [lat.name(), victim.name()], f"order {order}"
    assert act_ports(bench, BANK, start)[0] == 0


@cocotb.test()
async def promoted_before_turn(dut):
    """A promoted read of the opener takes its ACT while another port waits for a turn."""
    bench = Bench(dut, row_turn=255)
    await bench.start()
    m = bench.model
    await open_by(bench, BANK, 0)
    start = m.cycle
    await queue_hits(bench, BANK, 12)
    read = m.insert(False, *BANK, OWN_ROW, 4, port=0)
    m.insert(True, *BANK, OWN_ROW, 4, port=other(3))
    victim = m.insert(False, *BANK, TURN_ROW, 2, port=other(2))
    await bench.run_until_empty()
    assert act_ports(bench, BANK, start)[0] == read.port, f"ACT ports {act_ports(bench, BANK, start)}"
    assert victim.done


@cocotb.test()
async def aged_owner_before_turn(dut):
    """The opener's aged miss owns the bank and takes its ACT ahead of a waiting turn."""
    bench = Bench(dut, age_cap=60, row_turn=255)
    await bench.start()
    m = bench.model
    await open_by(bench, BANK, 0)
    start = m.cycle
    await queue_hits(bench, BANK, 4)
    own = m.insert(False, *BANK, OWN_ROW, 1, port=0)
    await bench.step(4)
    victim = m.insert(False, *BANK, TURN_ROW, 2, port=other(2))
    await keep_hits_until(bench, own, 200)
    await bench.run_until_empty()
    acts = act_ports(bench, BANK, start)
    assert acts[0] == own.port, f"ACT ports {acts}"
    assert victim.done


@cocotb.test()
async def drain_write_before_turn(dut):
    """In a drain, the opener's write older than WR_AGE_CAP takes its ACT ahead of another port's waiting write."""
    bench = Bench(dut, wr_age_cap=100, row_turn=255)
    await bench.start()
    m = bench.model
    await open_by(bench, BANK, 0)
    start = m.cycle
    await queue_hits(bench, BANK, 4)
    own = m.insert(True, *BANK, OWN_ROW, 1, port=0)
    await bench.step(4)
    victim = m.insert(True, *BANK, TURN_ROW, 2, port=other(2))
    await keep_hits_until(bench, own, 300)
    await bench.run_until_empty()
    acts = act_ports(bench, BANK, start)
    assert acts[0] == own.port, f"ACT ports {acts}"
    assert victim.done


@cocotb.test()
async def no_turns_at_row_turn_zero(dut):
    """ROW_TURN 0, the reset value, turns the rule off."""
    bench = Bench(dut, row_turn=0)
    await bench.start()
    own, hits, victim, start = await hammer(bench)
    await bench.run_until_empty()
    pre = row_events(bench, BANK, "PRE", start)[0]
    assert max(served_at(bench, hits)) < pre, "hits were cut with ROW_TURN 0"


@cocotb.test()
async def no_turns_in_timing_safe_mode(dut):
    """With CTRL.TIMING_SAFE set no turn waits, so the opener's hits keep the row."""
    bench = Bench(dut, row_turn=2, timing_safe=1)
    await bench.start()
    own, hits, victim, start = await hammer(bench)
    await bench.run_until_empty()
    pre = row_events(bench, BANK, "PRE", start)[0]
    assert max(served_at(bench, hits)) < pre, "hits were cut in timing-safe mode"
