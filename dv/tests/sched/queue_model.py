"""Queue-side model for the scheduler tests: entry state, line chains and the DRAM bank state.

The model plays vt_txq towards the scheduler. It keeps the read and write queue
entries with their same-line predecessor, derives every per-entry flag the
scheduler interface carries, and follows the commands on the slots to update
entries, open rows and the timing reference. Every slot command is checked
against the bank state and the timing model as it is applied.
"""

import random
from dataclasses import dataclass, field

from tests.tcheck.timing_model import PHASES, Cmd, TimingModel, pair_legal

ROW_NAMES = {0: "ACT", 1: "PRE", 2: "PREAB", 3: "REFAB", 4: "REFSB", 5: "RFMAB", 6: "MRW", 7: "PDE", 8: "PDX",
             9: "SRE", 10: "SRX"}
COL_NAMES = {0: "RD", 1: "WR", 2: "MRR"}
ADDR_W = 28
MERGE_CYCLES = 6


@dataclass
class Entry:
    write: bool
    idx: int
    uid: int
    rank: int
    bg: int
    bank: int
    row: int
    col: int
    port: int = 0
    lat: bool = False
    rmw: bool = False
    scrub: bool = False
    pred: "Entry" = None
    tag: int = 0
    born: int = 0
    done: bool = False
    rmw_read_done: bool = False
    merge_left: int = 0
    events: list = field(default_factory=list)

    @property
    def line(self):
        return (self.rank, self.bg, self.bank, self.row, self.col)

    def name(self):
        return f"{'W' if self.write else 'R'}{self.uid}"

    def packed_addr(self):
        return (((((self.rank << 3 | self.bg) << 2 | self.bank) << 16) | self.row) << 6) | self.col


