"""vt_txq unit tests: same-line order from several sources, same-cycle events, model counterexamples."""

import os

import cocotb

from txq_bench import TxqBench, line_bank, line_row, make_line
from txq_model import CLEAN, CORRECTED, FULL, PARTIAL, READ, SCRUB, UNCORRECTABLE

SEED = int(os.environ.get("VT_SEED", "7"))
LINE_A = make_line(bg=1, bank=2, row=5, col=3)
LINE_B = make_line(bg=1, bank=2, row=5, col=4)
LINE_C = make_line(bg=1, bank=2, row=9, col=3)
LINE_D = make_line(bg=6, bank=0, row=5, col=3)
LOW_HALF = (1 << 32) - 1
HIGH_HALF = LOW_HALF << 32


async def open_row(bench, line):
    await bench.step(row=("ACT", line_bank(line), line_row(line)))


async def idle(bench, cycles):
    for _ in range(cycles):
        await bench.step()


async def until_merge(bench, op):
    """Step until the RMW read data of `op` is due in the next step."""
    while not (bench.returns and bench.returns[0][1] is op and bench.returns[0][0] <= bench.cycle):
        await bench.step()


async def random_traffic(dut, cycles, wrlat=None):
    """Random reads, full and partial writes and scrubs from three ports and the scrubber on few lines."""
    bench = TxqBench(dut, seed=SEED, wrlat=wrlat)
    await bench.start()
    lines = [LINE_A, LINE_B, LINE_C, LINE_D]
    kinds = [READ] * 4 + [FULL] * 2 + [PARTIAL] * 2 + [SCRUB]
    for cycle in range(cycles):
        admit = None
        if cycle < cycles - 500 and bench.rng.random() < 0.6:
            kind = bench.rng.choice(kinds)
            if bench.room(kind):
                strobe = bench.rng.getrandbits(64) | 1
                strobe &= ~(1 << bench.rng.randrange(1, 64))
                admit = (kind, bench.rng.choice(lines), bench.rng.randrange(3), None, strobe)
                if admit[3] is None:
                    admit = (kind, admit[1], admit[2], bench.rng.getrandbits(512), strobe)
        for ret in bench.returns:
            op = ret[1]
            if op.seq not in bench.status:
                bench.status[op.seq] = bench.rng.choices(
                    [CLEAN, CORRECTED, UNCORRECTABLE], [70, 20, 10])[0]
        await bench.step(admit=admit, row=bench.random_row(), pick=bench.random_pick)
        bench.check_progress(400)
    bench.check(not bench.outstanding(), f"unfinished: {bench.outstanding()}")
    bench.check(not bench.retired, f"retired but not released: {bench.retired}")
    dut._log.info("WRLAT %d: %d accesses, %d column commands", bench.wrlat, len(bench.model.ops),
                  bench.issued)


@cocotb.test()
async def same_line_many_sources(dut):
    """Random traffic from several sources on few lines."""
    await random_traffic(dut, 3000)


@cocotb.test()
async def same_line_shortest_write_latency(dut):
    """Random traffic with WRLAT 3, where the WR line is read out in the cycle after the WR."""
    await random_traffic(dut, 1500, wrlat=3)


@cocotb.test()
async def same_line_longest_write_latency(dut):
    """Random traffic with WRLAT 15, the last tap of the WR delay line."""
    await random_traffic(dut, 1500, wrlat=15)


@cocotb.test()
async def issue_and_insert_same_cycle(dut):
    """The tail issues its RD or WR in the insert cycle: the new entry must not take it as predecessor."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    await open_row(bench, LINE_A)
    first = await bench.step(admit=(READ, LINE_A))
    second = await bench.step(col=first, admit=(READ, LINE_A))
    bench.check(not bench.entry(second).blocked, "read waits on a read that issued in its insert cycle")
    write = await bench.step(admit=(FULL, LINE_A))
    bench.check(bench.entry(write).blocked, "write must wait for the queued read")
    await bench.step(col=second)
    third = await bench.step(col=write, admit=(READ, LINE_A))
    bench.check(not bench.entry(third).blocked, "read waits on a WR that issued in its insert cycle")
    await bench.step(col=third)
    await idle(bench, bench.wrlat + 1)
    bench.check(not bench.outstanding(), "accesses left over")


@cocotb.test()
async def retire_and_insert_same_cycle(dut):
    """A scrub retires, or a partial write is dropped, in the insert cycle of a read of its line."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    await open_row(bench, LINE_A)
    for kind, status in ((SCRUB, CLEAN), (SCRUB, UNCORRECTABLE), (PARTIAL, UNCORRECTABLE)):
        op = await bench.step(admit=(kind, LINE_A, 1, bench.rng.getrandbits(512), LOW_HALF))
        bench.status[op.seq] = status
        await bench.step(col=op)
        await until_merge(bench, op)
        read = await bench.step(admit=(READ, LINE_A, 2))
        bench.check(op.complete, f"{op} did not retire in the merge cycle")
        bench.check(not bench.entry(read).blocked, f"read waits on {op} that left in its insert cycle")
        await bench.step(col=read)
        await idle(bench, 2)
    bench.check(not bench.outstanding(), "accesses left over")


