"""vt_tcheck against the reference timing model: random command streams on every rank."""

import os
import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from timing_model import (BANK_GROUPS, BANKS_PER_GROUP, BANKS_PER_RANK, COL_CODES, PHASES, RANK_CMDS,
                          RESET_TIMING, ROW_CODES, TIMING_FIELDS, Cmd, TimingModel, pack_timing, pair_legal)

LOOK_W = 6
# Two-cycle look-ahead of the scheduler's first stage, in tCK
AHEAD2 = 3 * PHASES - 1

# Every rule the table names, as the model labels it; each must bind at least once
ALL_RULES = {
    "tRCD", "tRP", "tRP_PREAB", "tRP_RANK", "tRP_REFSB", "tRAS", "tRAS_PREAB", "tRC", "tRTP", "tWRP",
    "tRRD_S", "tRRD_L", "tFAW", "tCCD_S_RD", "tCCD_L_RD", "tCCD_S_WR", "tCCD_L_WR", "tWTR_S", "tWTR_L",
    "tRTW", "tRANK", "tRFC", "tRFCSB_ACT", "tRFCSB_REF", "tRFM", "tXP", "tXS", "tMRW", "tMRD", "tPD",
    "tCSR", "CA",
}


BANK_KINDS = (("ACT", "act_rem"), ("PRE", "pre_rem"), ("RD", "rd_rem"), ("WR", "wr_rem"))
OUTPUTS = ("act_rem", "pre_rem", "rd_rem", "wr_rem", "rank_rem", "faw_rem", "act_ok", "act_phase", "rd_ok",
           "rd_phase", "rank_ok", "rank_phase", "busy0", "act_soon", "pre_soon", "rd_soon", "wr_soon", "rank_soon")


def fields(value, count, width):
    mask = (1 << width) - 1
    return [(value >> (index * width)) & mask for index in range(count)]


