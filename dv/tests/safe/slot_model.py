"""Expected slot schedule of timing-safe mode, from the specification.

Slots start at tau = 8 and every L cycles after that, a slot that falls due
inside a window starts when the window closes, and a slot that starts in cycle
t drives ACT at t (phase 0), its RD or WR at t + C (phase 2) and its PRE at
t + P (phase 0), or t + P + 1 when another slot starts in t + P. The owner's
requests, and the heads of chains that one of them waits on, take part if
they are queued three cycles before the slot starts.
A slot drives nothing when an ACT block is up in the cycle before its ACT,
and nothing but a configuration error when its request is to an open bank.
"""

from dataclasses import dataclass

PHASES = 8
FIRST_SLOT = 8
CANDIDATE_LEAD = 3
ROW_PHASE = 0
COL_PHASE = 2

IDLE, READ, WRITE = 0, 1, 2


def ceil_cycles(tck):
    return (tck + PHASES - 1) // PHASES


@dataclass
class Slot:
    owner: int = 0
    dir: int = IDLE
    bg: int = 0
    rank: int = 0

    def packed(self):
        return (self.rank << 8) | (self.bg << 5) | (self.dir << 3) | self.owner


def pack_table(slots, width=9):
    value = 0
    for s, slot in enumerate(slots):
        value |= slot.packed() << (s * width)
    return value


class SlotModel:
    def __init__(self, table, slot_len, frame_slots, timing, ports, holds=()):
        self.table = table
        self.slot_len = slot_len
        self.frame = frame_slots
        self.ports = ports
        self.col_delay = ceil_cycles(timing["t_rcd"])
        self.pre_delay = self.col_delay + ceil_cycles(timing["t_wrp"] + 2)
        self.holds = sorted(holds)
        self.rmw_turn = [False] * 8
        self.capped = set()

    def starts(self, horizon):
        """Slot start times (tau) up to horizon, with their table index."""
        out = []
        t = FIRST_SLOT
        j = 0
        while t < horizon:
            for w, length in self.holds:
                if w <= t < w + length:
                    t = w + length
            out.append((t, j % self.frame))
            t += self.slot_len
            j += 1
        return out

    def choose(self, queue, entry, inflight):
        """The owner's request for a slot, from the queue model as it is now. A head of another port's
        chain counts as the owner's when an entry of the owner waits on it."""
        if entry.dir not in (READ, WRITE) or entry.owner >= self.ports:
            return None
        waiters = queue.waiters([(None, e) for e in queue.entries()])

        def fits(e):
            owned = e.port == entry.owner or waiters.get(e.uid, 0) >> entry.owner & 1
            return (owned and e.rank == entry.rank and e.bg == entry.bg
                    and not queue.blocked(e) and e.uid not in inflight and not e.scrub
                    and (entry.owner, e.rank, e.bg, e.bank) not in self.capped)

        reads = [e for e in queue.rq if e is not None and fits(e)] if entry.dir == READ else []
        if entry.dir == READ:
            rmw = [e for e in queue.wq if e is not None and fits(e) and e.rmw and not e.rmw_read_done]
        else:
            rmw = [e for e in queue.wq if e is not None and fits(e)
                   and (not e.rmw or (e.rmw_read_done and e.merge_left == 0))]
        oldest_read = min(reads, key=lambda e: e.uid) if reads else None
        oldest_wq = min(rmw, key=lambda e: e.uid) if rmw else None
        if oldest_read is None:
            return oldest_wq
        if oldest_wq is None:
            return oldest_read
        pick_wq = self.rmw_turn[entry.owner]
        self.rmw_turn[entry.owner] = not pick_wq
        return oldest_wq if pick_wq else oldest_read

    @staticmethod
    def dropped(e, blocked_before, open_banks):
        """Why a slot with request e drives nothing: "alert", "open bank" or None."""
        if blocked_before:
            return "alert"
        if (e.rank, e.bg, e.bank) in open_banks:
            return "open bank"
        return None
