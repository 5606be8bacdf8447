"""vt_txq testbench: admission, a scheduler, banks, read return and DRAM around the queue."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from txq_model import (CLEAN, CORRECTED, FULL, FULL_STROBE, PARTIAL, READ, SCRUB, UNCORRECTABLE,
                       Dram, LineOrderModel)

TAG_W = 6
TAGS = 1 << TAG_W
PORT_W = 3
MAX_PORTS = 8
ROW_W = 16
LINE_ADDR_W = 28
BANKS_PER_RANK = 32
ROW_ACT, ROW_PRE, ROW_PREAB = 0, 1, 2
ROW_CODES = {"ACT": 0, "PRE": 1, "PREAB": 2, "REFAB": 3, "REFSB": 4, "RFMAB": 5, "MRW": 6,
             "PDE": 7, "PDX": 8, "SRE": 9, "SRX": 10}
EDGE_INPUTS = ("admit_valid", "admit_write", "admit_addr", "row_valid", "row_cmd", "row_rank",
               "row_bg", "row_bank", "row_addr", "col_valid", "col_cmd", "col_from_wq",
               "col_wq_idx", "col_rq_idx", "col_rmw_rd", "merge_valid", "merge_wq_idx",
               "merge_status")
COL_RD, COL_WR = 0, 1


def make_line(rank=0, bg=0, bank=0, row=0, col=0):
    return rank << 27 | bg << 24 | bank << 22 | row << 6 | col


def line_bank(line):
    return (line >> 22) & 0x3F


def line_row(line):
    return (line >> 6) & 0xFFFF


def line_rank(line):
    return line >> 27


def unsigned(value):
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def field(vector, index, width):
    return (vector >> (index * width)) & ((1 << width) - 1)


class Entry:
    def __init__(self, queue, idx, op, flags):
        self.queue = queue
        self.idx = idx
        self.op = op
        self.flags = flags

    def __getattr__(self, name):
        try:
            return self.__dict__["flags"][name]
        except KeyError as error:
            raise AttributeError(name) from error


class TxqBench:
    def __init__(self, dut, seed=1, wrlat=None, rdlat=4):
        if wrlat is None:
            wrlat = int(os.environ.get("VT_WRLAT", "4"))
        self.dut = dut
        self.rng = random.Random(seed)
        self.rq_depth = int(dut.RQ_DEPTH.value)
        self.wq_depth = int(dut.WQ_DEPTH.value)
        self.num_ranks = int(dut.NUM_RANKS.value)
        self.banks = self.num_ranks * BANKS_PER_RANK
        self.wrlat = wrlat
        self.rdlat = rdlat
        self.model = LineOrderModel()
        self.dram = Dram()
        self.bank_open = [False] * self.banks
        self.bank_row = [0] * self.banks
        self.live = {}
        self.tag_next = 0
        self.wr_fifo = []
        self.returns = []
        self.commits = []
        self.status = {}
        self.cycle = 0
        self.entries = {}
        self.sample = {}
        self.granted = {"rq": 0, "wq": 0}
        self.last_insert = None
        self.issued = 0
        self.errors = []
        self.edge = {}
        self.before = {}
        self.rq_release_port = None
        self.retired = []

    # setup

    async def start(self, age_cap=1000, wr_age_cap=1000):
        dut = self.dut
        dut.rst_n.value = 0
        dut.age_cap_cyc.value = age_cap
        dut.wr_age_cap_cyc.value = wr_age_cap
        dut.phy_wrlat.value = self.wrlat
        self.idle_inputs()
        # let reset and idle inputs settle before the first edge of this test's clock
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.read_outputs()
        self.granted = {"rq": self.sample["rq_free"], "wq": self.sample["wq_free"]}

    def idle_inputs(self):
        dut = self.dut
        for name in ("admit_valid", "admit_port", "admit_write", "admit_partial", "admit_scrub",
                     "admit_lat", "admit_addr", "admit_tag", "admit_data", "admit_strb",
                     "row_valid", "row_cmd", "row_rank", "row_bg", "row_bank", "row_addr",
                     "col_valid", "col_cmd", "col_from_wq", "col_wq_idx", "col_rq_idx",
                     "col_rmw_rd", "merge_valid", "merge_wq_idx", "merge_data", "merge_status"):
            getattr(dut, name).value = 0
        self.drive_banks()

    def drive_banks(self):
        open_bits = 0
        rows = 0
        for b in range(self.banks):
            open_bits |= int(self.bank_open[b]) << b
            rows |= self.bank_row[b] << (b * ROW_W)
        self.dut.bank_open.value = open_bits
        self.dut.bank_row.value = rows

    # outputs

    def read_outputs(self):
        dut = self.dut
        names = ("rq_valid", "rq_blocked", "rq_row_hit", "rq_aged", "rq_pred_wq", "rq_promote", "rq_waiters", "rq_tag",
                 "rq_addr", "rq_port", "wq_valid", "wq_blocked", "wq_row_hit", "wq_need_rmw_rd",
                 "wq_wr_ready", "wq_waits_on_read", "wq_promote", "wq_waiters", "wq_tag",
                 "wq_addr", "wq_scrub", "rq_free", "wq_free", "commit_valid", "commit_port",
                 "commit_tag", "commit_err", "wdb_valid", "wdb_data", "wq_aged", "rq_release",
                 "rq_release_port", "wq_release", "wq_release_port", "wq_release_scrub", "rq_older",
                 "wq_older")
        self.sample = {n: unsigned(getattr(dut, n).value) for n in names}
        s = self.sample
        self.entries = {}
        for i in range(self.rq_depth):
            if s["rq_valid"] >> i & 1:
                tag = field(s["rq_tag"], i, TAG_W)
                op = self.live.get(tag)
                self.check(op is not None and op.kind == READ, f"RQ entry {i} holds unknown tag {tag}")
                if op is None:
                    continue
                self.check(field(s["rq_addr"], i, LINE_ADDR_W) == op.line, f"RQ entry {i} line")
                self.entries[op.seq] = Entry("rq", i, op, {
                    "blocked": s["rq_blocked"] >> i & 1, "hit": s["rq_row_hit"] >> i & 1,
                    "aged": s["rq_aged"] >> i & 1, "pred_wq": s["rq_pred_wq"] >> i & 1,
                    "promote": s["rq_promote"] >> i & 1,
                    "waiters": field(s["rq_waiters"], i, MAX_PORTS)})
        for i in range(self.wq_depth):
            if s["wq_valid"] >> i & 1:
                tag = field(s["wq_tag"], i, TAG_W)
                op = self.live.get(tag)
                self.check(op is not None and op.kind != READ, f"WQ entry {i} holds unknown tag {tag}")
                if op is None:
                    continue
                self.check(field(s["wq_addr"], i, LINE_ADDR_W) == op.line, f"WQ entry {i} line")
                self.check((s["wq_scrub"] >> i & 1) == (op.kind == SCRUB), f"WQ entry {i} scrub flag")
                self.entries[op.seq] = Entry("wq", i, op, {
                    "blocked": s["wq_blocked"] >> i & 1, "hit": s["wq_row_hit"] >> i & 1,
                    "need_rmw_rd": s["wq_need_rmw_rd"] >> i & 1,
                    "wr_ready": s["wq_wr_ready"] >> i & 1,
                    "waits_read": s["wq_waits_on_read"] >> i & 1,
                    "promote": s["wq_promote"] >> i & 1,
                    "waiters": field(s["wq_waiters"], i, MAX_PORTS),
                    "aged": s["wq_aged"] >> i & 1})

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            raise AssertionError(f"cycle {self.cycle}: {message}")

    def entry(self, op):
        return self.entries.get(op.seq)

    # checks on the sampled state, from the model only

    def check_state(self):
        s = self.sample

        # releases, reported from registers one cycle after the entry is freed
        if self.rq_release_port is not None:
            self.check(s["rq_release"] and s["rq_release_port"] == self.rq_release_port,
                       f"RD release reported as {s['rq_release']} port {s['rq_release_port']}, "
                       f"expected port {self.rq_release_port}")
        else:
            self.check(not s["rq_release"], "RQ release without a RD")
        wr_due = bool(self.wr_fifo) and self.wr_fifo[0][2] + self.wrlat - 1 == self.cycle
        if wr_due:
            op = self.wr_fifo[0][0]
            self.check(s["wq_release"] and s["wq_release_scrub"] == int(op.kind == SCRUB)
                       and (op.kind == SCRUB or s["wq_release_port"] == op.port),
                       f"release of {op} after its read-out reported as {s['wq_release']} "
                       f"port {s['wq_release_port']} scrub {s['wq_release_scrub']}")
        elif s["wq_release"]:
            found = [r for r in self.retired if r[1] + 2 <= self.cycle
                     and s["wq_release_scrub"] == int(r[0].kind == SCRUB)
                     and (r[0].kind == SCRUB or s["wq_release_port"] == r[0].port)]
            self.check(bool(found), f"WQ release port {s['wq_release_port']} scrub "
                                    f"{s['wq_release_scrub']} matches no retired entry")
            if found:
                self.retired.remove(found[0])

        # write data for the oldest WR
        if s["wdb_valid"]:
            self.check(bool(self.wr_fifo), "WDB line without a WR")
            op, dram_entry, issue_cycle = self.wr_fifo.pop(0)
            self.check(self.cycle == issue_cycle + self.wrlat - 1,
                       f"WDB line for {op} at cycle {self.cycle}, WR at {issue_cycle}")
            expected = self.model.write_line(op)
            self.check(s["wdb_data"] == expected, f"WR line of {op} differs from the model")
            self.dram.write_data(dram_entry, s["wdb_data"])
        else:
            self.check(not self.wr_fifo or self.wr_fifo[0][2] + self.wrlat - 1 > self.cycle,
                       "WDB line missing")

        # partial-write commit or drop
        if s["commit_valid"]:
            self.check(bool(self.commits), "commit without a merge")
            port, tag, err = self.commits.pop(0)
            self.check((s["commit_port"], s["commit_tag"], s["commit_err"]) == (port, tag, err),
                       f"commit {(s['commit_port'], s['commit_tag'], s['commit_err'])}, "
                       f"expected {(port, tag, err)}")
        else:
            self.check(not self.commits, "missing commit")

        # every unfinished access is queued exactly where it belongs
        for op in self.live.values():
            if op.complete:
                continue
            e = self.entry(op)
            self.check(e is not None, f"{op} missing from the queues")
            self.check(e.blocked == int(self.model.blocked(op)),
                       f"{op} blocked={e.blocked}, model says {self.model.blocked(op)}")
            bank = line_bank(op.line)
            hit = self.bank_open[bank] and self.bank_row[bank] == line_row(op.line)
            self.check(e.hit == int(hit), f"{op} row hit {e.hit}, bank says {int(hit)}")
            if e.queue == "wq" and self.model.waits_on_read(op):
                self.check(e.waits_read == 1, f"{op} waits on a read but is not flagged")
            self.check_waiters(op, e)

        # age matrices: of two queued entries, the one admitted first is older
        for queue, depth in (("rq", self.rq_depth), ("wq", self.wq_depth)):
            older = s[f"{queue}_older"]
            queued = [e for e in self.entries.values() if e.queue == queue]
            for first in queued:
                for second in queued:
                    if first is second:
                        continue
                    expected = int(first.op.admit_cycle < second.op.admit_cycle)
                    self.check(older >> (first.idx * depth + second.idx) & 1 == expected,
                               f"{queue}_older[{first.idx}][{second.idx}] is not {expected} "
                               f"for {first.op} and {second.op}")

        # the DUT holds nothing the model has finished
        for e in self.entries.values():
            self.check(not e.op.complete, f"{e.op} still queued after it finished")

        # free counts never overstate the room
        rq_used = sum(1 for e in self.entries.values() if e.queue == "rq")
        self.check(s["rq_free"] + rq_used <= self.rq_depth, "rq_free overstates")
        self.check(s["wq_free"] <= self.wq_depth - sum(1 for e in self.entries.values()
                                                        if e.queue == "wq"), "wq_free overstates")

    def check_waiters(self, op, e):
        """An entry names exactly the ports waiting on it, each from one cycle per chain link on."""
        allowed = due = 0
        later = [o for o in self.model.by_line[op.line] if o.seq > op.seq and not o.complete]
        for distance, waiter in enumerate(later, 1):
            if waiter.kind == SCRUB:
                continue
            allowed |= 1 << waiter.port
            if self.cycle >= waiter.admit_cycle + 1 + distance:
                due |= 1 << waiter.port
        self.check(e.waiters & ~allowed == 0, f"{op} lists waiting ports {e.waiters:#x}, only {allowed:#x} wait")
        self.check(e.waiters & due == due, f"{op} lists waiting ports {e.waiters:#x}, ports {due:#x} wait")

    # one cycle

    def admit_tag(self):
        for _ in range(TAGS):
            tag = self.tag_next
            self.tag_next = (self.tag_next + 1) % TAGS
            if tag not in self.live:
                return tag
        raise AssertionError("no free tag")

    def room(self, kind):
        """Admission as vt_qos grants it: one cycle earlier, from the free count then, less the insert then."""
        return self.granted["rq" if kind == READ else "wq"] > 0

    def eligible(self, e, closing):
        bank = line_bank(e.op.line)
        if e.blocked or not e.hit or bank in closing:
            return False
        if e.queue == "rq":
            return True
        return bool(e.need_rmw_rd or e.wr_ready)

    async def step(self, admit=None, row=None, col=None, pick=None, statuses=None):
        """One clk cycle with this cycle's admission, row command and column command.

        `col` is an op to issue (the bench works out which command) and `pick`
        a function that chooses one from the eligible entries when `col` is None.
        """
        dut = self.dut
        self.idle_inputs()
        s = self.sample
        admitted = None
        self.rq_release_port = None

        # row command
        closing = set()
        paired = set()
        if row is not None:
            kind = row[0]
            dut.row_valid.value = 1
            dut.row_cmd.value = ROW_CODES[kind]
            if kind == "ACT":
                bank, row_addr = row[1], row[2]
                self.check(not self.bank_open[bank], f"ACT to open bank {bank}")
                dut.row_addr.value = row_addr
            elif kind == "PRE":
                bank = row[1]
                closing.add(bank)
            else:
                rank = row[1]
                rank_banks = range(rank * BANKS_PER_RANK, (rank + 1) * BANKS_PER_RANK)
                bank = rank * BANKS_PER_RANK
                if kind == "REFSB":
                    bank |= row[2]
                paired.update(rank_banks)
                if kind == "PREAB":
                    closing.update(rank_banks)
                elif kind in ("REFAB", "RFMAB", "MRW", "SRE"):
                    self.check(not any(self.bank_open[b] for b in rank_banks),
                               f"{kind} to rank {rank} with open banks")
                elif kind == "REFSB":
                    self.check(not any(self.bank_open[b] for b in rank_banks if b & 3 == row[2]),
                               f"REFsb of index {row[2]} with one of its banks open")
            dut.row_rank.value = bank // BANKS_PER_RANK
            dut.row_bg.value = (bank >> 2) & 0x7
            dut.row_bank.value = bank & 0x3
        paired |= closing

        # column command
        if col is None and pick is not None:
            ready = [e for e in self.entries.values() if self.eligible(e, paired)]
            col = pick(ready)
        if col is not None:
            e = self.entry(col)
            self.check(e is not None, f"{col} is not queued")
            self.check(self.eligible(e, paired), f"{col} is not eligible: {e.flags}")
            self.issue(e)

        # RMW read data due this cycle, in RD order
        if self.returns and self.returns[0][0] <= self.cycle and self.returns[0][3] is not None:
            due, op, idx, data = self.returns.pop(0)
            status = (statuses or {}).get(op.seq, self.status.get(op.seq, CLEAN))
            dut.merge_valid.value = 1
            dut.merge_wq_idx.value = idx
            dut.merge_data.value = data
            dut.merge_status.value = status
            if op.kind == PARTIAL:
                dropped = status == UNCORRECTABLE
                self.commits.append((op.port, op.tag, int(dropped)))
                if dropped:
                    self.model.finish(op, dropped=True)
                    del self.live[op.tag]
                    self.retired.append((op, self.cycle))
                else:
                    op.dropped = False
            elif status != CORRECTED:
                self.model.finish(op)
                del self.live[op.tag]
                self.retired.append((op, self.cycle))

        # admission against the registered free counts
        if admit is not None:
            kind, line = admit[0], admit[1]
            port = admit[2] if len(admit) > 2 else 0
            data = admit[3] if len(admit) > 3 else self.rng.getrandbits(512)
            strobe = admit[4] if len(admit) > 4 else 0
            if kind == FULL:
                strobe = FULL_STROBE
            self.check(self.room(kind), f"admission of {kind} with no room")
            tag = self.admit_tag()
            admitted = self.model.admit(kind, line, port, data if kind in (FULL, PARTIAL) else 0,
                                        strobe)
            admitted.tag = tag
            self.live[tag] = admitted
            dut.admit_valid.value = 1
            dut.admit_port.value = port
            dut.admit_write.value = int(kind in (FULL, PARTIAL, SCRUB))
            dut.admit_partial.value = int(kind == PARTIAL)
            dut.admit_scrub.value = int(kind == SCRUB)
            dut.admit_addr.value = line
            dut.admit_tag.value = tag
            dut.admit_data.value = data if kind in (FULL, PARTIAL) else 0
            dut.admit_strb.value = strobe if kind in (FULL, PARTIAL) else 0
            admitted.admit_cycle = self.cycle

        # what admission may grant for the next cycle
        self.granted = {
            "rq": s["rq_free"] - int(admitted is not None and admitted.kind == READ),
            "wq": s["wq_free"] - int(admitted is not None and admitted.kind != READ),
        }

        # inputs as sampled at the clock edge, then the bank state after this cycle's row command
        self.before = dict(s)
        await RisingEdge(dut.clk)
        self.edge = {n: unsigned(getattr(dut, n).value) for n in EDGE_INPUTS}
        await FallingEdge(dut.clk)
        if row is not None:
            if row[0] == "ACT":
                self.bank_open[row[1]] = True
                self.bank_row[row[1]] = row[2]
            else:
                for bank in closing:
                    self.bank_open[bank] = False
        self.cycle += 1
        self.read_outputs()
        self.check_state()
        return admitted

    def issue(self, e):
        dut = self.dut
        op = e.op
        dut.col_valid.value = 1
        self.issued += 1
        if e.queue == "rq":
            dut.col_cmd.value = COL_RD
            dut.col_rq_idx.value = e.idx
            self.rq_release_port = op.port
            self.model.start(op)
            self.model.finish(op)
            del self.live[op.tag]
            state = self.model.state_before(op)
            self.dram.read_command(op.line, lambda value, op=op, state=state: self.check(
                value == state, f"{op} read stale data"))
            return
        dut.col_from_wq.value = 1
        dut.col_wq_idx.value = e.idx
        if e.need_rmw_rd:
            dut.col_cmd.value = COL_RD
            dut.col_rmw_rd.value = 1
            self.model.start(op)
            due = max([self.cycle + self.rdlat] + [r[0] + 1 for r in self.returns])
            ret = [due, op, e.idx, None]
            self.returns.append(ret)
            self.dram.read_command(op.line, lambda value, ret=ret: ret.__setitem__(3, value))
            return
        dut.col_cmd.value = COL_WR
        if op.kind == FULL:
            self.model.start(op)
        self.model.finish(op)
        del self.live[op.tag]
        self.wr_fifo.append((op, self.dram.write_command(op.line), self.cycle))

    # random traffic

    def random_row(self):
        want = {}
        for e in sorted(self.entries.values(), key=lambda e: e.op.seq):
            bank = line_bank(e.op.line)
            want.setdefault(bank, line_row(e.op.line))
        choices = []
        for bank, row in want.items():
            if not self.bank_open[bank]:
                choices.append(("ACT", bank, row))
            elif self.bank_row[bank] != row and not any(
                    line_bank(e.op.line) == bank and e.hit for e in self.entries.values()):
                choices.append(("PRE", bank))
        if self.rng.random() < 0.05:
            opened = [b for b in range(self.banks) if self.bank_open[b]]
            if opened:
                choices.append(("PRE", self.rng.choice(opened)))
        if self.rng.random() < 0.01:
            choices.append(("PREAB", self.rng.randrange(self.num_ranks)))
        return self.rng.choice(choices) if choices and self.rng.random() < 0.8 else None

    def random_pick(self, ready):
        if not ready or self.rng.random() < 0.1:
            return None
        return self.rng.choice(ready).op

    def outstanding(self):
        return [op for op in self.live.values() if not op.complete]

    def check_progress(self, limit):
        for op in self.outstanding():
            self.check(self.cycle - op.admit_cycle < limit, f"{op} has waited {limit} cycles")
        for op, cycle in self.retired:
            self.check(self.cycle - cycle < limit, f"{op} retired {limit} cycles ago and is not released")