@cocotb.test()
async def row_command_and_insert_same_cycle(dut):
    """Row hit on insert follows the bank's state after this cycle's ACT, PRE or PREab."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    bank = line_bank(LINE_A)

    # ACT in the insert cycle
    read = await bench.step(row=("ACT", bank, line_row(LINE_A)), admit=(READ, LINE_A))
    bench.check(bench.entry(read).hit, "insert missed the ACT of its cycle")
    other = await bench.step(admit=(READ, LINE_C))
    bench.check(not bench.entry(other).hit, "other row marked as hit")

    # PRE in the insert cycle
    late = await bench.step(row=("PRE", bank), admit=(READ, LINE_B))
    bench.check(not bench.entry(late).hit, "insert missed the PRE of its cycle")
    bench.check(not bench.entry(read).hit, "PRE left a row hit set")

    # ACT of another row in the insert cycle, then PREab
    miss = await bench.step(row=("ACT", bank, line_row(LINE_C)), admit=(READ, LINE_A))
    bench.check(not bench.entry(miss).hit and bench.entry(other).hit, "ACT of another row")
    await bench.step(col=other)
    late = await bench.step(row=("PREAB", 0), admit=(READ, LINE_C))
    bench.check(not bench.entry(late).hit, "insert missed the PREab of its cycle")

    # drain
    await open_row(bench, LINE_A)
    await bench.step(col=read)
    await bench.step(col=bench.model.ops[2])
    await bench.step(col=miss)
    await bench.step(row=("PRE", bank))
    await open_row(bench, LINE_C)
    await bench.step(col=late)
    bench.check(not bench.outstanding(), "accesses left over")


def drain_scheduler(bench, fixed, state):
    """Read / write-drain mode with the drain causes of the scheduling rules.

    With `fixed` false a WQ entry that waits on a read still counts, which is
    the rule the line-order model showed to hang.
    """
    def pick(ready):
        wq = [e for e in bench.entries.values() if e.queue == "wq"]
        counted = [e for e in wq if not (fixed and e.waits_read)]
        reads_ready = any(e.queue == "rq" and not e.blocked for e in bench.entries.values())
        cause = (not reads_ready and counted) or any(e.promote or e.aged for e in counted)
        state["drain"] = bool(counted) and (len(counted) >= 3 or bool(cause))
        allowed = [e for e in ready
                   if (e.queue == "wq" and e.flags.get("need_rmw_rd"))
                   or (e.queue == "wq") == state["drain"]]
        if not allowed:
            return None
        return min(allowed, key=lambda e: e.op.seq).op
    return pick


@cocotb.test()
async def drain_waits_on_read(dut):
    """Reads R1 and R2 around write W2 on one line: the drain rule must not hang on W2."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    await open_row(bench, LINE_A)
    first = await bench.step(admit=(READ, LINE_A, 0))
    write = await bench.step(admit=(FULL, LINE_A, 1))
    second = await bench.step(admit=(READ, LINE_A, 2))
    await bench.step()
    w, r1, r2 = bench.entry(write), bench.entry(first), bench.entry(second)
    bench.check(w.waits_read, "W2 must be flagged as waiting on a read")
    bench.check(w.promote and w.waiters == 1 << 2, "W2 must take R2's priority and list its port as waiting")
    bench.check(r2.pred_wq, "R2 waits on a WQ entry")
    bench.check(r1.promote and not r1.aged, "R1 must be promoted")

    # the rule without the fix never issues anything
    state = {"drain": False}
    for _ in range(30):
        await bench.step(pick=drain_scheduler(bench, False, state))
    bench.check(state["drain"] and not first.complete, "the unfixed drain rule did not hang")

    # the fixed rule finishes in a few cycles
    for _ in range(30):
        await bench.step(pick=drain_scheduler(bench, True, state))
        if not bench.outstanding():
            break
    bench.check(not bench.outstanding(), f"fixed drain rule left {bench.outstanding()}")