class QueueModel:
    def __init__(self, ranks, rq_depth, wq_depth, timing, age_cap=512, wr_age_cap=1024):
        self.ranks = ranks
        self.rq_depth = rq_depth
        self.wq_depth = wq_depth
        self.rq = [None] * rq_depth
        self.wq = [None] * wq_depth
        self.uid = 0
        self.cycle = 0
        self.age_cap = age_cap
        self.wr_age_cap = wr_age_cap
        self.open = {}
        self.timing = TimingModel(ranks, timing)
        self.issued = []
        self.row_log = []
        self.rng = random.Random(1)

    # Queue contents
    def entries(self):
        return [e for e in self.rq + self.wq if e is not None]

    def free_slots(self, write):
        queue = self.wq if write else self.rq
        return [i for i, e in enumerate(queue) if e is None]

    def tail(self, line):
        best = None
        for e in self.entries():
            if e.line == line and (best is None or e.uid > best.uid):
                best = e
        return best

    def insert(self, write, rank, bg, bank, row, col, port=0, lat=False, rmw=False, scrub=False):
        free = self.free_slots(write)
        if not free:
            return None
        idx = self.rng.choice(free)
        e = Entry(write, idx, self.uid, rank, bg, bank, row, col, port, lat, rmw or scrub, scrub,
                  born=self.cycle)
        e.tag = (self.uid * 7 + 3) % 64
        self.uid += 1
        e.pred = self.tail(e.line)
        (self.wq if write else self.rq)[idx] = e
        return e

    def blocked(self, e):
        return e.pred is not None and not e.pred.done

    def waits_on_read(self, e):
        p = e.pred
        while p is not None and not p.done:
            if not p.write:
                return True
            p = p.pred
        return False

    def waiting_reader(self, w):
        readers = [r for r in self.rq if r is not None and r.pred is w]
        return min(readers, key=lambda r: r.uid) if readers else None

    def row_hit(self, e):
        return self.open.get((e.rank, e.bg, e.bank)) == e.row

    # Interface vectors, as vt_txq drives them this cycle
    def vectors(self):
        v = {}

        def pack(items, width=1):
            value = 0
            for i, item in enumerate(items):
                value |= (int(item) & ((1 << width) - 1)) << (i * width)
            return value

        rq, wq = self.rq, self.wq
        v["rq_valid"] = pack(e is not None for e in rq)
        v["rq_blocked"] = pack(e is not None and self.blocked(e) for e in rq)
        v["rq_row_hit"] = pack(e is not None and self.row_hit(e) for e in rq)
        v["rq_addr"] = pack((e.packed_addr() if e else 0 for e in rq), ADDR_W)
        v["rq_port"] = pack((e.port if e else 0 for e in rq), 3)
        v["rq_lat"] = pack(e is not None and e.lat for e in rq)
        v["rq_aged"] = pack(e is not None and self.cycle - e.born >= self.age_cap for e in rq)
        v["rq_pred_wq"] = pack(e is not None and e.pred is not None and not e.pred.done and e.pred.write for e in rq)
        promoted = set()
        for w in wq:
            p = w.pred if w is not None else None
            while p is not None and not p.done:
                if not p.write:
                    promoted.add(p.uid)
                    break
                p = p.pred
        # The read predecessors of a latency-class read are promoted along its chain
        for r in rq:
            p = r.pred if r is not None and r.lat else None
            while p is not None and not p.done:
                if not p.write:
                    promoted.add(p.uid)
                p = p.pred
        v["rq_promote"] = pack(e is not None and e.uid in promoted for e in rq)
        v["rq_tag"] = pack((e.tag if e else 0 for e in rq), 6)
        v["rq_older"] = self.older(rq)
        v["wq_valid"] = pack(e is not None for e in wq)
        v["wq_blocked"] = pack(e is not None and self.blocked(e) for e in wq)
        v["wq_row_hit"] = pack(e is not None and self.row_hit(e) for e in wq)
        v["wq_addr"] = pack((e.packed_addr() if e else 0 for e in wq), ADDR_W)
        v["wq_port"] = pack((e.port if e else 0 for e in wq), 3)
        v["wq_scrub"] = pack(e is not None and e.scrub for e in wq)
        v["wq_aged"] = pack(e is not None and self.cycle - e.born >= self.wr_age_cap for e in wq)
        v["wq_need_rmw_rd"] = pack(e is not None and e.rmw and not e.rmw_read_done for e in wq)
        v["wq_wr_ready"] = pack(e is not None and (not e.rmw or (e.rmw_read_done and e.merge_left == 0))
                                for e in wq)
        v["wq_waits_on_read"] = pack(e is not None and self.waits_on_read(e) for e in wq)
        readers = [self.waiting_reader(e) if e is not None else None for e in wq]
        v["wq_promote"] = pack(r is not None for r in readers)
        v["wq_promote_port"] = pack((r.port if r is not None else 0 for r in readers), 3)
        v["wq_older"] = self.older(wq)
        return v

    @staticmethod
    def older(queue):
        n = len(queue)
        value = 0
        for i, a in enumerate(queue):
            if a is None:
                continue
            for j, b in enumerate(queue):
                if b is not None and a.uid < b.uid:
                    value |= 1 << (i * n + j)
        return value

    # Slot commands of this cycle
    def apply(self, row, col, col_from_wq, col_idx, col_rmw):
        """Check and apply the slot commands of the current cycle; return the entry served by the column."""
        errors = []
        t = self.timing
        cmds = []
        if row is not None:
            kind, rank, bg, bank, addr, phase = row
            cmd = Cmd(kind, rank, bg, bank, PHASES * self.cycle + phase)
            cmds.append(cmd)
            key = (rank, bg, bank)
            if kind == "ACT" and key in self.open:
                errors.append(f"ACT to open bank {key}")
            if kind in ("REFAB", "RFMAB", "SRE", "MRW") and any(k[0] == rank for k in self.open):
                errors.append(f"{kind} to rank {rank} with open banks")
            if kind == "REFSB" and any(k[0] == rank and k[2] == bank for k in self.open):
                errors.append(f"REFSB to rank {rank} index {bank} with open banks")
        served = None
        if col is not None:
            kind, rank, bg, bank, addr, phase = col
            cmd = Cmd(kind, rank, bg, bank, PHASES * self.cycle + phase)
            cmds.append(cmd)
            if kind != "MRR":
                queue = self.wq if col_from_wq else self.rq
                e = queue[col_idx] if col_idx < len(queue) else None
                if e is None:
                    errors.append(f"{kind} for empty entry {col_idx}")
                else:
                    if (e.rank, e.bg, e.bank, e.col) != (rank, bg, bank, addr):
                        errors.append(f"{kind} fields {(rank, bg, bank, addr)} do not match {e.name()}")
                    if self.blocked(e):
                        errors.append(f"{kind} for blocked {e.name()}")
                    if not self.row_hit(e):
                        errors.append(f"{kind} for {e.name()} whose row is not open")
                    want_write = e.write and not (e.rmw and not e.rmw_read_done)
                    if (kind == "WR") != want_write or (col_rmw and not (e.write and e.rmw)):
                        errors.append(f"{kind} (rmw {col_rmw}) does not suit {e.name()}")
                    served = e
        for cmd in cmds:
            earliest, names = t.earliest(cmd, self.cycle)
            if earliest is None:
                errors.append(f"{cmd.kind} rank {cmd.rank} in a power state that forbids it")
            elif cmd.time < earliest:
                errors.append(f"{cmd.kind} {cmd} at {cmd.time} before {earliest} ({names})")
        if len(cmds) == 2 and not pair_legal(cmds[0], cmds[1]):
            errors.append(f"same-cycle pair {cmds[0]} {cmds[1]} breaks the pair rules")
        for cmd in cmds:
            t.issue(cmd)
        t.end_cycle(self.cycle)

        # State after this cycle
        if row is not None:
            kind, rank, bg, bank, addr, phase = row
            if kind == "ACT":
                self.open[(rank, bg, bank)] = addr
            elif kind == "PRE":
                self.open.pop((rank, bg, bank), None)
            elif kind == "PREAB":
                for key in [k for k in self.open if k[0] == rank]:
                    del self.open[key]
            self.row_log.append((self.cycle, kind, rank, bg, bank, addr))
        if served is not None:
            e = served
            self.issued.append((self.cycle, col[0], e))
            if e.write and e.rmw and not e.rmw_read_done:
                e.rmw_read_done = True
                e.merge_left = MERGE_CYCLES
            else:
                e.done = True
                if e.write:
                    self.wq[e.idx] = None
                else:
                    self.rq[e.idx] = None
        for e in self.wq:
            if e is not None and e.merge_left > 0 and e is not served:
                e.merge_left -= 1
        self.cycle += 1
        return served, errors
