"""Timing-safe slot engine inside vt_sched, against the slot model and the queue model."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from slot_model import COL_PHASE, IDLE, READ, ROW_PHASE, WRITE, CANDIDATE_LEAD, Slot, SlotModel, pack_table
from tests.sched.queue_model import COL_NAMES, ROW_NAMES, QueueModel
from tests.sched.sched_bench import PORTS, RANKS, RQ_DEPTH, WQ_DEPTH, SchedBench
from tests.tcheck.timing_model import RESET_TIMING

BANKS = RANKS * 32
CREDIT_DELAY = 12
SAFE_OFF, SAFE_ENTERING, SAFE_ON, SAFE_LEAVING = 0, 1, 2, 3
START_AT = 10


def example_table():
    """Ports 0 and 1 each read and then write every bank group, with one idle slot for the
    write-to-read turnaround. Each bank group comes back after 8 slots (40 cycles)."""
    slots = [Slot(owner=j // 8, dir=READ, bg=j % 8) for j in range(16)]
    slots += [Slot(owner=j // 8, dir=WRITE, bg=j % 8) for j in range(16)]
    slots.append(Slot(dir=IDLE))
    return slots


class SafeBench(SchedBench):
    def __init__(self, dut, table, slot_len=5, timing=None, holds=(), seed=1, page_policy=1):
        super().__init__(dut, timing)
        self.table = list(table)
        self.slot_len = slot_len
        self.page_policy = page_policy
        self.start_at = START_AT
        self.blocks = []
        self.dropped = 0
        self.open_bank_slots = 0
        self.model = QueueModel(RANKS, RQ_DEPTH, WQ_DEPTH, self.timing)
        self.model.rng = random.Random(seed)
        self.slots = SlotModel(self.table, slot_len, len(self.table), self.timing, PORTS, holds)
        self.holds = list(holds)
        self.returns = deque()
        self.errors = []
        self.row_exp = {}
        self.col_exp = {}
        self.payer_exp = {}
        self.inflight = {}
        self.served = []
        self.acts = []
        self.slot_errors = 0
        self.starts = {}
        self.capped = set()
        self.token_holds = {}
        self.held_slots = 0
        self.payers = []
        self.foreign = 0

    async def start(self, state=SAFE_ON):
        inputs = dict(page_policy=self.page_policy, wm_high=24, wm_low=8, rank_switch=16, lat_en=0, lat_port=0, adapt_idle=32,
                      slot_len=self.slot_len, frame_slots=len(self.table), slot_table=pack_table(self.table),
                      abo_col_allow=1, safe_state=state)
        for name in ("abo_req", "ref_req", "tbl_req", "pwr_req", "ref_urgent", "abo_block_act", "abo_close",
                     "ref_block_act", "ref_close", "tbl_block_act", "tbl_close", "pwr_block_act", "pwr_close",
                     "act_hold", "credit_return", "abo_col_stop"):
            inputs[name] = 0
        await self.reset(inputs)
        horizon = 200000
        self.starts = {t: j for t, j in self.slots.starts(horizon)}

    @property
    def tau(self):
        return self.model.cycle - self.start_at

    def blocked_at(self, tau):
        return any(w <= tau < w + length for w, length in self.blocks)

    def act_hold(self):
        return sum(1 << port for port, windows in self.token_holds.items()
                   if any(w <= self.tau < w + length for w, length in windows))

    def hold_at(self, tau):
        return any(w <= tau < w + length for w, length in self.holds)

    def expect(self):
        """Pick the request of the slot starting three cycles from now, as the specification says."""
        start = self.tau + CANDIDATE_LEAD
        if start not in self.starts:
            return
        entry = self.table[self.starts[start]]
        # The owner's ACT-token hold is seen with its candidates, and a held owner's slot stays idle
        if entry.dir != IDLE and self.act_hold() >> entry.owner & 1:
            self.held_slots += 1
            return
        live = {uid for uid, col_at in self.inflight.items() if col_at >= self.model.cycle}
        e = self.slots.choose(self.model, entry, live)
        if e is None:
            return
        why = self.slots.dropped(e, self.blocked_at(start - 1), self.model.open)
        if why == "alert":
            self.dropped += 1
            return
        if why == "open bank":
            self.open_bank_slots += 1
            return
        base = self.start_at + start
        pre = start + self.slots.pre_delay
        if pre in self.starts:
            pre += 1
        self.row_exp[base] = ("ACT", e.rank, e.bg, e.bank, e.row)
        self.payer_exp[base] = entry.owner
        if e.port != entry.owner:
            self.foreign += 1
        write = e.write and not (e.rmw and not e.rmw_read_done)
        self.col_exp[base + self.slots.col_delay] = ("WR" if write else "RD", e.uid)
        self.row_exp[self.start_at + pre] = ("PRE", e.rank, e.bg, e.bank, None)
        self.inflight[e.uid] = base + self.slots.col_delay

    def drive(self):
        dut = self.dut
        for name, value in self.model.vectors().items():
            getattr(dut, name).value = value
        dut.safe_start.value = int(self.tau == 0)
        # The engine launches a slot four cycles before its ACT, so the hold is seen that far ahead
        dut.hold_ahead.value = int(self.tau >= 0 and self.hold_at(self.tau + 4))
        capped = 0
        for port, rank, bg, bank in self.capped:
            capped |= 1 << (port * BANKS + (rank << 5 | bg << 2 | bank))
        dut.capped.value = capped
        dut.act_hold.value = self.act_hold()
        dut.abo_block_act.value = (1 << RANKS) - 1 if self.blocked_at(self.tau) else 0
        returning = 1 if self.returns and self.returns[0] <= self.model.cycle else 0
        if returning:
            self.returns.popleft()
        dut.credit_return.value = returning

    def sample(self):
        k = self.model.cycle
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
        if self.read("slot_err"):
            self.slot_errors += 1
        served, errors = self.model.apply(row, col, from_wq, idx, rmw)
        self.errors += [f"cycle {k}: {e}" for e in errors]
        if self.read("rd_push"):
            self.returns.append(k + CREDIT_DELAY)

        want_row = self.row_exp.pop(k, None)
        want_payer = self.payer_exp.pop(k, None)
        if row is not None and row[0] == "ACT":
            self.acts.append((k, row))
            payer = self.read("act_port") if self.read("act_valid") else None
            self.payers.append(payer)
            if want_payer is not None and payer != want_payer:
                self.errors.append(f"cycle {k} (tau {self.tau}): ACT debited to port {payer}, expected {want_payer}")
        if row is not None:
            got = (row[0], row[1], row[2], row[3], row[4] if row[0] == "ACT" else None)
            if want_row is None or got != want_row or row[5] != ROW_PHASE:
                self.errors.append(f"cycle {k} (tau {self.tau}): row {row}, expected {want_row}")
        elif want_row is not None:
            self.errors.append(f"cycle {k} (tau {self.tau}): no row command, expected {want_row}")
        want_col = self.col_exp.pop(k, None)
        if col is not None:
            got = (col[0], served.uid if served is not None else None)
            if want_col is None or got != want_col or col[5] != COL_PHASE:
                self.errors.append(f"cycle {k} (tau {self.tau}): column {col} for {got}, expected {want_col}")
            if served is not None:
                self.served.append((k, col[0], served.port, served.uid))
        elif want_col is not None:
            self.errors.append(f"cycle {k} (tau {self.tau}): no column command, expected {want_col}")

    async def step(self, cycles=1):
        for _ in range(cycles):
            if self.tau >= 0:
                self.expect()
            self.drive()
            self.sample()
            await FallingEdge(self.dut.clk)
        assert not self.errors, "\n".join(self.errors[:20])

    async def run_until_empty(self, limit=20000):
        for _ in range(limit):
            if not self.model.entries() and not self.row_exp and not self.col_exp:
                await self.step(8)
                return
            await self.step()
        left = [e.name() for e in self.model.entries()]
        raise AssertionError(f"entries left after {limit} cycles: {left}")


def stimulus(rng, ports, count, span, rmw=True, rank=0):
    """Requests (cycle, port, write, partial, bg, bank, row, col), sorted by cycle."""
    out = []
    for _ in range(count):
        write = rng.random() < 0.4
        out.append((rng.randrange(span), rng.choice(ports), write, rmw and write and rng.random() < 0.3,
                    rng.randrange(8), rng.randrange(4), rng.randrange(1 << 12), rng.randrange(64)))
    return sorted(out)


async def play(bench, requests, extra=0):
    """Insert each request at its cycle or, like admission in the mode, once its port has room in its
    own share of the queue. Requests of one port keep their order."""
    waiting = {port: deque(r for r in requests if r[1] == port) for port in {r[1] for r in requests}}
    share = {False: RQ_DEPTH // PORTS, True: WQ_DEPTH // PORTS}
    while any(waiting.values()) or bench.model.entries() or bench.row_exp or bench.col_exp:
        for port, queue in waiting.items():
            if queue and queue[0][0] <= bench.tau:
                _, _, write, partial, bg, bank, row, col = queue[0]
                held = sum(1 for e in bench.model.entries() if e.port == port and e.write == write)
                if held < share[write]:
                    queue.popleft()
                    assert bench.model.insert(write, 0, bg, bank, row, col, port=port, rmw=partial) is not None
        await bench.step()
        if bench.tau > 40000:
            raise AssertionError(f"no progress: {[e.name() for e in bench.model.entries()]}")
    await bench.step(extra)


@cocotb.test()
async def slots_at_fixed_times(dut):
    """Every command of every slot at its fixed cycle and phase, with reads, writes and partial writes."""
    bench = SafeBench(dut, example_table())
    await bench.start()
    await bench.step(START_AT)
    rng = random.Random(3)
    await play(bench, stimulus(rng, [0, 1], 60, 1500), extra=40)
    assert bench.slot_errors == 0, f"{bench.slot_errors} configuration errors on a legal table"
    assert len(bench.served) >= 60


@cocotb.test()
async def victim_timing_ignores_attacker(dut):
    """Port 1's commands fall in the same cycles whether port 0 is idle or streams to every bank group."""
    rng = random.Random(7)
    victim = stimulus(rng, [1], 40, 2000)
    attacker = stimulus(rng, [0], 150, 2000)
    logs = []
    for traffic in (victim, sorted(victim + attacker)):
        bench = SafeBench(dut, example_table())
        await bench.start()
        await bench.step(START_AT)
        await play(bench, traffic, extra=40)
        assert bench.slot_errors == 0
        logs.append([(k, cmd) for k, cmd, port, _ in bench.served if port == 1])
    first = next((n for n, (a, b) in enumerate(zip(logs[0], logs[1])) if a != b), min(len(logs[0]), len(logs[1])))
    assert logs[0] == logs[1], f"victim columns differ from {first}: {logs[0][first:first + 4]} / {logs[1][first:first + 4]}"
    assert len(logs[0]) >= 40