@cocotb.test()
async def partial_waits_for_previous_wr(dut):
    """Two partial writes of one line: the second must wait for the first one's WR, not its RMW read."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    await open_row(bench, LINE_A)
    first = await bench.step(admit=(PARTIAL, LINE_A, 0, bench.rng.getrandbits(512), LOW_HALF))
    second = await bench.step(admit=(PARTIAL, LINE_A, 1, bench.rng.getrandbits(512), HIGH_HALF))
    await bench.step(col=first)
    while not first.complete:
        bench.check(bench.entry(second).blocked, "second partial write released before the first WR")
        e = bench.entry(first)
        await bench.step(col=first if e.wr_ready else None)
    await bench.step(col=second)
    while not second.complete:
        e = bench.entry(second)
        await bench.step(col=second if e.wr_ready else None)
    read = await bench.step(admit=(READ, LINE_A, 2))
    await idle(bench, bench.wrlat)
    await bench.step(col=read)
    await idle(bench, 2)
    bench.check(not bench.outstanding(), "accesses left over")


@cocotb.test()
async def merge_and_admission_same_cycle(dut):
    """Merges and admissions in the same cycles: both lines land at once and no room is held back."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    await open_row(bench, LINE_A)
    await open_row(bench, LINE_D)
    first = await bench.step(admit=(PARTIAL, LINE_A, 0, bench.rng.getrandbits(512), LOW_HALF))
    second = await bench.step(admit=(PARTIAL, LINE_B, 0, bench.rng.getrandbits(512), HIGH_HALF))
    await bench.step(col=first)
    await bench.step(col=second)
    await until_merge(bench, first)
    fulls = []
    for line in (LINE_D, LINE_C):
        full = await bench.step(admit=(FULL, line, 1))
        fulls.append(full)
        queued = sum(1 for e in bench.entries.values() if e.queue == "wq")
        bench.check(bench.sample["wq_free"] == bench.wq_depth - queued,
                    "wq_free must count every free entry after a merge and an admission")
        bench.check(bench.entry(full).wr_ready, "full write admitted with a merge is not ready")
    for _ in range(100):
        await bench.step(row=bench.random_row(), pick=bench.random_pick)
        if not bench.outstanding():
            break
    bench.check(first.complete and second.complete and all(full.complete for full in fulls),
                "writes left over")


@cocotb.test()
async def scrub_write_back_orders_later_write(dut):
    """A corrected scrub writes the line back before a write admitted after it."""
    bench = TxqBench(dut, seed=SEED)
    await bench.start()
    await open_row(bench, LINE_A)
    scrub = await bench.step(admit=(SCRUB, LINE_A))
    bench.status[scrub.seq] = CORRECTED
    await bench.step(col=scrub)
    write = await bench.step(admit=(FULL, LINE_A, 1))
    while not scrub.complete:
        bench.check(bench.entry(write).blocked, "write overtook the scrub write-back")
        e = bench.entry(scrub)
        await bench.step(col=scrub if e.wr_ready else None)
    await bench.step(col=write)
    read = await bench.step(admit=(READ, LINE_A))
    await idle(bench, bench.wrlat)
    await bench.step(col=read)
    await idle(bench, 2)
    bench.check(not bench.outstanding(), "accesses left over")


@cocotb.test()
async def entries_age_past_cap(dut):
    """A read and a write left waiting are marked aged once they are older than AGE_CAP and
    WR_AGE_CAP, and stay aged while they wait."""
    cap = 6
    bench = TxqBench(dut, seed=SEED)
    await bench.start(age_cap=cap, wr_age_cap=cap)
    read = await bench.step(admit=(READ, LINE_A))
    write = await bench.step(admit=(FULL, LINE_D, 1))
    # The cap gives no exact cycle, so two cycles either side are left open
    for age in range(1, cap + 6):
        await bench.step()
        for op in (read, write):
            aged = bench.entry(op).aged
            if age < cap - 2:
                bench.check(not aged, f"{op} aged after {age} cycles, cap {cap}")
            elif age > cap + 2:
                bench.check(aged, f"{op} not aged after {age} cycles, cap {cap}")
    await open_row(bench, LINE_A)
    await open_row(bench, LINE_D)
    await bench.step(col=read)
    await bench.step(col=write)
    await idle(bench, bench.wrlat + 1)
    bench.check(not bench.outstanding(), "accesses left over")
