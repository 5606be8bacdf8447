"""Write drain length, the writes a drain cannot issue, and rows opened for urgent entries."""

import random

import cocotb

import queue_model
from sched_tests import Bench, Owner, open_rows
from tests.sched.sched_bench import PORTS, RANKS
from tests.tcheck.timing_model import RESET_TIMING

HIGH, LOW = 12, 4
AGE_CAP = 100
WR_AGE_CAP = 200
ISSUE_MARGIN = 320
BANKS = [(0, bg, 0) for bg in range(8)]
OPEN_ROW, MISS_ROW = 3, 9
VICTIM = 1


class DrainBench(Bench):
    """Bench that also records the bus mode and the slot writes of every drain."""

    def __init__(self, dut, **kwargs):
        kwargs.setdefault("wm_high", HIGH)
        kwargs.setdefault("wm_low", LOW)
        kwargs.setdefault("age_cap", AGE_CAP)
        kwargs.setdefault("wr_age_cap", WR_AGE_CAP)
        super().__init__(dut, **kwargs)
        self.act_block = 0
        self.modes = []

    def drive(self):
        super().drive()
        # An ACT block without a close, as a maintenance owner raises before it closes its rank
        self.dut.tbl_block_act.value = self.act_block

    def sample(self):
        self.modes.append(self.read("u_sched.mode_q"))
        super().sample()

    def drains(self):
        """(start, end, writes) of each drain: the WRs on the slot from its first pick to its last.

        A drain still running has no end.
        """
        out = []
        start = None
        for cycle, mode in enumerate(self.modes + [0]):
            if mode and start is None:
                start = cycle
            elif not mode and start is not None:
                writes = sum(1 for c, col, _ in self.cols if col[0] == "WR" and start + 2 <= c <= cycle + 1)
                out.append((start, cycle if cycle < len(self.modes) else None, writes))
                start = None
        return out

    def reads_waited(self, port):
        """(insert, wait) of the port's reads, up to now for those still queued."""
        served = [(e.born, c - e.born) for c, col, e in self.cols
                  if e is not None and col[0] == "RD" and not e.write and e.port == port]
        queued = [(e.born, self.model.cycle - e.born) for e in self.model.rq if e is not None and e.port == port]
        return served + queued


async def victim_reads(bench, cycles, write=None, row=OPEN_ROW):
    """Port 1 keeps one read queued, and `write` fills the rest of the single insert per cycle."""
    m = bench.model
    for cycle in range(cycles):
        if not any(e is not None and e.port == VICTIM for e in m.rq):
            m.insert(False, 0, 1 + cycle % 7, 0, row, cycle % 60, port=VICTIM)
        elif write is not None and m.free_slots(True):
            write(cycle)
        await bench.step()


def check_bound(bench, port=VICTIM, cap=AGE_CAP):
    waited = bench.reads_waited(port)
    assert waited, "no read of the port issued"
    worst = max(w for _, w in waited)
    bench.dut._log.info("%d reads of port %d, longest wait %d cycles (bound %d)", len(waited), port, worst,
                        cap + ISSUE_MARGIN)
    late = [(born, w) for born, w in waited if w > cap + ISSUE_MARGIN]
    assert not late, f"reads past AGE_CAP + {ISSUE_MARGIN} (inserted, waited): {late[:8]}"


@cocotb.test()
async def high_drain_counts_its_writes(dut):
    """Writes refilling the WQ as fast as it drains: every drain from HIGH issues HIGH - LOW WRs, reads keep
    their bound."""
    bench = DrainBench(dut, wr_age_cap=4000)
    await bench.start()
    await open_rows(bench, BANKS, row=OPEN_ROW)
    m = bench.model
    begin = m.cycle

    def write(cycle):
        m.insert(True, 0, cycle % 8, 0, OPEN_ROW, cycle % 64, port=0)

    await victim_reads(bench, 700, write)
    drains = [d for d in bench.drains() if d[0] >= begin and d[1] is not None]
    dut._log.info("drains (start, end, WRs): %s", drains[:12])
    assert len(drains) >= 3, f"only {len(drains)} drains ended in 700 cycles"
    assert all(w == HIGH - LOW for _, _, w in drains), f"drain lengths {[w for _, _, w in drains]}"
    check_bound(bench)
    await bench.run_until_empty()