@cocotb.test()
async def windows_hold_the_frame(dut):
    """No slot starts inside a window; the frame carries on with its next entry afterwards."""
    holds = [(200, 128), (700, 400)]
    bench = SafeBench(dut, example_table(), holds=holds)
    await bench.start()
    await bench.step(START_AT)
    rng = random.Random(11)
    await play(bench, stimulus(rng, [0, 1], 80, 1400), extra=40)
    for k, row in bench.acts:
        tau = k - START_AT
        assert not any(w <= tau < w + length for w, length in holds), f"ACT at tau {tau} inside a window"
    assert bench.slot_errors == 0


@cocotb.test()
async def pre_moves_off_a_slot_start(dut):
    """With P a multiple of L each PRE goes one cycle late, clear of the next slot's ACT."""
    timing = dict(RESET_TIMING, t_wrp=100)
    bench = SafeBench(dut, example_table(), timing=timing)
    assert bench.slots.pre_delay % bench.slot_len == 0
    await bench.start()
    await bench.step(START_AT)
    rng = random.Random(5)
    await play(bench, stimulus(rng, [0, 1], 50, 1200), extra=40)
    assert bench.slot_errors == 0


@cocotb.test()
async def capped_bank_is_skipped(dut):
    """A port at its ACT cap on one bank has its requests to that bank passed over."""
    bench = SafeBench(dut, example_table())
    bench.capped = {(0, 0, 0, 0)}
    bench.slots.capped = bench.capped
    await bench.start()
    await bench.step(START_AT)
    for n in range(6):
        bench.model.insert(False, 0, 0, 0, 10 + n, n, port=0)
        bench.model.insert(False, 0, 0, 1, 20 + n, n, port=0)
    await bench.step(1400)
    left = {(e.bank, e.port) for e in bench.model.entries()}
    assert left == {(0, 0)}, f"left in the queue: {left}"
    assert all(row[3] != 0 for _, row in bench.acts), "ACT to the capped bank"


