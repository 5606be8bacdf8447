"""vt_txq unit tests of inserts that coincide with a row command or with the tail leaving its chain."""

import os
from collections import Counter

import cocotb

from txq_bench import (BANKS_PER_RANK, LINE_ADDR_W, ROW_CODES, TxqBench, field, line_bank, line_row,
                       make_line)
from txq_model import CLEAN, CORRECTED, FULL, PARTIAL, READ, SCRUB, UNCORRECTABLE

SEED = int(os.environ.get("VT_SEED", "7"))
LOW_HALF = (1 << 32) - 1

LINE = make_line(rank=0, bg=3, bank=1, row=0x55, col=9)
NEIGHBOUR = make_line(rank=0, bg=3, bank=1, row=0x55, col=10)
BANK = line_bank(LINE)
ROW = line_row(LINE)
OTHER_ROW = 0x1234
SAME_RANK_BANK = line_bank(make_line(rank=0, bg=5, bank=2))
OTHER_RANK_BANK = line_bank(make_line(rank=1, bg=3, bank=1))

CODE_NAMES = {code: name for name, code in ROW_CODES.items()}


def row_targets(edge, line):
    """True when the row command sampled at the edge addresses the bank or rank of `line`."""
    rank = edge["row_rank"]
    bank = rank * BANKS_PER_RANK | edge["row_bg"] << 2 | edge["row_bank"]
    name = CODE_NAMES[edge["row_cmd"]]
    if name in ("ACT", "PRE"):
        return bank == line_bank(line)
    if name == "REFSB":
        return rank == line_bank(line) // BANKS_PER_RANK and edge["row_bank"] == line_bank(line) & 3
    return rank == line_bank(line) // BANKS_PER_RANK


async def close_everything(bench):
    for rank in range(bench.num_ranks):
        if any(bench.bank_open[rank * BANKS_PER_RANK:(rank + 1) * BANKS_PER_RANK]):
            await bench.step(row=("PREAB", rank))


async def open_bank(bench, bank, row):
    await bench.step(row=("ACT", bank, row))


async def drain(bench, acts, limit=200):
    """Finish every queued access, trusting the DUT's row-hit bits as a scheduler does.

    A miss gets a PRE when its bank is open and an ACT when it is closed, and
    every ACT is counted per bank, so a wrong miss on an open row shows up as
    an extra ACT. Every RD and WR must find its row open in the bank model.
    """
    for _ in range(limit):
        if not bench.outstanding():
            return
        queued = sorted(bench.entries.values(), key=lambda e: e.op.seq)
        ready = [e for e in queued if bench.eligible(e, set())]
        if ready:
            e = ready[0]
            bank = line_bank(e.op.line)
            bench.check(bench.bank_open[bank] and bench.bank_row[bank] == line_row(e.op.line),
                        f"{e.op} issues to a bank without its row open")
            await bench.step(col=e.op)
            continue
        row = None
        for e in queued:
            if e.blocked or e.hit:
                continue
            bank = line_bank(e.op.line)
            if not bench.bank_open[bank]:
                row = ("ACT", bank, line_row(e.op.line))
                acts[bank] += 1
            elif not any(line_bank(o.op.line) == bank and o.hit for o in queued):
                row = ("PRE", bank)
            if row is not None:
                break
        await bench.step(row=row)
    bench.check(not bench.outstanding(), f"unfinished: {bench.outstanding()}")