@cocotb.test()
async def held_writes_start_no_drain(dut):
    """Write misses of a port without ACT tokens, aged or not, neither start nor hold a drain."""
    bench = DrainBench(dut)
    await bench.start()
    await open_rows(bench, BANKS, row=OPEN_ROW)
    m = bench.model
    bench.act_hold = 1 << 0
    await bench.step(2)
    begin = m.cycle
    column = 0
    for _ in range(2 * m.wq_depth):
        if m.free_slots(True):
            m.insert(True, 0, column % 8, 1, MISS_ROW, column % 64, port=0)
            column += 1
        await bench.step()
    # Past WR_AGE_CAP the held writes are aged as well
    await victim_reads(bench, WR_AGE_CAP + 300)
    drains = [d for d in bench.drains() if d[1] is None or d[1] >= begin]
    assert not drains, f"drains with only held writes queued: {drains[:4]}"
    check_bound(bench)
    bench.act_hold = 0
    await bench.run_until_empty()


@cocotb.test()
async def claimed_rank_writes_start_no_drain(dut):
    """Write misses to a rank whose ACTs a maintenance owner blocks start no drain, so read hits go on."""
    bench = DrainBench(dut)
    await bench.start()
    await open_rows(bench, BANKS, row=OPEN_ROW)
    m = bench.model
    bench.act_block = 1
    begin = m.cycle
    for column in range(HIGH + 2):
        m.insert(True, 0, column % 8, 0, MISS_ROW, column, port=0)
        await bench.step()
    await victim_reads(bench, 400)
    drains = [d for d in bench.drains() if d[1] is None or d[1] >= begin]
    assert not drains, f"drains with only claimed writes queued: {drains[:4]}"
    acts = [c for c, row in bench.rows if row[0] == "ACT" and c > begin + 1]
    assert not acts, f"ACTs under the block at {acts[:4]}"
    check_bound(bench)
    bench.act_block = 0
    await bench.run_until_empty()


@cocotb.test()
async def writes_waiting_on_merge_start_no_drain(dut):
    """Scrubs and partial writes whose read-modify-write read has not returned start no drain."""
    merge = queue_model.MERGE_CYCLES
    queue_model.MERGE_CYCLES = 500
    try:
        bench = DrainBench(dut, credit_delay=40)
        await bench.start()
        await open_rows(bench, BANKS, row=OPEN_ROW)
        m = bench.model
        entries = [m.insert(True, 0, c % 8, 0, OPEN_ROW, c, port=0, scrub=c % 2 == 0, rmw=c % 2 == 1)
                   for c in range(HIGH + 2)]
        for _ in range(100):
            await bench.step()
            if all(e.rmw_read_done for e in entries):
                break
        assert all(e.rmw_read_done for e in entries), "read-modify-write reads did not all issue"
        begin = m.cycle
        await victim_reads(bench, 300)
        drains = [d for d in bench.drains() if d[1] is None or d[1] >= begin]
        assert not drains, f"drains with only writes waiting on their merge: {drains[:4]}"
        check_bound(bench)
        await bench.run_until_empty(limit=2000)
    finally:
        queue_model.MERGE_CYCLES = merge


# A drain's first WR after a miss needs tRTW, PRE, ACT and their picks, well inside this
DRAIN_IDLE = 64


def idle_drains(bench, since, limit=DRAIN_IDLE):
    """Drains that went `limit` cycles without a WR on the slot, as (drain start, idle from, idle cycles)."""
    out = []
    for start, end, _ in bench.drains():
        end = bench.model.cycle if end is None else end
        if end < since:
            continue
        marks = [start] + [c for c, col, _ in bench.cols if col[0] == "WR" and start + 2 <= c <= end + 1] + [end]
        out += [(start, a, b - a) for a, b in zip(marks, marks[1:]) if b - a > limit]
    return out