@cocotb.test()
async def illegal_table_sets_error(dut):
    """A table that writes one bank group in back-to-back slots drops slot commands and flags it."""
    table = [Slot(owner=0, dir=WRITE, bg=0), Slot(owner=1, dir=WRITE, bg=0)]
    bench = SafeBench(dut, table, slot_len=2)
    await bench.start()
    await bench.step(START_AT)
    for n in range(4):
        bench.model.insert(True, 0, 0, n, 30 + n, n, port=0)
        bench.model.insert(True, 0, 0, n, 40 + n, n, port=1)
    # The model's expectations do not hold for this table; only legality and the flag are checked
    for _ in range(300):
        bench.row_exp.clear()
        bench.col_exp.clear()
        bench.drive()
        bench.sample()
        bench.errors = [e for e in bench.errors if "expected" not in e]
        await FallingEdge(dut.clk)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert bench.slot_errors > 0, "no configuration error"



@cocotb.test()
async def held_owner_leaves_slot_idle(dut):
    """A port without an ACT token gets no ACT in its slots, no other port takes them, and the other
    port's commands fall in the same cycles as with no hold."""
    rng = random.Random(13)
    victim = stimulus(rng, [1], 40, 2000)
    throttled = stimulus(rng, [0], 120, 2000)
    # Port 0 runs out of tokens in bursts, as a drained bucket looks from the scheduler
    windows = []
    tau = 50
    while tau < 3000:
        length = rng.randrange(5, 200)
        windows.append((tau, length))
        tau += length + rng.randrange(20, 200)
    logs = []
    for holding in (False, True):
        bench = SafeBench(dut, example_table())
        if holding:
            bench.token_holds = {0: windows}
        await bench.start()
        await bench.step(START_AT)
        await play(bench, sorted(victim + throttled), extra=40)
        assert bench.slot_errors == 0
        if holding:
            assert bench.held_slots > 20, f"only {bench.held_slots} slots of port 0 were held"
        logs.append([(k, cmd) for k, cmd, port, _ in bench.served if port == 1])
    assert logs[0] == logs[1], "port 1 columns moved when port 0 was held"
    assert len(logs[0]) >= 40