# Same-cycle row commands: (case, banks opened before as (bank, row), row
# command, whether it addresses the line's bank or rank, row hit after). Every
# command is legal for the banks it finds open.
ROW_CASES = [
    ("ACT of the row", [], ("ACT", BANK, ROW), True, True),
    ("ACT of another row", [], ("ACT", BANK, OTHER_ROW), True, False),
    ("ACT of the same row number in another bank", [], ("ACT", SAME_RANK_BANK, ROW), False, False),
    ("ACT of another bank", [(BANK, ROW)], ("ACT", SAME_RANK_BANK, ROW), False, True),
    ("PRE of the bank", [(BANK, ROW)], ("PRE", BANK), True, False),
    ("PRE of the bank with another row", [(BANK, OTHER_ROW)], ("PRE", BANK), True, False),
    ("PRE of another bank", [(BANK, ROW), (SAME_RANK_BANK, OTHER_ROW)], ("PRE", SAME_RANK_BANK),
     False, True),
    ("PREab of the rank", [(BANK, ROW), (SAME_RANK_BANK, OTHER_ROW)], ("PREAB", 0), True, False),
    ("PREab of the other rank", [(BANK, ROW), (OTHER_RANK_BANK, OTHER_ROW)], ("PREAB", 1), False,
     True),
    ("REFab of the rank", [], ("REFAB", 0), True, False),
    ("REFab of the other rank", [(BANK, ROW)], ("REFAB", 1), False, True),
    ("REFsb of the bank's index", [(SAME_RANK_BANK, OTHER_ROW)], ("REFSB", 0, BANK & 3), True, False),
    ("REFsb of another index", [(BANK, ROW)], ("REFSB", 0, SAME_RANK_BANK & 3), False, True),
    ("RFMab of the rank", [], ("RFMAB", 0), True, False),
    ("RFMab of the other rank", [(BANK, ROW)], ("RFMAB", 1), False, True),
    ("MRW to the rank", [], ("MRW", 0), True, False),
    ("PDE of the rank", [(BANK, ROW), (SAME_RANK_BANK, OTHER_ROW)], ("PDE", 0), True, True),
    ("PDX of the rank", [(BANK, ROW)], ("PDX", 0), True, True),
    ("SRE of the rank", [], ("SRE", 0), True, False),
    ("SRX of the rank", [], ("SRX", 0), True, False),
]

EXIT_COMMAND = {"PDE": "PDX", "SRE": "SRX"}
ENTRY_COMMAND = {"PDX": "PDE", "SRX": "SRE"}


