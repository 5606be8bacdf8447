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
        self.fixed_cache = {}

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

    # Latency-class reservations
    def holders(self, hold):
        """Reservation holder of each bank: its oldest queued latency-class read, blocked or not.

        A bank whose oldest latency-class read has no ACT token is not reserved.
        """
        oldest = {}
        for e in self.rq:
            if e is None or not e.lat:
                continue
            key = (e.rank, e.bg, e.bank)
            if key not in oldest or e.uid < oldest[key].uid:
                oldest[key] = e
        return {k: e for k, e in oldest.items() if not (hold >> e.port) & 1}

    def chain(self, e):
        """Entries that e waits on, nearest first."""
        out = []
        p = e.pred
        while p is not None and not p.done:
            out.append(p)
            p = p.pred
        return out

    # Interface vectors, as vt_txq drives them this cycle
    def vectors(self):
        rq, wq = self.fixed("rq"), self.fixed("wq")
        cycle = self.cycle
        rq_entries, wq_entries = rq["entries"], wq["entries"]

        # Read queue
        blocked = hit = aged = pred_wq = 0
        for i, e in rq_entries:
            bit = 1 << i
            p = e.pred
            if p is not None and not p.done:
                blocked |= bit
                if p.write:
                    pred_wq |= bit
            if self.open.get((e.rank, e.bg, e.bank)) == e.row:
                hit |= bit
            if cycle - e.born >= self.age_cap:
                aged |= bit
        promoted = set()
        for _, w in wq_entries:
            p = w.pred
            while p is not None and not p.done:
                if not p.write:
                    promoted.add(p.uid)
                    break
                p = p.pred
        # The read predecessors of a latency-class read are promoted along its chain
        for _, r in rq_entries:
            p = r.pred if r.lat else None
            while p is not None and not p.done:
                if not p.write:
                    promoted.add(p.uid)
                p = p.pred
        promote = 0
        for i, e in rq_entries:
            if e.uid in promoted:
                promote |= 1 << i
        waiters = self.waiters(rq_entries + wq_entries)
        v = {"rq_valid": rq["valid"], "rq_blocked": blocked, "rq_row_hit": hit, "rq_addr": rq["addr"],
             "rq_port": rq["port"], "rq_lat": rq["flag"], "rq_aged": aged, "rq_pred_wq": pred_wq,
             "rq_promote": promote, "rq_waiters": self.pack_waiters(rq_entries, waiters), "rq_tag": rq["tag"],
             "rq_older": rq["older"]}

        # Write queue
        readers = {}
        for _, r in rq_entries:
            if r.pred is not None:
                best = readers.get(id(r.pred))
                if best is None or r.uid < best.uid:
                    readers[id(r.pred)] = r
        blocked = hit = aged = need_rmw_rd = wr_ready = waits = promote = 0
        for i, e in wq_entries:
            bit = 1 << i
            p = e.pred
            if p is not None and not p.done:
                blocked |= bit
            if self.open.get((e.rank, e.bg, e.bank)) == e.row:
                hit |= bit
            if cycle - e.born >= self.wr_age_cap:
                aged |= bit
            if e.rmw and not e.rmw_read_done:
                need_rmw_rd |= bit
            if not e.rmw or (e.rmw_read_done and e.merge_left == 0):
                wr_ready |= bit
            while p is not None and not p.done:
                if not p.write:
                    waits |= bit
                    break
                p = p.pred
            if readers.get(id(e)) is not None:
                promote |= bit
        v.update({"wq_valid": wq["valid"], "wq_blocked": blocked, "wq_row_hit": hit, "wq_addr": wq["addr"],
                  "wq_port": wq["port"], "wq_scrub": wq["flag"], "wq_aged": aged, "wq_need_rmw_rd": need_rmw_rd,
                  "wq_wr_ready": wr_ready, "wq_waits_on_read": waits, "wq_promote": promote,
                  "wq_waiters": self.pack_waiters(wq_entries, waiters), "wq_older": wq["older"]})
        return v

    def waiters(self, entries):
        """Ports of the reads and writes waiting on each entry through its chain, by uid."""
        ports = {}
        for _, e in entries:
            if e.scrub:
                continue
            for p in self.chain(e):
                ports[p.uid] = ports.get(p.uid, 0) | 1 << e.port
        return ports

    @staticmethod
    def pack_waiters(entries, ports):
        return sum(ports.get(e.uid, 0) << (8 * i) for i, e in entries)

    def fixed(self, name):
        """Vectors of the fields an entry keeps from insert to issue.

        Only slots whose uid changed are packed again. This relies on nothing
        writing an entry's address, port, tag, lat or scrub after insert().
        """
        queue = getattr(self, name)
        uids = [-1 if e is None else e.uid for e in queue]
        cache = self.fixed_cache.get(name)
        if cache is None:
            cache = dict(uids=[-1] * len(queue), entries=[], valid=0, addr=0, port=0, tag=0, flag=0, older=0)
            self.fixed_cache[name] = cache
        if uids == cache["uids"]:
            return cache

        for i, e in enumerate(queue):
            if uids[i] == cache["uids"][i]:
                continue
            if e is None:
                values = (0, 0, 0, 0, 0)
            else:
                values = (1, e.packed_addr(), e.port, e.tag, e.scrub if e.write else e.lat)
            for field, width, value in zip(("valid", "addr", "port", "tag", "flag"), (1, ADDR_W, 3, 6, 1), values):
                mask = (1 << width) - 1
                cache[field] = cache[field] & ~(mask << (i * width)) | (int(value) & mask) << (i * width)

        cache["uids"] = uids
        cache["entries"] = [(i, e) for i, e in enumerate(queue) if e is not None]
        cache["older"] = self.older(queue)
        return cache

    @staticmethod
    def older(queue):
        n = len(queue)
        value = 0
        younger = 0
        for _, i in sorted(((e.uid, i) for i, e in enumerate(queue) if e is not None), reverse=True):
            value |= younger << (i * n)
            younger |= 1 << i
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


# Bank turns between ports: picks already in the pipeline when a close is
# decided, and the cycles from the turn's start to its first counted column
PICK_LEAD = 3
TURN_START = 3
# Cycles of pick latency that a closed bank allows a turn's ACT after tRP
TURN_PICK_LATENCY = 4


class TurnRule:
    """Expected outcome of the bank-turn rule, from the openers seen on the slots."""

    def __init__(self, model, ports, row_turn):
        self.model = model
        self.ports = ports
        self.row_turn = row_turn
        self.opener = {}

    def note_act(self, bank, port):
        self.opener[bank] = port

    def waiting(self, e, read_mode=True, held=0, claimed=False):
        """A miss is a waiting turn only if, apart from the turn, it could take its ACT now."""
        m = self.model
        bank = (e.rank, e.bg, e.bank)
        if bank not in self.opener or self.opener[bank] == e.port:
            return False
        if m.row_hit(e) or m.blocked(e) or claimed or held >> e.port & 1:
            return False
        if e.write:
            return not read_mode or (e.rmw and not e.rmw_read_done)
        return read_mode

    def order(self, bank, ports):
        """Waiting ports in the order they take the bank, starting after the opener."""
        start = self.opener[bank]
        return sorted(set(ports), key=lambda p: (p - start - 1) % self.ports)

    def hit_limit(self):
        """Bounds on the opener's column commands counted from TURN_START cycles after the waiting miss."""
        return max(self.row_turn, PICK_LEAD) - PICK_LEAD, max(self.row_turn, PICK_LEAD)

    def lapse_cycles(self, t_rp):
        return -(-t_rp // PHASES) + TURN_PICK_LATENCY