def insert_chain(bench, chain, bg, row):
    """Queue a chain of (port, kind) entries, oldest first, on one line of bank 1: "R" a read, "W" a full
    write and "P" a partial write."""
    return [bench.model.insert(kind != "R", 0, bg, 1, row, 7, port=port, rmw=kind == "P") for port, kind in chain]


# Chains whose head port 1 holds while port 1 has no ACT token, one line each
HELD_HEADS = [
    [(1, "R"), (0, "W"), (0, "R")],
    [(1, "W"), (0, "R")],
    [(1, "R"), (1, "W"), (0, "R")],
    [(1, "P"), (0, "R")],
    [(1, "W"), (0, "W")],
    [(1, "R"), (0, "R"), (1, "W"), (0, "R")],
]


@cocotb.test()
async def held_heads_go_in_waiting_slots(dut):
    """Port 1 has no ACT token. Heads of port 1 on lines that port 0 also uses go in port 0's slots of their
    kind, on port 0's token, and port 0's requests behind them are served. Port 1's requests that port 0
    does not wait on stay queued until port 1 has tokens again, and then go in its own slots."""
    bench = SafeBench(dut, example_table())
    bench.token_holds = {1: [(0, 1 << 20)]}
    await bench.start()
    await bench.step(START_AT)

    # Heads first, the waiting entries 200 and 300 cycles later, as the entries of a slow second master
    heads, rest = [], []
    for bg, chain in enumerate(HELD_HEADS):
        split = next(n for n, (port, _) in enumerate(chain) if port == 0)
        heads.append((chain[:split], bg))
        rest.append((chain[split:], bg))
    for chain, bg in heads:
        insert_chain(bench, chain, bg, 0x50 + bg)
    await bench.step(200)
    for chain, bg in rest:
        insert_chain(bench, chain[:1], bg, 0x50 + bg)
    await bench.step(100)
    for chain, bg in rest:
        insert_chain(bench, chain[1:], bg, 0x50 + bg)
    own = insert_chain(bench, [(0, "R")], 0, 0x60)
    alone = insert_chain(bench, [(1, "R")], 6, 0x61) + insert_chain(bench, [(0, "R"), (1, "R")], 7, 0x62)[1:]

    await bench.step(2500)
    left = sorted(e.name() for e in bench.model.entries())
    assert left == sorted(e.name() for e in alone), f"queued with port 1 held: {left}"
    assert all(e.done for e in own), "port 0's own read not served"
    assert bench.foreign >= 8, f"only {bench.foreign} heads of port 1 went in port 0's slots"
    assert bench.payers and set(bench.payers) == {0}, f"ACTs debited to ports {sorted(set(bench.payers))}"

    bench.token_holds = {1: [(0, bench.tau)]}
    await bench.run_until_empty()
    assert bench.slot_errors == 0