def bank_cmd(kind, rank, index):
    return Cmd(kind, rank, index // BANKS_PER_GROUP % BANK_GROUPS, index % BANKS_PER_GROUP)


def rank_cmd(name, rank):
    if name.startswith("REFSB"):
        return Cmd("REFSB", rank, 0, int(name[-1]))
    return Cmd(name, rank)


class Bench:
    def __init__(self, dut, ranks, timing, seed):
        self.dut = dut
        self.ranks = ranks
        self.banks = ranks * BANKS_PER_RANK
        self.model = TimingModel(ranks, timing)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.bound = {}
        self.checked = 0
        self.timing = timing
        self.focus = False
        self.handles = {name: getattr(dut, name) for name in OUTPUTS}

        # Commands whose look-ahead is checked, made once and shared by every cycle's ready list
        self.bank_targets = [[bank_cmd(kind, index // BANKS_PER_RANK, index % BANKS_PER_RANK)
                              for kind, _ in BANK_KINDS] for index in range(self.banks)]
        self.rank_targets = [[rank_cmd(name, rank) for name in RANK_CMDS] for rank in range(ranks)]

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2500, unit="ps").start())
        self.idle()
        self.dut.timing.value = pack_timing(self.timing)
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def idle(self):
        for name in ("row_valid", "row_cmd", "row_rank", "row_bg", "row_bank", "row_phase",
                     "col_valid", "col_cmd", "col_rank", "col_bg", "col_bank", "col_phase"):
            getattr(self.dut, name).value = 0

    def read(self, name):
        # The bit string skips building a LogicArray per output and cycle. An X or Z bit still raises.
        return int(self.handles[name]._handle.get_signal_val_binstr(), 2)

    def check_outputs(self):
        """Compare every look-ahead the checker reports with the model, for this cycle."""
        model, cycle = self.model, self.cycle
        got = {name: self.read(name) for name in OUTPUTS}
        expect_busy0 = 1 if model.busy0_cycle == cycle else 0
        assert got["busy0"] == expect_busy0, f"cycle {cycle}: busy0 {got['busy0']} expected {expect_busy0}"

        # Per-bank outputs
        banks = self.banks
        rems = {name: fields(got[name], banks, LOOK_W) for _, name in BANK_KINDS}
        soons = {kind: fields(got[kind.lower() + "_soon"], banks, 1) for kind, _ in BANK_KINDS}
        oks = {name: fields(got[name], banks, 1) for name in ("act_ok", "rd_ok")}
        phases = {name: fields(got[name], banks, 3) for name in ("act_phase", "rd_phase")}
        ready = {"row": [], "col": []}
        for index, cmds in enumerate(self.bank_targets):
            rank = index // BANKS_PER_RANK
            for cmd, (kind, name) in zip(cmds, BANK_KINDS):
                expect = model.remaining(cmd, cycle)
                value = rems[name][index]
                assert value == expect, (
                    f"cycle {cycle}: {kind} rank {rank} bank {index % BANKS_PER_RANK} remaining {value} "
                    f"expected {expect}")
                soon = soons[kind][index]
                assert soon == (expect <= AHEAD2), (
                    f"cycle {cycle}: {kind} rank {rank} bank {index % BANKS_PER_RANK} look-ahead {soon}, "
                    f"remaining {expect}")
                if expect < PHASES:
                    ready["col" if kind in ("RD", "WR") else "row"].append((cmd, expect))
            for okname, phname, remname in (("act_ok", "act_phase", "act_rem"), ("rd_ok", "rd_phase", "rd_rem")):
                rem = rems[remname][index]
                assert oks[okname][index] == (rem < PHASES)
                if rem < PHASES:
                    assert phases[phname][index] == rem

        # Rank-level outputs and the four-ACT window
        flats = self.ranks * len(RANK_CMDS)
        rank_rems = fields(got["rank_rem"], flats, LOOK_W)
        rank_soons = fields(got["rank_soon"], flats, 1)
        rank_oks = fields(got["rank_ok"], flats, 1)
        rank_phases = fields(got["rank_phase"], flats, 3)
        faw_rems = fields(got["faw_rem"], self.ranks * 4, LOOK_W)
        for rank, cmds in enumerate(self.rank_targets):
            for pos, (name, cmd) in enumerate(zip(RANK_CMDS, cmds)):
                expect = model.remaining(cmd, cycle)
                flat = rank * len(RANK_CMDS) + pos
                value = rank_rems[flat]
                assert value == expect, f"cycle {cycle}: {name} rank {rank} remaining {value} expected {expect}"
                soon = rank_soons[flat]
                assert soon == (expect <= AHEAD2), f"cycle {cycle}: {name} rank {rank} look-ahead {soon}, remaining {expect}"
                assert rank_oks[flat] == (expect < PHASES)
                if expect < PHASES:
                    assert rank_phases[flat] == expect
                    ready["col" if name == "MRR" else "row"].append((cmd, expect))
            for j in range(4):
                value = faw_rems[rank * 4 + j]
                expect = model.faw_remaining(rank, j, cycle)
                assert value == expect, f"cycle {cycle}: faw rank {rank} slot {j} {value} expected {expect}"
        self.checked += 1
        return ready

    def choose(self, ready, weights):
        if self.focus:
            # A few banks only, so that same-bank and four-ACT rules bind
            ready = [(c, r) for c, r in ready if c.kind not in ("ACT", "PRE") or (c.bank == 0 and c.bg < 3)]
        if not ready:
            return None
        by_kind = {}
        for cmd, rem in ready:
            by_kind.setdefault(cmd.kind, []).append((cmd, rem))
        kinds = [k for k in by_kind]
        kind = self.rng.choices(kinds, [weights.get(k, 1) for k in kinds])[0]
        options = by_kind[kind]
        # Prefer commands that have just become legal, to land on rule boundaries
        fresh = [o for o in options if o[1] > 0]
        cmd, rem = self.rng.choice(fresh if fresh and self.rng.random() < 0.7 else options)
        phase = rem if self.rng.random() < 0.75 else self.rng.randint(rem, PHASES - 1)
        return replace(cmd, time=PHASES * self.cycle + phase)

    def record(self, cmd):
        time, names = self.model.earliest(cmd, self.cycle)
        if time == cmd.time:
            for name in names:
                self.bound[name] = self.bound.get(name, 0) + 1

    def drive(self, row, col):
        self.idle()
        if row is not None:
            self.dut.row_valid.value = 1
            self.dut.row_cmd.value = ROW_CODES[row.kind]
            self.dut.row_rank.value = row.rank
            self.dut.row_bg.value = row.bg
            self.dut.row_bank.value = row.bank
            self.dut.row_phase.value = row.time % PHASES
        if col is not None:
            self.dut.col_valid.value = 1
            self.dut.col_cmd.value = COL_CODES[col.kind]
            self.dut.col_rank.value = col.rank
            self.dut.col_bg.value = col.bg
            self.dut.col_bank.value = col.bank
            self.dut.col_phase.value = col.time % PHASES

    def drive_one(self, cmd):
        if cmd.kind in COL_CODES:
            self.drive(None, cmd)
        else:
            self.drive(cmd, None)

    async def run(self, cycles, row_weights, col_rate=0.6, row_rate=0.6):
        for _ in range(cycles):
            ready = self.check_outputs()
            row = self.choose(ready["row"], row_weights) if self.rng.random() < row_rate else None
            col = self.choose(ready["col"], {"RD": 4, "WR": 4, "MRR": 1}) if self.rng.random() < col_rate else None
            if row is not None and col is not None and not pair_legal(row, col):
                # Keep the stream legal: move the column command after the row command, or drop it
                row_end = row.time % PHASES + (2 if row.kind in ("ACT", "MRW") else 1)
                start = max(col.time % PHASES, row_end)
                col.time = PHASES * self.cycle + start
                if start >= PHASES or not pair_legal(row, col):
                    col = None
            for cmd in (row, col):
                if cmd is not None:
                    self.record(cmd)
            for cmd in (row, col):
                if cmd is not None:
                    self.model.issue(cmd)
            self.drive(row, col)
            await FallingEdge(self.dut.clk)
            pair = int(self.dut.pair_ok.value)
            assert pair == 1, f"cycle {self.cycle}: pair_ok low for a legal pair"
            self.model.end_cycle(self.cycle)
            self.cycle += 1