async def read_hits_everywhere(bench, banks, cycles, writes=(), row=OPEN_ROW):
    """Port 1 keeps a read hit queued at each bank, and port 0 inserts `writes` beside them, one per cycle."""
    m = bench.model
    writes = list(writes)
    out = []
    for n, bank in enumerate(banks):
        m.insert(False, *bank, row, n, port=VICTIM)
    for cycle in range(cycles):
        queued = {(e.rank, e.bg, e.bank) for e in m.rq if e is not None and e.port == VICTIM}
        missing = [b for b in banks if b not in queued]
        if missing:
            m.insert(False, *missing[cycle % len(missing)], row, cycle % 60, port=VICTIM)
        if writes:
            out.append(m.insert(True, *writes.pop(0), port=0))
        await bench.step()
    return out


@cocotb.test()
async def writes_behind_read_hits_start_no_drain(dut):
    """Write misses at banks whose open rows ordinary reads keep hitting, with no read older than AGE_CAP: the
    writes are not counted, so no drain holds the bus for them and the reads go on in read mode."""
    age_cap = 512
    bench = DrainBench(dut, age_cap=age_cap, wr_age_cap=1024)
    await bench.start()
    await open_rows(bench, BANKS, row=OPEN_ROW)
    m = bench.model
    begin = m.cycle
    pending = [(*BANKS[n % len(BANKS)], MISS_ROW, n) for n in range(HIGH + 2)]
    writes = await read_hits_everywhere(bench, BANKS, 600, pending)
    assert len(writes) == len(pending)
    idle = idle_drains(bench, begin)
    dut._log.info("drains (start, end, WRs): %s", bench.drains()[:8])
    assert not idle, f"drains without a WR (start, from, cycles): {idle[:4]}"
    worst = max(w for _, w in bench.reads_waited(VICTIM))
    assert worst < age_cap, f"a read hit waited {worst} cycles, past AGE_CAP"
    await bench.run_until_empty()
    assert all(w.done for w in writes)


@cocotb.test()
async def writes_at_owned_banks_start_no_drain(dut):
    """Write misses at closed banks that aged read misses own, none closed by a WQ entry's PRE: the writes are
    not counted, so the owners open their banks in read mode instead of waiting for WR_AGE_CAP."""
    bench = DrainBench(dut, wr_age_cap=1000)
    await bench.start()
    m = bench.model
    bench.act_block = 1
    begin = m.cycle
    reads = [m.insert(False, *bank, OPEN_ROW, n, port=VICTIM) for n, bank in enumerate(BANKS)]
    await bench.step(20)
    writes = []
    for n in range(HIGH + 2):
        writes.append(m.insert(True, *BANKS[n % len(BANKS)], MISS_ROW, n, port=0))
        await bench.step()
    await bench.step(AGE_CAP)
    assert all(r is not None and not r.done for r in reads)
    bench.act_block = 0
    while not all(r.done for r in reads) and m.cycle - begin < 1200:
        await bench.step()
    idle = idle_drains(bench, begin)
    dut._log.info("drains (start, end, WRs): %s", bench.drains()[:8])
    assert not idle, f"drains without a WR (start, from, cycles): {idle[:4]}"
    check_bound(bench)
    await bench.run_until_empty()
    assert all(w.done for w in writes)