@cocotb.test()
async def shared_lines_with_held_ports(dut):
    """Both ports on a few shared lines, each out of tokens in bursts: every slot against the model, each slot
    ACT debited to the slot's owner, and every request served."""
    rng = random.Random(43)
    lines = [(rng.randrange(8), rng.randrange(4), rng.randrange(1 << 12), rng.randrange(64)) for _ in range(12)]
    requests = []
    for _ in range(160):
        write = rng.random() < 0.45
        requests.append((rng.randrange(2400), rng.choice([0, 1]), write, write and rng.random() < 0.3,
                         *rng.choice(lines)))
    holds = {}
    for port in (0, 1):
        windows = []
        tau = 50 + 400 * port
        while tau < 3000:
            length = rng.randrange(100, 600)
            windows.append((tau, length))
            tau += length + rng.randrange(50, 300)
        holds[port] = windows
    bench = SafeBench(dut, example_table())
    bench.token_holds = holds
    await bench.start()
    await bench.step(START_AT)
    await play(bench, sorted(requests), extra=40)
    assert bench.slot_errors == 0
    assert bench.foreign >= 10, f"only {bench.foreign} heads went in another port's slots"
    assert len(bench.served) >= 160


async def run_free(bench, cycles, until=None):
    """Cycles without slot expectations, as under normal scheduling; the queue model still checks every
    command. Returns the cycles run once until() holds, or None."""
    for n in range(cycles):
        bench.drive()
        bench.sample()
        bench.row_exp.clear()
        bench.col_exp.clear()
        bench.errors = [e for e in bench.errors if "expected" not in e]
        assert not bench.errors, "\n".join(bench.errors[:10])
        await FallingEdge(bench.dut.clk)
        if until is not None and until():
            return n + 1
    return None


async def leave_rows_open(bench, requests):
    """Serve requests (port, write, bg, bank, row) with the mode off and the open page policy."""
    for port, write, bg, bank, row in requests:
        assert bench.model.insert(write, 0, bg, bank, row, bank, port=port) is not None
    assert await run_free(bench, 3000, lambda: not bench.model.entries()) is not None, "requests not served"
    assert bench.model.open, "no row left open"


def owners_requests(rng, count):
    return [(rng.choice([0, 1]), rng.random() < 0.5, rng.randrange(8), rng.randrange(4), rng.randrange(1 << 12))
            for _ in range(count)]


