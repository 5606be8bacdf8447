"""vt_sched against the queue-side model: pick order, drain rules, maintenance claims and timing."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from queue_model import COL_NAMES, ROW_NAMES, QueueModel, TurnRule
from tests.sched.sched_bench import PORTS, RANKS, RQ_DEPTH, WQ_DEPTH, SchedBench
from tests.tcheck.timing_model import RESET_TIMING

RDQ_DEPTH = 16
ROW_TURN_RESET = 0

MAINT_FIELDS = [("valid", 1), ("slot", 2), ("row_cmd", 4), ("col_cmd", 2), ("rank", 1), ("bg", 3), ("bank", 2),
                ("mr_addr", 8), ("mr_data", 8)]


def maint_req(**fields):
    value = 0
    for name, width in MAINT_FIELDS:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


class Owner:
    """A maintenance owner: claims a rank, asks for one row command and lets go once it is on the slot."""

    def __init__(self, name, rank, cmd, urgent=False, close=True, bank=0, column=False, mr_addr=0):
        self.name = name
        self.rank = rank
        self.cmd = cmd
        self.urgent = urgent
        self.close = close
        self.bank = bank
        self.column = column
        self.mr_addr = mr_addr
        self.active = True
        self.issued_at = None


class Bench(SchedBench):
    def __init__(self, dut, timing=None, age_cap=512, wr_age_cap=1024, page_policy=0, wm_high=24, wm_low=8,
                 rank_switch=16, lat_en=0, lat_port=0, credit_delay=12, seed=1, row_turn=ROW_TURN_RESET,
                 timing_safe=0):
        super().__init__(dut, timing)
        self.model = QueueModel(RANKS, RQ_DEPTH, WQ_DEPTH, self.timing, age_cap, wr_age_cap)
        self.model.rng = random.Random(seed)
        self.cfg = dict(page_policy=page_policy, wm_high=wm_high, wm_low=wm_low, rank_switch=rank_switch,
                        lat_en=lat_en, lat_port=lat_port, adapt_idle=32, row_turn=row_turn,
                        timing_safe=timing_safe)
        self.turn = TurnRule(self.model, PORTS, row_turn)
        self.credit_delay = credit_delay
        self.returns = deque()
        self.outstanding = 0
        self.max_outstanding = 0
        self.act_hold = 0
        self.owners = []
        self.errors = []
        self.cols = []
        self.rows = []
        self.act_ports = []
        self.claim_seen = {}
        self.abo_col_allow = 0
        self.abo_col_stop = 0
        self.prev_block = {}
        self.block = {}
        self.holder_since = {}

    async def start(self):
        await self.reset(self.cfg)

    def drive(self):
        dut = self.dut
        for name, value in self.model.vectors().items():
            getattr(dut, name).value = value
        # Maintenance owners
        reqs = {"abo": 0, "ref": 0, "tbl": 0, "pwr": 0}
        claims = {k: [0, 0] for k in ("abo", "ref", "tbl", "pwr")}
        urgent = 0
        for o in self.owners:
            if not o.active:
                continue
            if o.column:
                reqs[o.name] = maint_req(valid=1, slot=1, col_cmd=o.cmd, rank=o.rank, mr_addr=o.mr_addr)
            else:
                reqs[o.name] = maint_req(valid=1, slot=0, row_cmd=o.cmd, rank=o.rank, bank=o.bank)
            if o.close:
                claims[o.name][0] |= 1 << o.rank
                claims[o.name][1] |= 1 << o.rank
            if o.name == "ref" and o.urgent:
                urgent = 1
        for k in reqs:
            getattr(dut, f"{k}_req").value = reqs[k]
            getattr(dut, f"{k}_block_act").value = claims[k][0]
            getattr(dut, f"{k}_close").value = claims[k][1]
        dut.ref_urgent.value = urgent
        dut.abo_col_allow.value = self.abo_col_allow
        dut.abo_col_stop.value = self.abo_col_stop
        dut.act_hold.value = self.act_hold
        returning = 1 if self.returns and self.returns[0] <= self.model.cycle else 0
        if returning:
            self.returns.popleft()
            self.outstanding -= 1
        dut.credit_return.value = returning
        self.block = {r: any(o.active and o.close and o.rank == r for o in self.owners) for r in range(RANKS)}

    def sample(self):
        """Read this cycle's slots, check them and update the model."""
        dut = self.dut
        row = col = None
        if self.read("row_valid"):
            row = (ROW_NAMES[self.read("row_cmd")], self.read("row_rank"), self.read("row_bg"),
                   self.read("row_bank"), self.read("row_addr"), self.read("row_phase"))
        if self.read("col_valid"):
            col = (COL_NAMES[self.read("col_cmd")], self.read("col_rank"), self.read("col_bg"),
                   self.read("col_bank"), self.read("col_addr") & 0x3F, self.read("col_phase"))
        from_wq = self.read("col_from_wq")
        idx = self.read("col_wq_idx") if from_wq else self.read("col_rq_idx")
        rmw = self.read("col_rmw_rd")
        cycle = self.model.cycle
        if row is not None and row[0] == "ACT" and self.prev_block.get(row[1]):
            self.errors.append(f"cycle {cycle}: ACT to blocked rank {row[1]}")
        if row is not None and row[0] == "ACT":
            if not self.read("act_valid"):
                self.errors.append(f"cycle {cycle}: ACT without an ACT event")
            else:
                self.act_ports.append((cycle, self.read("act_port"), row))
                self.turn.note_act(row[1:4], self.read("act_port"))
        if self.cfg["lat_en"]:
            self.check_reservation(row)
        served, errors = self.model.apply(row, col, from_wq, idx, rmw)
        self.errors += [f"cycle {cycle}: {e}" for e in errors]
        if self.read("rd_push"):
            tag = self.read("rd_tag")
            kind, port, tag_value = tag >> 37, (tag >> 34) & 7, (tag >> 28) & 63
            if served is not None:
                want = (2 if served.scrub else 1) if served.write else 0
                want_tag = served.idx if served.write else served.tag
                if (kind, port, tag_value, tag & ((1 << 28) - 1)) != (want, served.port, want_tag,
                                                                      served.packed_addr()):
                    self.errors.append(f"cycle {cycle}: read tag {(kind, port, tag_value)} for {served.name()}")
            elif col is not None and col[0] == "MRR" and kind != 3:
                self.errors.append(f"cycle {cycle}: MRR tag kind {kind}")
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
            self.returns.append(cycle + self.credit_delay)
            if col is None or col[0] not in ("RD", "MRR"):
                self.errors.append(f"cycle {cycle}: read tag push without a read")
        elif col is not None and col[0] in ("RD", "MRR"):
            self.errors.append(f"cycle {cycle}: read without a tag push")
        if self.outstanding > RDQ_DEPTH:
            self.errors.append(f"cycle {cycle}: {self.outstanding} reads past the RDQ credits")
        if col is not None:
            self.cols.append((cycle, col, served))
            for o in self.owners:
                if o.active and o.column and col[0] == "MRR" and o.rank == col[1]:
                    if self.read("col_addr") != o.mr_addr:
                        self.errors.append(f"cycle {cycle}: MRR address {self.read('col_addr')}")
                    o.active = False
                    o.issued_at = cycle
        if row is not None:
            self.rows.append((cycle, row))
            for o in self.owners:
                if o.active and not o.column and ROW_NAMES.get(o.cmd) == row[0] and o.rank == row[1]:
                    o.active = False
                    o.issued_at = cycle
        self.prev_block = dict(self.block)

    # A row command is picked about four cycles before it is on the slot, so
    # the rule is checked only at banks whose holder is older than that
    RESV_SETTLE = 8

    def check_reservation(self, row):
        """At a reserved bank, a PRE or ACT serves the holder: the ACT opens its row, the PRE closes another."""
        m = self.model
        holders = m.holders(self.act_hold)
        self.holder_since = {k: (e.uid, self.holder_since[k][1] if self.holder_since.get(k, (None,))[0] == e.uid
                                 else m.cycle) for k, e in holders.items()}
        if row is None or row[0] not in ("ACT", "PRE"):
            return
        key = row[1:4]
        holder = holders.get(key)
        if holder is None or m.cycle - self.holder_since[key][1] < self.RESV_SETTLE:
            return
        if row[0] == "ACT" and row[4] != holder.row:
            self.errors.append(f"cycle {m.cycle}: ACT of row {row[4]} at {key}, reserved by {holder.name()} "
                               f"for row {holder.row}")
        if row[0] == "PRE" and m.open.get(key) == holder.row:
            self.errors.append(f"cycle {m.cycle}: PRE of {key} closes the row of its holder {holder.name()}")

    def lat_banks(self, name="lat_bank"):
        """Banks set in one of the scheduler's per-bank reservation outputs, as (rank, bg, bank) keys."""
        value = self.read(name)
        return {(b // 32, (b // 4) % 8, b % 4) for b in range(RANKS * 32) if value >> b & 1}

    async def step(self, cycles=1):
        for _ in range(cycles):
            self.drive()
            self.sample()
            await FallingEdge(self.dut.clk)
        assert not self.errors, "\n".join(self.errors[:20])

    async def run_until_empty(self, limit=5000):
        for _ in range(limit):
            if not self.model.entries():
                await self.step(8)
                return
            await self.step()
        left = [e.name() for e in self.model.entries()]
        u = self.dut.u_sched
        self.dut._log.info("hang: mode %s credits %s owners %s hold %s open %s", u.mode_q.value,
                           u.u_pick.credits_q.value, [(o.name, o.rank, o.active) for o in self.owners],
                           self.act_hold, self.model.open)
        for e in self.model.entries()[:6]:
            self.dut._log.info("  %s idx %d line %s blocked %s hit %s rmw %s/%s merge %d lat %s", e.name(), e.idx,
                               e.line, self.model.blocked(e), self.model.row_hit(e), e.rmw, e.rmw_read_done,
                               e.merge_left, e.lat)
        self.dut._log.info("  rq_col %s rq_act %s rq_pre %s", u.rq_col_q.value, u.rq_act_q.value, u.rq_pre_q.value)
        self.dut._log.info("  wq_col %s wq_act %s wq_pre %s", u.wq_col_q.value, u.wq_act_q.value, u.wq_pre_q.value)
        self.dut._log.info("  block %s colmask %s reserved %s", u.block_any.value, u.col_mask.value, u.reserved_q.value)
        raise AssertionError(f"entries never issued within {limit} cycles: {left}")

    def order(self):
        return [served.name() for _, col, served in self.cols if served is not None and col[0] != "MRR"]


FAST = dict(RESET_TIMING)


async def open_rows(bench, banks, row=1):
    """Issue one read per bank so that the rows are open, then drain them."""
    for rank, bg, bank in banks:
        bench.model.insert(False, rank, bg, bank, row, 63)
    await bench.run_until_empty()


@cocotb.test()
async def row_hit_stream(dut):
    """Row hits across bank groups issue one column command per cycle, oldest first."""
    bench = Bench(dut)
    await bench.start()
    banks = [(0, bg, 0) for bg in range(8)]
    await open_rows(bench, banks)
    first = len(bench.cols)
    names = []
    for i in range(min(48, RQ_DEPTH - 2)):
        e = bench.model.insert(False, 0, i % 8, 0, 1, i % 60, port=i % PORTS)
        names.append(e.name())
    await bench.run_until_empty()
    stream = bench.cols[first:]
    cycles = [c for c, _, _ in stream]
    assert [s.name() for _, _, s in stream] == names, "hits not issued oldest first"
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    dut._log.info("column gaps: %s", gaps)
    assert all(g == 1 for g in gaps), f"row-hit stream across bank groups left idle cycles: {gaps}"


@cocotb.test()
async def hits_before_misses(dut):
    """A younger hit goes before an older miss to the same bank; hits to one bank go oldest first."""
    bench = Bench(dut)
    await bench.start()
    await open_rows(bench, [(0, 2, 1)], row=5)
    miss = bench.model.insert(False, 0, 2, 1, 9, 3)
    hits = [bench.model.insert(False, 0, 2, 1, 5, c) for c in (4, 5, 6)]
    await bench.run_until_empty()
    order = bench.order()[-4:]
    assert order == [h.name() for h in hits] + [miss.name()], f"order {order}"


@cocotb.test()
async def age_cap(dut):
    """An aged miss gets its bank against a steady stream of hits to the open row."""
    bench = Bench(dut, age_cap=40)
    await bench.start()
    await open_rows(bench, [(0, 3, 0)], row=7)
    miss = bench.model.insert(False, 0, 3, 0, 8, 1)
    served = None
    for cycle in range(400):
        if len(bench.model.free_slots(False)) > 8 and cycle % 2 == 0:
            bench.model.insert(False, 0, 3, 0, 7, cycle % 60)
        await bench.step()
        if miss.done:
            served = cycle
            break
    assert served is not None, "aged miss starved by row hits"
    dut._log.info("aged miss served after %d cycles (age cap 40)", served)
    assert served < 40 + 80, f"aged miss took {served} cycles"
    await bench.run_until_empty()


async def spend_credits(bench, bank, row):
    """Row hits to an open bank until every RDQ credit is out, so that reads queued next wait and age."""
    for i in range(RDQ_DEPTH + 2):
        bench.model.insert(False, *bank, row, i, port=4)
    for _ in range(200):
        if bench.outstanding == RDQ_DEPTH:
            return
        await bench.step()
    raise AssertionError(f"only {bench.outstanding} reads outstanding")


@cocotb.test()
async def aged_miss_owns_bank(dut):
    """An aged miss owns its bank: aged hits older than it go first, younger aged hits wait for its RD."""
    bench = Bench(dut, age_cap=60, credit_delay=200)
    await bench.start()
    await open_rows(bench, [(0, 5, 1), (0, 6, 2)], row=3)
    m = bench.model
    await spend_credits(bench, (0, 6, 2), 3)
    older = [m.insert(False, 0, 5, 1, 3, c, port=1) for c in range(4)]
    miss = m.insert(False, 0, 5, 1, 8, 9, port=2)
    younger = [m.insert(False, 0, 5, 1, 3, 10 + c, port=1 + c % 3) for c in range(12)]
    await bench.step(100)
    assert not any(e.done for e in older + [miss] + younger), "reads issued while the credits were out"
    await bench.run_until_empty(limit=3000)
    order = [n for n in bench.order() if n in {e.name() for e in older + [miss] + younger}]
    dut._log.info("order %s", order)
    assert order.index(miss.name()) == len(older), f"aged miss issued at {order.index(miss.name())} in {order}"


@cocotb.test()
async def latency_hit_keeps_row_behind_predecessor(dut):
    """A latency-class hit blocked by a same-line read keeps its row: no PRE between the two RDs."""
    bench = Bench(dut, age_cap=40, lat_en=1, lat_port=3, credit_delay=150)
    await bench.start()
    await open_rows(bench, [(0, 2, 1), (0, 4, 0)], row=5)
    m = bench.model
    await spend_credits(bench, (0, 4, 0), 5)
    # An older miss to the bank ages while the credits are out
    miss = m.insert(False, 0, 2, 1, 9, 7, port=1)
    pred = m.insert(False, 0, 2, 1, 5, 3, port=2)
    lat = m.insert(False, 0, 2, 1, 5, 3, port=3, lat=True)
    start = m.cycle
    await bench.run_until_empty(limit=3000)
    served = {e.name(): c for c, _, e in bench.cols if e is not None}
    rows = [(c, row[0]) for c, row in bench.rows if row[1:4] == (0, 2, 1) and c > start]
    dut._log.info("RD of predecessor %d, latency read %d, miss %d; bank rows %s", served[pred.name()],
                  served[lat.name()], served[miss.name()], rows)
    between = [r for r in rows if served[pred.name()] <= r[0] <= served[lat.name()]]
    assert not between, f"row commands to the latency read's bank between the two RDs: {between}"
    assert served[miss.name()] > served[lat.name()]


@cocotb.test()
async def latency_reservation_after_port_move(dut):
    """After LAT_PORT moves, a queued latency-class miss of the former port reserves its bank only while its own
    port has an ACT token, so another port's miss to that bank goes while the former port is held."""
    bench = Bench(dut, lat_en=1, lat_port=0)
    await bench.start()
    m = bench.model
    bank = (0, 2, 1)
    await open_rows(bench, [bank], row=5)
    bench.act_hold = 1 << 0
    lat = m.insert(False, *bank, 9, 3, port=0, lat=True)
    await bench.step(20)
    assert not lat.done, "a held port's latency-class miss was served"

    dut.lat_port.value = 1
    other = m.insert(False, *bank, 7, 4, port=1)
    # The PRE, tRP, the ACT, tRCD and the RD take well under 200 cycles at reset timing
    for _ in range(200):
        await bench.step()
        if other.done:
            break
    assert other.done, "another port's miss waited on the former latency-class port's reservation"
    assert not lat.done, "the former latency-class port's miss was served without an ACT token"
    dut._log.info("other port's miss served %d cycles after the move", m.cycle - other.born)

    bench.act_hold = 0
    await bench.run_until_empty()
    assert lat.done


@cocotb.test()
async def latency_class_first(dut):
    """A latency-class read outranks older hits, and goes during a write drain."""
    bench = Bench(dut, lat_en=1, lat_port=3)
    await bench.start()
    await open_rows(bench, [(0, bg, 0) for bg in range(4)], row=2)
    for i in range(30):
        bench.model.insert(False, 0, i % 4, 0, 2, i, port=1)
    lat = bench.model.insert(False, 0, 1, 0, 2, 50, port=3, lat=True)
    await bench.step(12)
    order = bench.order()
    assert order[4] == lat.name(), f"latency read not first: {order}"
    await bench.run_until_empty()
    # During a drain
    for i in range(30):
        bench.model.insert(True, 0, i % 4, 0, 2, i, port=1)
    await bench.step(6)
    lat = bench.model.insert(False, 0, 2, 0, 2, 55, port=3, lat=True)
    waited = 0
    while not lat.done:
        await bench.step()
        waited += 1
        assert waited < 30, "latency read waited for the drain"
    await bench.run_until_empty()


@cocotb.test()
async def drain_watermarks(dut):
    """A drain starts at the high watermark and ends at the low one while reads wait."""
    bench = Bench(dut, wm_high=12, wm_low=4)
    await bench.start()
    await open_rows(bench, [(0, bg, 0) for bg in range(8)], row=3)
    first_wr = None
    for cycle in range(600):
        m = bench.model
        if len(m.free_slots(False)) > 4:
            m.insert(False, 0, cycle % 8, 0, 3, cycle % 60, port=2)
        writes = sum(e is not None for e in m.wq)
        if cycle % 7 == 0 and writes < 12 and first_wr is None:
            m.insert(True, 0, (cycle // 7) % 8, 0, 3, 60 + (cycle // 7) % 4, port=4)
        await bench.step()
        wrs = [c for c, col, _ in bench.cols if col[0] == "WR"]
        if wrs and first_wr is None:
            first_wr = wrs[0]
            at_start = writes
        if first_wr is not None and sum(e is not None for e in m.wq) <= 4:
            break
    assert first_wr is not None, "no drain"
    assert at_start >= 12, f"drain started with {at_start} writes, below the high watermark"
    await bench.step(10)
    left = sum(e is not None for e in bench.model.wq)
    burst = [c for c, col, _ in bench.cols if col[0] == "WR"]
    dut._log.info("drain from %d writes issued %d WR and left %d", at_start, len(burst), left)
    assert left == 4, f"drain left {left} writes (low watermark 4)"
    assert len(burst) == at_start - 4, f"drain from {at_start} writes issued {len(burst)} WR (low watermark 4)"
    for _ in range(40):
        if len(bench.model.free_slots(False)) > 4:
            bench.model.insert(False, 0, 1, 0, 3, 9, port=2)
        await bench.step()
    assert sum(e is not None for e in bench.model.wq) == left, "writes issued below the low watermark"
    await bench.run_until_empty()


@cocotb.test()
async def stalled_drain_lets_aged_read_go(dut):
    """A drain whose write misses face only read hits lets an aged read miss issue within its bound."""
    bench = Bench(dut, age_cap=60, wm_high=12, wm_low=4)
    await bench.start()
    await open_rows(bench, [(0, 1, 2)], row=3)
    m = bench.model
    # Write misses and read hits to one open bank, and a read miss to a closed bank
    writes = [m.insert(True, 0, 1, 2, 9, c, port=4) for c in range(12)]
    hits = [m.insert(False, 0, 1, 2, 3, 10 + c, port=1) for c in range(14)]
    # The read miss arrives once the drain runs, so its bank stays closed
    await bench.step(8)
    miss = m.insert(False, 0, 6, 0, 5, 1, port=2)
    limit = 60 + 320
    waited = 0
    while not miss.done and waited < 1200:
        await bench.step()
        waited += 1
    dut._log.info("aged read miss issued after %d cycles, %d of %d writes and %d of %d hits done", waited,
                  sum(w.done for w in writes), len(writes), sum(h.done for h in hits), len(hits))
    assert miss.done, "read miss never issued"
    assert waited <= limit, f"read miss waited {waited} cycles behind a stalled drain (AGE_CAP + 320 = {limit})"
    await bench.run_until_empty(limit=3000)


async def with_read_load(bench, cycles, until=None):
    m = bench.model
    for cycle in range(cycles):
        if len(m.free_slots(False)) > 8:
            m.insert(False, 1 % RANKS, cycle % 8, 2, 4, cycle % 60, port=5)
        await bench.step()
        if until is not None and until():
            return cycle
    return None


@cocotb.test()
async def write_age_cap(dut):
    """One write below the watermark waits while reads flow, and goes once it passes the write age cap."""
    bench = Bench(dut, wr_age_cap=150)
    await bench.start()
    w = bench.model.insert(True, 0, 5, 3, 11, 1, port=6)
    done = await with_read_load(bench, 400, until=lambda: w.done)
    assert done is not None, "aged write never issued"
    assert done >= 140, f"write issued at {done}, before its age cap, while reads were eligible"
    await bench.run_until_empty()


@cocotb.test()
async def promoted_predecessor(dut):
    """A write with a read waiting on it starts a drain and goes first."""
    bench = Bench(dut)
    await bench.start()
    m = bench.model
    w = m.insert(True, 0, 6, 2, 12, 7, port=1)
    r = m.insert(False, 0, 6, 2, 12, 7, port=2)
    done = await with_read_load(bench, 300, until=lambda: r.done)
    if done is None:
        dut._log.info("rows %s", [x for x in bench.rows if x[1][1] == 0][:10])
        dut._log.info("mode %s prom %s valid %s wor %s blk %s hit %s rdy %s", int(dut.u_sched.mode_q.value), dut.wq_promote.value, dut.wq_valid.value, dut.wq_waits_on_read.value, dut.wq_blocked.value, dut.wq_row_hit.value, dut.wq_wr_ready.value)
        dut._log.info("model open %s", bench.model.open)
        dut._log.info("wq_act %s wq_pre %s wq_col %s", dut.u_sched.wq_act_q.value, dut.u_sched.wq_pre_q.value, dut.u_sched.wq_col_q.value)
    assert done is not None and done < 120, f"read behind a write waited {done}"
    order = bench.order()
    assert order.index(w.name()) < order.index(r.name())
    await bench.run_until_empty()


@cocotb.test()
async def read_write_read_chain(dut):
    """R1, W2 waiting on R1, R2 waiting on W2 (one line) issue as R1, W2, R2."""
    bench = Bench(dut)
    await bench.start()
    m = bench.model
    r1 = m.insert(False, 0, 4, 1, 13, 2, port=1)
    w2 = m.insert(True, 0, 4, 1, 13, 2, port=1)
    r2 = m.insert(False, 0, 4, 1, 13, 2, port=1)
    done = await with_read_load(bench, 400, until=lambda: r2.done)
    assert done is not None, "read-write-read chain hung"
    order = [n for n in bench.order() if n in (r1.name(), w2.name(), r2.name())]
    assert order == [r1.name(), w2.name(), r2.name()], f"chain order {order}"
    await bench.run_until_empty()


@cocotb.test()
async def promoted_act_hold(dut):
    """A promoted write's ACT follows the waiting read's port token and is debited to that port."""
    bench = Bench(dut)
    await bench.start()
    m = bench.model
    bench.act_hold = 1 << 1
    w = m.insert(True, 0, 7, 3, 21, 0, port=1)
    r = m.insert(False, 0, 7, 3, 21, 0, port=0)
    await bench.step(60)
    acts = [(c, p) for c, p, row in bench.act_ports if row[2:4] == (7, 3)]
    assert acts and acts[0][1] == 0, f"promoted ACT port {acts}"
    assert w.done and r.done
    # Both ports held: no ACT
    bench.act_hold = 3
    w = m.insert(True, 0, 7, 2, 22, 0, port=1)
    r = m.insert(False, 0, 7, 2, 22, 0, port=0)
    await bench.step(60)
    assert not any(row[2:4] == (7, 2) for _, _, row in bench.act_ports), "ACT for a held port"
    bench.act_hold = 0
    await bench.run_until_empty()


async def lent_act(bench, chain, hold, bank, cycles=120):
    """Queue `chain` (write flag and port of each entry, oldest first) on one line of a closed bank with
    `act_hold` at `hold`, run, and return the entries and the ports debited for ACTs at that bank."""
    m = bench.model
    bench.act_hold = hold
    since = m.cycle
    entries = [m.insert(write, 0, *bank, 40 + bank[1], 5, port=port) for write, port in chain]
    await bench.step(cycles)
    acts = [p for c, p, row in bench.act_ports if row[1:4] == (0, *bank) and c >= since]
    return entries, acts


@cocotb.test()
async def held_read_lends_from_waiting_write(dut):
    """A read of a port without tokens, with another port's write of its line behind it, takes its ACT on the
    writer's token. The writer's other writes are no longer stuck behind it."""
    bench = Bench(dut)
    await bench.start()
    entries, acts = await lent_act(bench, [(False, 1), (True, 0)], hold=1 << 1, bank=(3, 2))
    assert all(e.done for e in entries), f"chain of a held read and another port's write never issued, ACTs {acts}"
    assert acts == [0], f"ACT ports {acts}, the read's ACT must be debited to the waiting writer"
    bench.act_hold = 0
    await bench.run_until_empty()


@cocotb.test()
async def held_entries_lend_in_both_queues(dut):
    """Reads and writes of a port without tokens, waited on by another port's read or write, each take their ACT
    on the waiting port's token."""
    bench = Bench(dut)
    await bench.start()
    for number, (head, waiter) in enumerate(((False, False), (True, False), (True, True))):
        entries, acts = await lent_act(bench, [(head, 1), (waiter, 0)], hold=1 << 1, bank=(4 + number, 1))
        kinds = ("W" if head else "R") + ("W" if waiter else "R")
        assert all(e.done for e in entries), f"{kinds}: chain behind a held port never issued, ACTs {acts}"
        assert acts == [0], f"{kinds}: ACT ports {acts}, expected the waiting port 0"
    bench.act_hold = 0
    await bench.run_until_empty()


@cocotb.test()
async def lender_found_past_held_ports(dut):
    """Two held ports in a row ahead of a port with tokens: the head's ACT goes to the port with tokens. With
    the head's own port holding tokens, its own port pays."""
    bench = Bench(dut)
    await bench.start()
    third = min(2, PORTS - 1)
    held = 1 << 1 | 1 << third if third != 1 else 1 << 1
    entries, acts = await lent_act(bench, [(False, 1), (True, third), (False, 1), (False, 0)], hold=held,
                                   bank=(2, 3))
    assert all(e.done for e in entries), f"chain behind two held ports never issued, ACTs {acts}"
    assert acts == [0], f"ACT ports {acts}, expected port 0 behind the held ports"
    entries, acts = await lent_act(bench, [(False, 1), (True, 0)], hold=0, bank=(6, 0))
    assert all(e.done for e in entries) and acts == [1], f"ACT ports {acts}, the head's own port must pay"
    bench.act_hold = 0
    await bench.run_until_empty()


@cocotb.test()
async def held_port_gets_no_act_from_itself(dut):
    """A port without tokens gets no ACT for a chain of its own entries, however it orders them, and its misses
    of other lines stay held while another port lends for one shared line."""
    bench = Bench(dut)
    await bench.start()
    entries, acts = await lent_act(bench, [(False, 1), (True, 1), (False, 1)], hold=1 << 1, bank=(1, 1))
    assert not acts and not any(e.done for e in entries), f"ACT ports {acts} for a chain of a held port"
    shared, acts = await lent_act(bench, [(False, 1), (True, 0)], hold=1 << 1, bank=(1, 2))
    assert all(e.done for e in shared) and acts == [0], f"ACT ports {acts} at the shared line"
    assert not any(e.done for e in entries), "the held port's own chain issued on another port's token"
    bench.act_hold = 0
    await bench.run_until_empty()


@cocotb.test()
async def promoted_write_keeps_own_token(dut):
    """A write whose port has tokens is not held by the empty bucket of a read waiting on it."""
    bench = Bench(dut)
    await bench.start()
    entries, acts = await lent_act(bench, [(True, 1), (False, 0)], hold=1 << 0, bank=(5, 3))
    assert entries[0].done, f"port 1's write waited on port 0's token, ACT ports {acts}"
    assert acts == [1], f"ACT ports {acts}, the write's own port must pay"
    bench.act_hold = 0
    await bench.run_until_empty()


@cocotb.test()
async def maintenance_claim(dut):
    """A refresh claim stops columns and ACTs on its rank, closes it, refreshes it; the other rank keeps going."""
    bench = Bench(dut)
    await bench.start()
    await open_rows(bench, [(r, bg, 0) for r in range(RANKS) for bg in range(8)], row=6)
    m = bench.model
    for i in range(40):
        m.insert(False, i % RANKS, i % 8, 0, 6, i, port=1)
    await bench.step(8)
    owner = Owner("ref", 0, 3, urgent=True)
    bench.owners.append(owner)
    claim_cycle = m.cycle
    for _ in range(200):
        if len(m.free_slots(False)) > 10:
            m.insert(False, 0, 3, 0, 6, 5, port=1)
            if RANKS > 1:
                m.insert(False, 1, 2, 0, 6, 5, port=1)
        await bench.step()
        if not owner.active:
            break
    assert not owner.active, "REFab never issued"
    late_cols = [c for c, col, _ in bench.cols if col[1] == 0 and claim_cycle + 3 < c <= owner.issued_at]
    assert not late_cols, f"columns to the claimed rank at {late_cols}"
    preab = [c for c, row in bench.rows if row[0] == "PREAB" and row[1] == 0 and c >= claim_cycle]
    assert preab and preab[0] < owner.issued_at
    if RANKS > 1:
        other = [c for c, col, _ in bench.cols if col[1] == 1 and claim_cycle < c <= owner.issued_at]
        assert other, "the other rank stopped during the claim"
    await bench.run_until_empty()


@cocotb.test()
async def credits_limit(dut):
    """Reads stop at RDQ_DEPTH outstanding tags and resume on credit returns."""
    bench = Bench(dut, credit_delay=120)
    await bench.start()
    await open_rows(bench, [(0, bg, 0) for bg in range(8)], row=2)
    for i in range(40):
        bench.model.insert(False, 0, i % 8, 0, 2, i)
    await bench.run_until_empty(limit=2000)
    assert bench.max_outstanding == RDQ_DEPTH, f"outstanding reached {bench.max_outstanding}"


@cocotb.test()
async def random_traffic(dut):
    """Random reads, writes, partial writes and chains on every page policy; all checks on, and everything drains."""
    for policy in (0, 1, 2):
        rng = random.Random(100 + policy)
        bench = Bench(dut, page_policy=policy, age_cap=200, wr_age_cap=300, wm_high=16, wm_low=6, lat_en=1,
                      lat_port=7, seed=policy)
        await bench.start()
        m = bench.model
        lines = [(rng.randrange(RANKS), rng.randrange(8), rng.randrange(4), rng.randrange(4), rng.randrange(64))
                 for _ in range(40)]
        for cycle in range(1500):
            if rng.random() < 0.5:
                line = rng.choice(lines)
                write = rng.random() < 0.35
                partial = write and rng.random() < 0.3
                if (m.free_slots(write)):
                    m.insert(write, *line, port=rng.randrange(PORTS), lat=(not write and rng.random() < 0.05),
                             rmw=partial)
            if cycle % 300 == 100:
                bench.owners.append(Owner("ref", rng.randrange(RANKS), 3, urgent=rng.random() < 0.5))
            bench.act_hold = rng.getrandbits(PORTS) if rng.random() < 0.02 else bench.act_hold
            if cycle % 50 == 0:
                bench.act_hold = 0
            await bench.step()
        bench.act_hold = 0
        await bench.run_until_empty(limit=8000)
        dut._log.info("policy %d: %d columns, %d row commands", policy, len(bench.cols), len(bench.rows))


@cocotb.test()
async def random_timing_traffic(dut):
    """Random traffic with small random timing values, so that every look-ahead case of the pick is crossed."""
    from tests.tcheck.timing_model import TIMING_FIELDS
    for run in range(3):
        rng = random.Random(500 + run)
        timing = {name: rng.randint(1, 40) for name in TIMING_FIELDS}
        timing.update(t_refi_cyc=0, t_refisb_cyc=0)
        bench = Bench(dut, timing=timing, page_policy=run % 3, age_cap=150, wr_age_cap=250, wm_high=10, wm_low=3,
                      lat_en=1, lat_port=0, rank_switch=rng.randint(1, 8), seed=run)
        await bench.start()
        m = bench.model
        lines = [(rng.randrange(RANKS), rng.randrange(8), rng.randrange(4), rng.randrange(3), rng.randrange(64))
                 for _ in range(30)]
        for cycle in range(1500):
            if rng.random() < 0.6:
                line = rng.choice(lines)
                write = rng.random() < 0.4
                if m.free_slots(write):
                    m.insert(write, *line, port=rng.randrange(PORTS), lat=(not write and rng.random() < 0.05),
                             rmw=write and rng.random() < 0.25)
            if cycle % 250 == 60:
                bench.owners.append(Owner("ref", rng.randrange(RANKS), rng.choice([3, 4, 5]),
                                          urgent=rng.random() < 0.5, bank=rng.randrange(4)))
            await bench.step()
        await bench.run_until_empty(limit=8000)
        cols = len(bench.cols)
        dut._log.info("timing set %d: %d columns, %d row commands", run, cols, len(bench.rows))


@cocotb.test()
async def abo_drain_window(dut):
    """ABO: columns go while ABO_COL_ALLOW is high, then the rank is closed and gets its RFMab; no ACT meanwhile."""
    bench = Bench(dut)
    await bench.start()
    await open_rows(bench, [(r, bg, 1) for r in range(RANKS) for bg in range(8)], row=9)
    m = bench.model
    for i in range(40):
        m.insert(False, i % RANKS, i % 8, 1, 9, i, port=1)
    await bench.step(6)
    owner = Owner("abo", 0, 5)
    bench.owners.append(owner)
    bench.abo_col_allow = 1
    start = m.cycle
    await bench.step(10)
    allow_end = m.cycle
    bench.abo_col_allow = 0
    for _ in range(300):
        await bench.step()
        if not owner.active:
            break
    assert not owner.active, "RFMab never issued"
    window = [c for c, col, _ in bench.cols if col[1] == 0 and start + 3 < c < allow_end]
    assert window, "no columns to the alerted rank during the drain window"
    early_close = [c for c, row in bench.rows if row[0] in ("PRE", "PREAB") and row[1] == 0 and start < c < allow_end]
    assert not early_close, f"rank closed inside the drain window at {early_close}"
    late = [c for c, col, _ in bench.cols if col[1] == 0 and allow_end + 3 < c <= owner.issued_at]
    assert not late, f"columns to the alerted rank after the window at {late}"
    acts = [c for c, row in bench.rows if row[0] == "ACT" and row[1] == 0 and start + 2 < c <= owner.issued_at]
    assert not acts, f"ACT during recovery at {acts}"
    await bench.run_until_empty()


@cocotb.test()
async def table_mrr_and_mrw(dut):
    """Table commands: MRW on a claimed, closed rank, then MRR on the column slot with its read tag."""
    bench = Bench(dut)
    await bench.start()
    await open_rows(bench, [(0, 2, 2)], row=3)
    mrw = Owner("tbl", 0, 6)
    bench.owners.append(mrw)
    for _ in range(200):
        await bench.step()
        if not mrw.active:
            break
    assert not mrw.active, "MRW never issued"
    mrr = Owner("tbl", 0, 2, column=True, mr_addr=0x2D)
    bench.owners.append(mrr)
    for _ in range(200):
        await bench.step()
        if not mrr.active:
            break
    assert not mrr.active, "MRR never issued"
    await bench.step(8)


@cocotb.test()
async def page_policies(dut):
    """Open page keeps an idle row open, closed page closes it at once, adaptive after ADAPT_IDLE cycles."""
    for policy, expect in ((0, None), (1, (0, 8)), (2, (32, 44))):
        bench = Bench(dut, page_policy=policy)
        await bench.start()
        await open_rows(bench, [(0, 5, 2)], row=4)
        last_col = bench.cols[-1][0]
        await bench.step(80)
        pre = [c for c, row in bench.rows if row[0] == "PRE" and row[2:4] == (5, 2)]
        if expect is None:
            assert not pre, f"open page closed an idle row at {pre}"
        else:
            assert pre, f"policy {policy} never closed the idle row"
            delay = pre[0] - last_col
            assert expect[0] <= delay <= expect[1], f"policy {policy}: row closed {delay} cycles after its last use"


@cocotb.test()
async def two_rank_hit_streams(dut):
    """Row hits on both ranks: the rank preference keeps the bus at least 90% busy."""
    if RANKS < 2:
        return
    bench = Bench(dut, rank_switch=16)
    await bench.start()
    await open_rows(bench, [(r, bg, 0) for r in range(2) for bg in range(8)], row=1)
    m = bench.model
    first = len(bench.cols)
    for cycle in range(600):
        while len(m.free_slots(False)) > 2:
            i = m.uid
            m.insert(False, i % 2, (i // 2) % 8, 0, 1, i % 60, port=i % PORTS)
        await bench.step()
    stream = bench.cols[first:]
    span = stream[-1][0] - stream[50][0] + 1
    use = (len(stream) - 50) / span
    switches = sum(1 for a, b in zip(stream, stream[1:]) if a[1][1] != b[1][1])
    dut._log.info("bus use %.3f over %d cycles, %d rank switches", use, span, switches)
    assert use >= 0.9, f"bus use {use:.3f} below 90%"
    await bench.run_until_empty()


def chain_order(model, reads):
    """Column order that the reservation rule gives for latency-class reads of one bank, oldest holder first:
    each read's chain, nearest predecessor last, then the read. A partial write has its RMW read and its WR."""
    order = []
    for r in sorted(reads, key=lambda e: e.uid):
        for e in list(reversed(model.chain(r))) + [r]:
            order += [e.name()] * (2 if e.write and e.rmw else 1)
    return order


async def insert_each(bench, *entries):
    """Insert one entry per cycle, as admission does, and return them."""
    out = []
    for args, kwargs in entries:
        out.append(bench.model.insert(*args, **kwargs))
        await bench.step()
    return out


async def watch_reservation(bench, read, cycles):
    """Step until the queues are empty. Return the cycles in which the scheduler did not report the bank of read
    reserved although the model's rule makes the waiting read its holder, and those in which it reported the
    bank's holder left."""
    m = bench.model
    key = (read.rank, read.bg, read.bank)
    missing = []
    left = []
    held_since = None
    for _ in range(cycles):
        if not m.entries():
            break
        holder = m.holders(bench.act_hold).get(key)
        if holder is read and m.blocked(read):
            held_since = m.cycle if held_since is None else held_since
            if m.cycle - held_since >= 3 and key not in bench.lat_banks():
                missing.append(m.cycle)
        if key in bench.lat_banks("lat_left"):
            left.append(m.cycle)
        await bench.step()
    return missing, left


@cocotb.test()
async def latency_two_chains_one_bank(dut):
    """Two latency-class reads chained behind other ports' writes to two rows of one bank: the older read holds
    the bank while it waits, its chain goes first, then the younger read's chain, and nothing hangs."""
    bench = Bench(dut, lat_en=1, lat_port=3)
    await bench.start()
    m = bench.model
    bank = (0, 3, 2)
    # The younger read's write is the older write, so age order alone would serve it first
    w_young, w_old, first, second = await insert_each(
        bench, ((True, *bank, 11, 4), dict(port=2)), ((True, *bank, 10, 5), dict(port=1)),
        ((False, *bank, 10, 5), dict(port=3, lat=True)), ((False, *bank, 11, 4), dict(port=3, lat=True)))
    expected = chain_order(m, [first, second])
    assert m.holders(0)[bank] is first
    missing, _ = await watch_reservation(bench, first, 400)
    await bench.run_until_empty(limit=400)
    names = {e.name() for e in (w_young, w_old, first, second)}
    order = [n for n in bench.order() if n in names]
    dut._log.info("order %s, done at cycle %d", order, m.cycle)
    assert not missing, f"bank not reserved for its chained holder at cycles {missing}"
    assert order == expected, f"order {order}, rule gives {expected}"


@cocotb.test()
async def latency_holder_behind_write(dut):
    """A latency-class read chained behind another port's partial write holds its bank while it waits: an older
    aged miss of a third port gets no PRE or ACT there until the read is served."""
    bench = Bench(dut, lat_en=1, lat_port=3, age_cap=20)
    await bench.start()
    m = bench.model
    bank = (0, 5, 1)
    await open_rows(bench, [bank], row=6)
    other, write, read = await insert_each(
        bench, ((False, *bank, 9, 7), dict(port=1)), ((True, *bank, 12, 3), dict(port=2, rmw=True)),
        ((False, *bank, 12, 3), dict(port=3, lat=True)))
    expected = chain_order(m, [read]) + [other.name()]
    missing, _ = await watch_reservation(bench, read, 400)
    await bench.run_until_empty(limit=400)
    order = [n for n in bench.order() if n in {other.name(), write.name(), read.name()}]
    dut._log.info("order %s", order)
    assert not missing, f"bank not reserved for its chained holder at cycles {missing}"
    assert order == expected, f"order {order}, rule gives {expected}"


@cocotb.test()
async def latency_younger_read_waits(dut):
    """A younger latency-class miss to another row of a reserved bank waits for the holder, which is chained behind
    a write; the holder's bank is reported left once its read goes."""
    bench = Bench(dut, lat_en=1, lat_port=3)
    await bench.start()
    m = bench.model
    bank = (RANKS - 1, 6, 3)
    write, holder, younger = await insert_each(
        bench, ((True, *bank, 10, 5), dict(port=1, rmw=True)), ((False, *bank, 10, 5), dict(port=3, lat=True)),
        ((False, *bank, 11, 6), dict(port=3, lat=True)))
    expected = chain_order(m, [holder, younger])
    missing, left = await watch_reservation(bench, holder, 400)
    await bench.run_until_empty(limit=400)
    order = [n for n in bench.order() if n in {write.name(), holder.name(), younger.name()}]
    dut._log.info("order %s, lat_left at %s", order, left)
    assert not missing, f"bank not reserved for its chained holder at cycles {missing}"
    assert order == expected, f"order {order}, rule gives {expected}"
    assert left, "lat_left never showed the holder's bank"