def random_timing(rng):
    timing = {name: rng.randint(1, 40) for name in TIMING_FIELDS}
    timing.update(t_refi_cyc=0, t_refisb_cyc=0)
    return timing


# Rules that set a command's earliest time, over every test of the run
COVERAGE = {}


def merge(bound):
    for name, count in bound.items():
        COVERAGE[name] = COVERAGE.get(name, 0) + count


ROW_WEIGHTS = {"ACT": 6, "PRE": 5, "PREAB": 1, "REFAB": 1, "REFSB": 1, "RFMAB": 1, "MRW": 1, "PDE": 1,
               "PDX": 3, "SRE": 1, "SRX": 3}


@cocotb.test()
async def random_streams(dut):
    """Random legal streams on small random timing sets; every output compared every cycle."""
    ranks = int(os.environ.get("VT_RANKS", "2"))
    seed = int(os.environ.get("VT_SEED", "7"))
    rng = random.Random(seed)
    for run in range(4):
        timing = random_timing(rng)
        if run % 2 == 1:
            # Row cycle longer than tRAS + tRP and a window longer than four tRRD_S
            timing["t_rc"] = timing["t_ras"] + timing["t_rp"] + rng.randint(1, 8)
            timing["t_faw"] = 4 * max(timing["t_rrd_s"], timing["t_rrd_l"]) + rng.randint(1, 8)
        bench = Bench(dut, ranks, timing, seed * 100 + run)
        bench.focus = run % 2 == 1
        await bench.start()
        weights = dict(ROW_WEIGHTS, ACT=20, PRE=20) if bench.focus else ROW_WEIGHTS
        await bench.run(2500, weights, row_rate=0.9 if bench.focus else 0.6)
        merge(bench.bound)
        dut._log.info("timing set %d: %d cycles checked", run, bench.checked)


@cocotb.test()
async def reset_values(dut):
    """The specification's reset timing values, row-heavy stream."""
    ranks = int(os.environ.get("VT_RANKS", "2"))
    bench = Bench(dut, ranks, RESET_TIMING, 11)
    await bench.start()
    await bench.run(1500, ROW_WEIGHTS, col_rate=0.8)
    merge(bench.bound)


async def four_act_window(bench):
    """ACTs to four bank groups as fast as allowed, then a fifth that waits for tFAW."""
    timing = bench.model.t
    assert timing["t_faw"] > 4 * timing["t_rrd_s"]
    for bg in range(5):
        while True:
            cmd = Cmd("ACT", 0, bg, 0)
            remaining = bench.model.remaining(cmd, bench.cycle)
            bench.check_outputs()
            if remaining < PHASES:
                break
            bench.drive(None, None)
            await FallingEdge(bench.dut.clk)
            bench.model.end_cycle(bench.cycle)
            bench.cycle += 1
        cmd.time = PHASES * bench.cycle + remaining
        bench.record(cmd)
        bench.model.issue(Cmd("ACT", 0, bg, 0, cmd.time))
        bench.drive(cmd, None)
        await FallingEdge(bench.dut.clk)
        bench.model.end_cycle(bench.cycle)
        bench.cycle += 1