@cocotb.test()
async def txq_insert_same_cycle_pre_act(dut):
    """An insert sees its bank as the row command of its own cycle leaves it."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    covered = Counter()

    for name, opened, row, targets, hit in ROW_CASES:
        for kind in (READ, FULL):
            await close_everything(bench)

            # bank state before the insert cycle
            for bank, row_addr in opened:
                await open_bank(bench, bank, row_addr)
            if row[0] in ENTRY_COMMAND:
                await bench.step(row=(ENTRY_COMMAND[row[0]], row[1]))

            # a queued read of the same row follows the command by broadcast
            await bench.step(admit=(READ, NEIGHBOUR, 0))

            # insert and row command in one cycle
            op = await bench.step(admit=(kind, LINE, 1), row=row)
            entry = bench.entry(op)
            bench.check(entry.hit == int(hit),
                        f"{name}: {kind} inserted with row hit {entry.hit}, expected {int(hit)}")
            edge = bench.edge
            if (edge["admit_valid"] and edge["row_valid"] and CODE_NAMES[edge["row_cmd"]] == row[0]
                    and row_targets(edge, LINE) == targets):
                covered[(name, kind)] += 1
            if row[0] in EXIT_COMMAND:
                await bench.step(row=(EXIT_COMMAND[row[0]], row[1]))

            # the access goes with exactly the ACTs the bank needs
            expected = 0 if bench.bank_open[BANK] and bench.bank_row[BANK] == ROW else 1
            acts = Counter()
            await drain(bench, acts)
            bench.check(acts[BANK] == expected,
                        f"{name}: {acts[BANK]} ACTs to the line's bank for the {kind}, expected {expected}")

    await close_everything(bench)
    for name, opened, row, targets, hit in ROW_CASES:
        for kind in (READ, FULL):
            bench.check(covered[(name, kind)] > 0, f"{name}: no {kind} inserted in its cycle")
    dut._log.info("same-cycle inserts: %d over %d cases", sum(covered.values()), len(covered))


def leaving_event(bench, line):
    """What the tail of `line` did at the last clock edge, from the sampled inputs and queue state."""
    edge = bench.edge
    before = bench.before
    if edge["col_valid"]:
        if edge["col_from_wq"]:
            index = edge["col_wq_idx"]
            if field(before["wq_addr"], index, LINE_ADDR_W) == line:
                scrub = before["wq_scrub"] >> index & 1
                if edge["col_rmw_rd"]:
                    return "RMW read of a scrub" if scrub else "RMW read of a partial write"
                return "WR of a scrub" if scrub else "WR"
        elif field(before["rq_addr"], edge["col_rq_idx"], LINE_ADDR_W) == line:
            return "RD"
    if edge["merge_valid"]:
        index = edge["merge_wq_idx"]
        if field(before["wq_addr"], index, LINE_ADDR_W) == line:
            scrub = before["wq_scrub"] >> index & 1
            status = {CLEAN: "clean", CORRECTED: "corrected", UNCORRECTABLE: "uncorrectable"}
            return f"{'scrub' if scrub else 'partial'} read {status[edge['merge_status']]}"
    return None


async def prepare_tail(bench, kind, status):
    """Queue a tail of LINE whose RMW read, if it has one, returns `status`."""
    data = bench.rng.getrandbits(512)
    tail = await bench.step(admit=(kind, LINE, 0, data, LOW_HALF))
    if status is not None:
        bench.status[tail.seq] = status
    return tail


async def until_wr_ready(bench, op):
    while not bench.entry(op).wr_ready:
        await bench.step()


async def until_merge(bench, op):
    while not (bench.returns and bench.returns[0][1] is op and bench.returns[0][0] <= bench.cycle):
        await bench.step()


# (tail kind, ECC outcome of its RMW read, event in the insert cycle, tail leaves its chain)
TAIL_CASES = [
    (READ, None, "RD", True),
    (FULL, None, "WR", True),
    (PARTIAL, CLEAN, "WR", True),
    (PARTIAL, CORRECTED, "WR", True),
    (SCRUB, CORRECTED, "WR of a scrub", True),
    (SCRUB, CLEAN, "scrub read clean", True),
    (SCRUB, UNCORRECTABLE, "scrub read uncorrectable", True),
    (PARTIAL, UNCORRECTABLE, "partial read uncorrectable", True),
    (PARTIAL, CLEAN, "RMW read of a partial write", False),
    (SCRUB, CLEAN, "RMW read of a scrub", False),
    (PARTIAL, CLEAN, "partial read clean", False),
    (PARTIAL, CORRECTED, "partial read corrected", False),
    (SCRUB, CORRECTED, "scrub read corrected", False),
]


@cocotb.test()
async def txq_retire_insert_same_cycle(dut):
    """A tail that issues, retires or is dropped in the insert cycle is not taken as predecessor."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    await open_bank(bench, BANK, ROW)
    covered = Counter()

    for case, (tail_kind, status, event, leaves) in enumerate(TAIL_CASES):
        for kind in (READ, FULL, PARTIAL):
            tail = await prepare_tail(bench, tail_kind, status)
            admit = (kind, LINE, 2, bench.rng.getrandbits(512), LOW_HALF << 32)

            # bring the tail to its event and insert in that cycle
            if event in ("RD", "WR") and tail_kind in (READ, FULL):
                new = await bench.step(col=tail, admit=admit)
            elif event.startswith("RMW read"):
                new = await bench.step(col=tail, admit=admit)
            elif event.startswith("WR"):
                await bench.step(col=tail)
                await until_wr_ready(bench, tail)
                new = await bench.step(col=tail, admit=admit)
            else:
                await bench.step(col=tail)
                await until_merge(bench, tail)
                new = await bench.step(admit=admit)

            seen = leaving_event(bench, LINE)
            bench.check(seen == event, f"{tail} did '{seen}' in the insert cycle, expected '{event}'")
            bench.check(tail.complete == leaves, f"{tail} complete={tail.complete} after '{event}'")
            entry = bench.entry(new)
            bench.check(entry.blocked == int(not leaves),
                        f"{new} inserted as '{event}' of {tail} has blocked={entry.blocked}")
            if bench.edge["admit_valid"]:
                covered[(case, kind)] += 1

            # both accesses finish, the new one with the data the model expects
            await drain(bench, Counter())
            await bench.step()

    for case, (tail_kind, status, event, leaves) in enumerate(TAIL_CASES):
        for kind in (READ, FULL, PARTIAL):
            bench.check(covered[(case, kind)] > 0,
                        f"no {kind} inserted in the cycle of '{event}' of a {tail_kind}")
    dut._log.info("same-cycle inserts: %d over %d cases", sum(covered.values()), len(covered))