@cocotb.test()
async def entry_closes_open_rows(dut):
    """Entry closes every row that the drain left open and stays busy until it has, and the first slots
    then find their banks closed."""
    bench = SafeBench(dut, example_table(), page_policy=0)
    bench.start_at = 1 << 30
    await bench.start(state=SAFE_OFF)
    rng = random.Random(17)
    await leave_rows_open(bench, owners_requests(rng, 16))
    dut.safe_state.value = SAFE_ENTERING

    def closed():
        if bench.model.open:
            assert bench.read("safe_busy"), f"not busy with rows open: {sorted(bench.model.open)}"
        return not bench.model.open and not bench.read("safe_busy")

    assert await run_free(bench, 200, closed) is not None, f"rows still open: {sorted(bench.model.open)}"
    await run_free(bench, 20)

    # The mode turns on and the owners go back to the same banks
    bench.start_at = bench.model.cycle + 1
    dut.safe_state.value = SAFE_ON
    requests = [(0, port, write, False, bg, bank, row + 1, bank) for port, write, bg, bank, row in
                owners_requests(random.Random(17), 16)]
    await bench.step(START_AT)
    await play(bench, requests, extra=40)
    assert bench.slot_errors == 0, f"{bench.slot_errors} configuration errors"
    assert len(bench.served) >= 16


@cocotb.test()
async def act_to_open_bank_not_driven(dut):
    """A slot whose request is to a bank left open drives no ACT and sets the configuration error, and the
    request stays queued."""
    bench = SafeBench(dut, example_table(), page_policy=0)
    bench.start_at = 1 << 30
    await bench.start(state=SAFE_OFF)
    await leave_rows_open(bench, [(0, False, 0, 1, 5)])
    bench.start_at = bench.model.cycle + 1
    dut.safe_state.value = SAFE_ON
    await bench.step(START_AT)
    stuck = bench.model.insert(False, 0, 0, 1, 9, 3, port=0)
    bench.model.insert(False, 0, 1, 2, 9, 3, port=0)
    await bench.step(300)
    assert bench.open_bank_slots > 0
    assert bench.slot_errors == bench.open_bank_slots, \
        f"{bench.slot_errors} configuration errors, {bench.open_bank_slots} slots to an open bank"
    assert [e.uid for e in bench.model.entries()] == [stuck.uid], "the request to the open bank was served"


@cocotb.test()
async def alert_block_lifting_before_act(dut):
    """Alerts of 2 to 40 cycles end one cycle before a slot's ACT, which they stop without a configuration
    error, and at every other offset to the slots."""
    bench = SafeBench(dut, example_table())
    rng = random.Random(19)
    starts = sorted(bench.slots.starts(2400))
    for n in range(20):
        t, _ = starts[40 + 22 * n]
        end = t - 1 + (n % 6 if n >= 8 else 0)
        length = rng.randrange(2, 41)
        bench.blocks.append((end - length + 1, length))
    await bench.start()
    await bench.step(START_AT)
    await play(bench, stimulus(rng, [0, 1], 160, 2400), extra=40)
    assert bench.dropped >= 10, f"only {bench.dropped} slot ACTs stopped by an alert"
    assert bench.slot_errors == 0, f"{bench.slot_errors} configuration errors from slots an alert stopped"