@cocotb.test()
async def mixed_traffic_drains_keep_writing(dut):
    """Port 0 keeps 40 reads and writes in flight to three rows over random bank groups, port 1 sends one read
    or write at a time: no drain goes DRAIN_IDLE cycles without a WR, and everything issues."""
    rows = [0x0123, 0x0456, 0x0789]
    for seed in range(4):
        rng = random.Random(900 + seed)
        bench = DrainBench(dut, age_cap=512, wr_age_cap=1024, seed=seed)
        await bench.start()
        m = bench.model
        stream = []
        single = None
        for _ in range(3000):
            stream = [e for e in stream if not e.done]
            if len(stream) < 40:
                write = rng.random() < 0.5
                if m.free_slots(write):
                    stream.append(m.insert(write, rng.randrange(RANKS), rng.randrange(8), 0,
                                           rng.choice(rows), rng.randrange(64), port=0))
            if single is None or single.done:
                write = single is not None and not single.write
                if m.free_slots(write):
                    single = m.insert(write, rng.randrange(RANKS), rng.randrange(8), rng.randrange(4),
                                      rng.choice(rows), rng.randrange(64), port=VICTIM)
            await bench.step()
        idle = idle_drains(bench, 0)
        waited = max(w for _, w in bench.reads_waited(VICTIM))
        dut._log.info("seed %d: %d drains, %d columns, longest read wait of port 1 %d cycles", seed,
                      len(bench.drains()), len(bench.cols), waited)
        assert not idle, f"seed {seed}: drains without a WR (start, from, cycles): {idle[:4]}"
        await bench.run_until_empty()


def act_without_column(bench, since):
    """Queue ACTs whose bank was closed again by a PRE before any column command went to it."""
    events = sorted([(c, 0, row[0], row[1:4]) for c, row in bench.rows if row[0] in ("ACT", "PRE") and c >= since]
                    + [(c, 1, "COL", col[1:4]) for c, col, _ in bench.cols if c >= since])
    opened = {}
    bad = []
    for cycle, _, kind, bank in events:
        if kind == "ACT":
            opened[bank] = (cycle, False)
        elif kind == "COL" and bank in opened:
            opened[bank] = (opened[bank][0], True)
        elif kind == "PRE" and bank in opened:
            if not opened[bank][1]:
                bad.append((opened[bank][0], cycle, bank))
            del opened[bank]
    return bad


async def aged_pair(bench, bank, entries, cap):
    """Hold ACTs until every entry is older than its age cap, then give each its column command."""
    m = bench.model
    bench.act_block = 1
    await bench.step(cap + 8)
    bench.act_block = 0
    begin = m.cycle
    limit = cap + ISSUE_MARGIN
    for _ in range(limit):
        await bench.step()
        if all(e.done or (e.rmw and e.rmw_read_done) for e in entries):
            break
    bad = act_without_column(bench, begin)
    bench.dut._log.info("%s served after %d cycles, ACTs closed without a column: %s",
                        [e.name() for e in entries], m.cycle - begin, bad[:4])
    assert not bad, f"rows closed before their opener's column command (ACT, PRE, bank): {bad[:4]}"
    assert all(e.done or e.rmw_read_done for e in entries), f"aged entries not served within {limit} cycles"
    await bench.run_until_empty()


@cocotb.test()
async def short_tras_aged_entries_share_bank(dut):
    """With T_RAS below T_RCD, two aged entries to two rows of one bank each get their column command after
    their ACT: two writes in a drain, then a read and a partial write's read in read mode."""
    timing = dict(RESET_TIMING, t_rcd=66, t_ras=33, t_rc=167)
    bench = DrainBench(dut, timing=timing, age_cap=64, wr_age_cap=64)
    await bench.start()
    m = bench.model
    bank = (0, 2, 3)
    await open_rows(bench, [bank], row=5)
    writes = [m.insert(True, *bank, row, 7 + n, port=n % PORTS) for n, row in enumerate((0x8ace, 0x6139))]
    await aged_pair(bench, bank, writes, 64)

    read = m.insert(False, *bank, 0x8ace, 9, port=0)
    partial = m.insert(True, *bank, 0x6139, 10, port=PORTS - 1, rmw=True)
    await aged_pair(bench, bank, [read, partial], 64)


def closed_unused_runs(bench, since, run=3):
    """Banks where `run` ACTs in a row were each closed again before any column command."""
    bad = act_without_column(bench, since)
    acts = {}
    for c, row in bench.rows:
        if row[0] == "ACT" and c >= since:
            acts.setdefault(row[1:4], []).append(c)
    wasted = {(act, bank) for act, _, bank in bad}
    out = []
    for bank, cycles in acts.items():
        streak = 0
        for c in cycles:
            streak = streak + 1 if (c, bank) in wasted else 0
            if streak == run:
                out.append((bank, c))
    return out