@cocotb.test()
async def boundary_sweep(dut):
    """Each two-command rule alone: one tCK early refused, exactly on time allowed, from every phase."""
    ranks = int(os.environ.get("VT_RANKS", "2"))
    rng = random.Random(3)
    timing = {name: rng.randint(9, 30) for name in TIMING_FIELDS}
    timing["t_faw"] = 4 * timing["t_rrd_s"] + 5
    bench = Bench(dut, ranks, timing, 5)
    await bench.start()
    await four_act_window(bench)
    other = 1 if ranks > 1 else 0
    pairs = [
        (Cmd("ACT", 0, 1, 2), Cmd("RD", 0, 1, 2)),
        (Cmd("ACT", 0, 1, 2), Cmd("ACT", 0, 1, 3)),
        (Cmd("ACT", 0, 1, 2), Cmd("ACT", 0, 1, 2)),
        (Cmd("ACT", 0, 1, 2), Cmd("ACT", 0, 2, 3)),
        (Cmd("PRE", 0, 3, 1), Cmd("ACT", 0, 3, 1)),
        (Cmd("RD", 0, 4, 0), Cmd("RD", 0, 4, 1)),
        (Cmd("RD", 0, 4, 0), Cmd("RD", 0, 5, 1)),
        (Cmd("WR", 0, 4, 0), Cmd("WR", 0, 4, 1)),
        (Cmd("WR", 0, 4, 0), Cmd("RD", 0, 6, 1)),
        (Cmd("RD", 0, 4, 0), Cmd("WR", other, 6, 1)),
        (Cmd("WR", 0, 2, 0), Cmd("PRE", 0, 2, 0)),
        (Cmd("RD", 0, 2, 0), Cmd("PRE", 0, 2, 0)),
        (Cmd("REFAB", 0), Cmd("ACT", 0, 0, 0)),
        (Cmd("MRW", 0), Cmd("MRR", 0)),
        (Cmd("PDE", 0), Cmd("PDX", 0)),
        (Cmd("SRE", 0), Cmd("SRX", 0)),
    ]
    for first, second in pairs:
        for phase in range(PHASES):
            # Let every earlier rule expire
            for _ in range(8):
                bench.check_outputs()
                bench.drive(None, None)
                await FallingEdge(dut.clk)
                bench.model.end_cycle(bench.cycle)
                bench.cycle += 1
            bench.check_outputs()
            first.time = PHASES * bench.cycle + phase
            bench.model.issue(Cmd(first.kind, first.rank, first.bg, first.bank, first.time))
            bench.drive_one(first)
            await FallingEdge(dut.clk)
            bench.model.end_cycle(bench.cycle)
            bench.cycle += 1
            target, _ = bench.model.earliest(second, bench.cycle)
            while True:
                bench.check_outputs()
                remaining = bench.model.remaining(second, bench.cycle)
                if remaining < PHASES:
                    assert PHASES * bench.cycle + remaining == target
                    break
                bench.drive(None, None)
                await FallingEdge(dut.clk)
                bench.model.end_cycle(bench.cycle)
                bench.cycle += 1
            second.time = target
            bench.record(second)
            bench.model.issue(Cmd(second.kind, second.rank, second.bg, second.bank, second.time))
            bench.drive_one(second)
            await FallingEdge(dut.clk)
            bench.model.end_cycle(bench.cycle)
            bench.cycle += 1


@cocotb.test()
async def pair_rules(dut):
    """pair_ok against the same-cycle rules, for a pair that breaks each rule and for legal ones.
    Each pair is driven just after a falling edge and withdrawn before the rising edge, so
    nothing is issued and the bound checker, which samples at the rising edge, sees no pair."""
    ranks = int(os.environ.get("VT_RANKS", "2"))
    bench = Bench(dut, ranks, RESET_TIMING, 13)
    await bench.start()
    pairs = [
        (Cmd("ACT", 0, 1, 2, time=3), Cmd("RD", 0, 0, 0, time=4)),
        (Cmd("MRW", 0, time=6), Cmd("WR", ranks - 1, 2, 1, time=0)),
        (Cmd("REFAB", 0, time=0), Cmd("RD", 0, 2, 1, time=4)),
        (Cmd("PDX", 0, time=0), Cmd("MRR", 0, time=2)),
        (Cmd("PRE", 0, 1, 2, time=0), Cmd("WR", 0, 1, 2, time=4)),
        (Cmd("PRE", 0, 1, 2, time=0), Cmd("WR", 0, 1, 3, time=4)),
        (Cmd("ACT", 0, 1, 2, time=0), Cmd("RD", 0, 1, 2, time=2)),
        (Cmd("REFAB", ranks - 1, time=0), Cmd("RD", 0, 2, 1, time=4)),
    ]
    for row, col in pairs:
        bench.drive(row, col)
        await Timer(500, unit="ps")
        expected = pair_legal(row, col)
        assert int(dut.pair_ok.value) == int(expected), f"{row} with {col}: legal is {expected}"
        bench.idle()
        await FallingEdge(dut.clk)


@cocotb.test()
async def rule_coverage(dut):
    """Every rule of the table set some command's time exactly at its boundary."""
    ranks = int(os.environ.get("VT_RANKS", "2"))
    missing = sorted(ALL_RULES - set(COVERAGE))
    if ranks == 1:
        missing = [m for m in missing if m != "tRANK"]
    dut._log.info("rules reached at their boundary: %s", dict(sorted(COVERAGE.items())))
    assert not missing, f"rules never reached at their boundary: {missing}"