def no_writes_for_port_1():
    """The example table with port 1's write slots left idle, so a write of port 1 has no slot."""
    slots = [Slot(owner=j // 8, dir=READ, bg=j % 8) for j in range(16)]
    slots += [Slot(owner=0, dir=WRITE, bg=j) for j in range(8)] + [Slot(dir=IDLE) for _ in range(9)]
    return slots


async def leave(bench, until=lambda: True):
    """Clear the mode as the sequencer does: off from the cycle after one in which the engine is idle
    and until() holds."""
    bench.dut.safe_state.value = SAFE_LEAVING
    await bench.step()
    for _ in range(5000):
        ready = not bench.read("safe_busy") and until()
        await bench.step()
        if ready:
            break
    else:
        raise AssertionError("slot engine still busy 5000 cycles into leaving")
    bench.dut.safe_state.value = SAFE_OFF
    bench.start_at = 1 << 30


@cocotb.test()
async def leaving_hands_over_unserved_requests(dut):
    """Leaving keeps the slots going while they take requests, and then reports idle with only the
    writes that no slot of their port takes still queued. Normal scheduling serves those after off."""
    bench = SafeBench(dut, no_writes_for_port_1())
    await bench.start()
    await bench.step(START_AT)
    rng = random.Random(29)
    unserved = [bench.model.insert(True, 0, bg, 1, 0x40 + bg, 2, port=1) for bg in (1, 6)]
    for port, write, bg, bank, row in owners_requests(rng, 24):
        if port == 0 or not write:
            bench.model.insert(write, 0, bg, bank, row, bank, port=port)
    await bench.step(60)
    await leave(bench)
    left = sorted(e.uid for e in bench.model.entries())
    assert left == sorted(e.uid for e in unserved), \
        f"idle with {[e.name() for e in bench.model.entries()]} queued"
    assert await run_free(bench, 3000, lambda: not bench.model.entries()) is not None, \
        f"left after off: {[e.name() for e in bench.model.entries()]}"
    assert bench.slot_errors == 0


@cocotb.test()
async def off_drops_a_launched_slot(dut):
    """Both owners lose their ACT tokens while leaving, so a frame goes by without a pick and the engine
    reports idle with their requests queued. Off then falls on a slot's launch, four cycles ahead of its
    ACT, as the tokens return. No slot command follows, and normal scheduling serves the requests."""
    for offset in range(4):
        bench = SafeBench(dut, example_table())
        await bench.start()
        await bench.step(START_AT)
        rng = random.Random(23 + offset)
        for port, write, bg, bank, row in owners_requests(rng, 24):
            bench.model.insert(write, 0, bg, bank, row, bank, port=port)
        await bench.step(100 + offset)
        held = bench.tau
        bench.token_holds = {0: [(held, 1 << 20)], 1: [(held, 1 << 20)]}

        def launching():
            index = bench.starts.get(bench.tau + 4)
            entry = bench.table[index] if index is not None else None
            if entry is None or entry.dir == IDLE:
                return False
            if not any(e.port == entry.owner and e.bg == entry.bg for e in bench.model.entries()):
                return False
            # The tokens come back with the slot's candidates
            bench.token_holds = {0: [(held, bench.tau + 1 - held)], 1: [(held, bench.tau + 1 - held)]}
            return True

        await leave(bench, launching)
        assert bench.model.entries(), "nothing left for normal scheduling"
        assert await run_free(bench, 3000, lambda: not bench.model.entries()) is not None, \
            f"left after off: {[e.name() for e in bench.model.entries()]}"
        assert bench.slot_errors == 0


# Entry over a rank in power-down

MAINT_FIELDS = [("valid", 1), ("slot", 2), ("row_cmd", 4), ("col_cmd", 2), ("rank", 1), ("bg", 3), ("bank", 2),
                ("mr_addr", 8), ("mr_data", 8)]
REFAB, PDE, PDX = 3, 7, 8


def row_request(cmd, rank):
    """A maintenance row request, packed as vt_maint_req_t."""
    fields = dict(valid=1, row_cmd=cmd, rank=rank)
    value = 0
    for name, width in MAINT_FIELDS:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def driven(bench, kind, rank, since):
    return [cycle for cycle, name, r, *_ in bench.model.row_log if name == kind and r == rank and cycle >= since]


async def claim_refresh(bench, rank, cycles):
    """The refresh owner claims the rank for a REFab and lets go once it is driven; returns the cycles taken."""
    dut = bench.dut
    claimed = bench.model.cycle
    dut.ref_req.value = row_request(REFAB, rank)
    dut.ref_block_act.value = 1 << rank
    dut.ref_close.value = 1 << rank
    dut.ref_urgent.value = 1
    taken = await run_free(bench, cycles, lambda: driven(bench, "REFAB", rank, claimed))
    dut.ref_req.value = 0
    dut.ref_block_act.value = 0
    dut.ref_close.value = 0
    dut.ref_urgent.value = 0
    return taken


@cocotb.test()
async def entry_wakes_rank_in_power_down(dut):
    """Rows left open on rank 0 (and on rank 1 where there is one), and rank 0 then put in power-down.
    Entry has the power owner ask for PDX, as vt_pwr does once the mode leaves off. The PDX and every
    close reach the slots, first with the close alone and then with a refresh claim at the wake."""
    bench = SafeBench(dut, example_table(), page_policy=0)
    bench.start_at = 1 << 30
    await bench.start(state=SAFE_OFF)
    rng = random.Random(37)
    for claim in (False, True):
        requests = owners_requests(rng, 12)
        for port, write, bg, bank, row in requests[:6] if RANKS > 1 else ():
            assert bench.model.insert(write, 1, bg, bank, row, bank, port=port) is not None
        await leave_rows_open(bench, requests)

        # Power-down with the rows open
        asked = bench.model.cycle
        dut.pwr_req.value = row_request(PDE, 0)
        slept = await run_free(bench, 100, lambda: driven(bench, "PDE", 0, asked))
        assert slept is not None, "no PDE"
        dut.pwr_req.value = 0
        dut.pwr_block_act.value = 1
        assert any(key[0] == 0 for key in bench.model.open), "rank 0 asleep with no row open"

        # Entry: power-down is off, so the power owner wants the rank awake
        entered = bench.model.cycle
        dut.safe_state.value = SAFE_ENTERING
        dut.pwr_req.value = row_request(PDX, 0)
        woke = await run_free(bench, 100, lambda: driven(bench, "PDX", 0, entered))
        dut.pwr_req.value = 0
        dut.pwr_block_act.value = 0
        assert woke is not None, f"no PDX in 100 cycles of entry, rows open {sorted(bench.model.open)}"
        refreshed = None
        if claim:
            refreshed = await claim_refresh(bench, 0, 200)
            assert refreshed is not None, f"no REFab in 200 cycles of the claim, rows open {sorted(bench.model.open)}"

        def closed():
            return not bench.model.open and not bench.read("safe_busy")

        assert await run_free(bench, 300, closed) is not None, f"rows still open: {sorted(bench.model.open)}"
        dut._log.info("claim %s: PDX %d cycles into entry, REFab %s cycles later, every row closed after %d",
                      claim, woke, refreshed, bench.model.cycle - entered)
        dut.safe_state.value = SAFE_OFF
        await run_free(bench, 20)


@cocotb.test()
async def entry_close_yields_to_refresh(dut):
    """Rows left open on rank 0, and entry closing them when the refresh owner claims a rank for a REFab:
    rank 1 where there is one, whose banks are closed, and rank 0 otherwise. The REFab goes ahead of the
    closes, and the claimed rank is closed by the owner's PREab alone."""
    bench = SafeBench(dut, example_table(), page_policy=0)
    bench.start_at = 1 << 30
    await bench.start(state=SAFE_OFF)
    rng = random.Random(41)
    await leave_rows_open(bench, owners_requests(rng, 16))
    rank = RANKS - 1
    dut.safe_state.value = SAFE_ENTERING
    await run_free(bench, 3)

    claimed = bench.model.cycle
    open_before = len(bench.model.open)
    refreshed = await claim_refresh(bench, rank, 200)
    assert refreshed is not None, f"no REFab in 200 cycles of the claim, rows open {sorted(bench.model.open)}"
    at = claimed + refreshed - 1
    # PREs picked before the claim was seen may still be driven
    closes = [(cycle, r, bg, bank) for cycle, name, r, bg, bank, _ in bench.model.row_log
              if name == "PRE" and claimed + 3 <= cycle < at]
    dut._log.info("REFab of rank %d %d cycles after the claim, %d of %d rows still open, PREs in between %s",
                  rank, refreshed, len(bench.model.open), open_before, closes)
    assert not closes, f"entry PREs {closes} driven ahead of the REFab"
    assert await run_free(bench, 300, lambda: not bench.model.open and not bench.read("safe_busy")) is not None, \
        f"rows still open: {sorted(bench.model.open)}"