@cocotb.test()
async def short_tras_random_traffic(dut):
    """Random reads, writes and partial writes of two ports over three rows of three banks, with T_RAS below
    T_RCD and down to one tCK: no bank is opened and closed again and again unused, and everything issues."""
    for run, t_ras in enumerate((33, 1)):
        rng = random.Random(700 + run)
        timing = dict(RESET_TIMING, t_rcd=66, t_ras=t_ras, t_rc=167)
        bench = DrainBench(dut, timing=timing, age_cap=32 + 168 * run, wr_age_cap=64 + 336 * run, seed=run)
        await bench.start()
        m = bench.model
        banks = [(0, 2, 3), (RANKS - 1, 5, 1), (0, 7, 0)]
        rows = [0x8ace, 0x6139, 0x0042]
        for cycle in range(1500):
            if rng.random() < 0.1:
                write = rng.random() < 0.5
                if m.free_slots(write):
                    m.insert(write, *rng.choice(banks), rng.choice(rows), rng.randrange(64),
                             port=rng.randrange(min(PORTS, 2)), rmw=write and rng.random() < 0.2)
            await bench.step()
            if cycle % 100 == 99:
                runs = closed_unused_runs(bench, 0)
                assert not runs, f"T_RAS {t_ras}: banks opened and closed unused three times in a row: {runs[:4]}"
        await bench.run_until_empty(limit=3000)
        dut._log.info("T_RAS %d: %d columns, %d row commands, %d ACTs closed unused", t_ras, len(bench.cols),
                      len(bench.rows), len(act_without_column(bench, 0)))


class AlertBench(Bench):
    """Bench that drives the alert drain windows of one rank as the ABO sequencer gives them."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.alert = None

    def drive(self):
        cycle = self.model.cycle
        stop = 0
        self.abo_col_allow = 1
        if self.alert is not None:
            start, drain, rank = self.alert
            # Picks reach the slot outputs three cycles later, and a column that
            # stage 3 takes in cycle c is driven in cycle c + 1
            self.abo_col_allow = int(cycle <= start + drain - 4)
            if cycle + 1 > start + drain - 1:
                stop = 1 << rank
        self.abo_col_stop = stop
        super().drive()


@cocotb.test()
async def abo_columns_in_flight_stop_at_window(dut):
    """Row-hit reads keep the column slot busy when an alert comes with ABO_DRAIN 0 to 3: no column command of
    the rank goes after cycle a + ABO_DRAIN - 1, and with ABO_DRAIN 0 only the one already in the slot register
    goes in cycle a."""
    bench = AlertBench(dut)
    await bench.start()
    m = bench.model
    rank = 0
    await open_rows(bench, [(rank, bg, 1) for bg in range(8)], row=9)
    col = 0
    for drain in range(4):
        driven = []
        for _ in range(400):
            while len(m.entries()) < 16 and m.free_slots(False):
                m.insert(False, rank, col % 8, 1, 9, col % 64, port=1)
                col += 1
            seen = len(bench.cols)
            await bench.step()
            driven.append(any(co[1] == rank for _, co, _ in bench.cols[seen:]))
            if len(driven) > 20 and all(driven[-3:]):
                break
        assert all(driven[-3:]), f"ABO_DRAIN {drain}: no steady column stream before the alert"
        start = m.cycle
        owner = Owner("abo", rank, 5)
        bench.owners.append(owner)
        bench.alert = (start, drain, rank)
        for _ in range(300):
            await bench.step()
            if not owner.active:
                break
        assert not owner.active, f"ABO_DRAIN {drain}: RFMab never issued"
        last = start + max(drain, 1) - 1
        late = [(c, co[0]) for c, co, _ in bench.cols if co[1] == rank and last < c <= owner.issued_at]
        assert not late, f"ABO_DRAIN {drain}, alert at {start}: columns after cycle {last}: {late}"
        bench.alert = None
        bench.owners.remove(owner)
        await bench.step(20)
    await bench.run_until_empty()



# One waiting token at QOS_ACT_BURST 1 allows a port here for one cycle in up to 3 * NUM_SUBCH
# cycles (Token buckets), and the token stays due all the while
TURN_PERIODS = range(2, 7)


class TurnBench(DrainBench):
    """Bench whose port 0 keeps a token due and is allowed one cycle in `period`."""

    def __init__(self, dut, period, phase, **kwargs):
        kwargs.setdefault("wr_age_cap", 4000)
        super().__init__(dut, **kwargs)
        self.period = period
        self.phase = phase
        self.turns = False

    def drive(self):
        if self.turns:
            self.act_hold = int((self.model.cycle + self.phase) % self.period != 0)
        super().drive()
        self.dut.token_kept.value = int(self.turns)


async def served_within(bench, entries, limit):
    start = bench.model.cycle
    while not all(e.done for e in entries) and bench.model.cycle - start < limit:
        await bench.step()
    return bench.model.cycle - start


@cocotb.test()
async def turn_allowed_writes_drain(dut):
    """Write misses of a port that its turn allows one cycle in two to six, with no read queued: a drain
    starts and stays until each miss has taken its ACT, whatever the phase of the turn."""
    for period in TURN_PERIODS:
        for phase in range(period):
            bench = TurnBench(dut, period, phase)
            await bench.start()
            m = bench.model
            bench.turns = True
            writes = [m.insert(True, 0, n % 8, n % 4, MISS_ROW, n, port=0) for n in range(6)]
            limit = 40 + 12 * period
            took = await served_within(bench, writes, limit)
            done = sum(e.done for e in writes)
            assert done == len(writes), (f"period {period}, phase {phase}: {done} of {len(writes)} writes after "
                                         f"{took} cycles, drains {bench.drains()[:4]}")
            bench.turns = False
            await bench.run_until_empty()


@cocotb.test()
async def turn_allowed_promoted_write(dut):
    """A read of the port waits on its own write miss to the same line while another port's read hits keep a
    read eligible: the promoted write drains at its turn and the read follows."""
    for period in TURN_PERIODS:
        bench = TurnBench(dut, period, 1)
        await bench.start()
        await open_rows(bench, BANKS, row=OPEN_ROW)
        m = bench.model
        bench.turns = True
        write = m.insert(True, 0, 3, 2, MISS_ROW, 5, port=0)
        read = m.insert(False, 0, 3, 2, MISS_ROW, 5, port=0)
        limit = 60 + 12 * period
        start = m.cycle
        column = 0
        while not read.done and m.cycle - start < limit:
            if not any(e is not None and e.port == VICTIM for e in m.rq):
                m.insert(False, 0, 1 + column % 7, 0, OPEN_ROW, column % 60, port=VICTIM)
                column += 1
            await bench.step()
        assert write.done and read.done, (f"period {period}: write {'done' if write.done else 'queued'}, read "
                                          f"{'done' if read.done else 'queued'} after {m.cycle - start} cycles")
        bench.turns = False
        await bench.run_until_empty()


@cocotb.test()
async def turn_allowed_reads_between_drains(dut):
    """Read misses of the port while another port's write hits arrive every cycle: no drain starts for want of
    an eligible read, so the reads take their ACTs in read mode at the port's turn."""
    for period in TURN_PERIODS:
        bench = TurnBench(dut, period, 2)
        await bench.start()
        await open_rows(bench, BANKS, row=OPEN_ROW)
        m = bench.model
        bench.turns = True
        reads = [m.insert(False, 0, n % 8, 1 + n % 3, MISS_ROW, n, port=0) for n in range(4)]
        limit = 100 + 20 * period
        start = m.cycle
        column = 0
        while not all(e.done for e in reads) and m.cycle - start < limit:
            if m.free_slots(True) and len([e for e in m.wq if e is not None]) < HIGH - 1:
                m.insert(True, 0, column % 8, 0, OPEN_ROW, column % 64, port=VICTIM)
                column += 1
            await bench.step()
        done = sum(e.done for e in reads)
        assert done == len(reads), f"period {period}: {done} of {len(reads)} reads after {m.cycle - start} cycles"
        bench.turns = False
        await bench.run_until_empty()
