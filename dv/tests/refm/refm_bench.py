"""Scheduler stand-in for vt_refm and vt_pwr.

The bench issues what the units request after a random delay, honours their
ACT blocks and close claims, and keeps a rank-level picture of open banks and
busy times. Every cycle the model checks the units' outputs.
"""

import logging
import os
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tests.refm.refm_model import ROW, Cfg, RefmModel, cycles

NUM_RANKS = int(os.environ.get("TB_RANKS", "2"))

CFG_PORTS = ("refsb_mode", "pd_en", "sr_en", "rfm_count", "alert_lat", "ref_postpone",
             "ref_pullin", "abo_drain_cyc", "abo_stuck_cyc", "pd_idle_cyc", "sr_idle_cyc",
             "t_refi_cyc", "t_refisb_cyc", "t_rfm", "t_rp", "t_wrp", "cadence_cyc", "safe_lead",
             "ref_offset", "ref_len", "rfm_offset", "rfm_len")


def bits(value, n):
    return [(value >> i) & 1 for i in range(n)]


class Bench:
    def __init__(self, dut, cfg=None, seed=1, max_delay=2, act_prob=0.3):
        self.dut = dut
        self.cfg = cfg or Cfg()
        self.n = NUM_RANKS
        self.rng = random.Random(seed)
        self.max_delay = max_delay
        self.act_prob = act_prob
        self.log = logging.getLogger("refm_bench")
        self.cfg.num_ranks = self.n
        self.model = RefmModel(self.cfg, self.n, self.log)
        self.cycle = 0
        self.enable = 0
        self.alert_n = 1
        self.demand = [0] * self.n
        self.closed = [True] * self.n
        self.busy_until = [0] * self.n
        self.pd = [False] * self.n
        self.sr = [False] * self.n
        self.close_wait = [None] * self.n
        self.seen = {}
        self.prev = None
        self.issued = []
        # RFMabs of each rank: (issue cycle, first cycle after their tRFM, tCK their tRFM ends)
        self.rfms = [[] for _ in range(self.n)]
        # REFsb issued, with their bank index: (cycle, rank, index)
        self.refsb_banks = []
        self.hold_row = None
        # Refresh requests left waiting, as a busy scheduler may leave them
        self.ref_stall = False
        # Commands (command, rank) left waiting whichever unit requests them
        self.held = set()
        # Cycles in which the scheduler issues no row command
        self.row_idle = 0
        self.cfg_dirty = False
        # Timing commit under way: every rank claimed, maintenance requests held
        self.commit_hold = 0
        # Reserved banks per rank: lat_wait[r][i] is bank i (bank group 0), and
        # lat_extra[r] a mask of any other banks ({bg, bank}) of the rank
        self.lat_wait = [[0] * 4 for _ in range(self.n)]
        self.lat_extra = [0] * self.n
        # Banks whose holder leaves in the next cycle, the reservation passing to
        # another read, and the chance per cycle that a reserved bank does so
        self.lat_left = [0] * self.n
        self.lat_churn = 0.0
        self.lat_bank_prev = [0] * self.n
        # Timing-safe mode state and the frame start pulse
        self.safe_state = 0
        self.safe_start = 0

    async def start(self):
        dut = self.dut
        dut.clk.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.enable.value = 0
        dut.alert_n.value = 1
        dut.safe_state.value = 0
        dut.safe_start.value = 0
        self.drive_cfg()
        self.drive_sched(None)
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        # The init sequence takes a while after reset, and every rank has taken
        # the reset value of REFSB_MODE on to the configured one by its end
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.enable = 1

    def set_cfg(self, **changes):
        """Change configuration fields; they are driven at the next cycle."""
        for name, value in changes.items():
            setattr(self.cfg, name, value)
        self.cfg_dirty = True

    def drive_cfg(self):
        self.cfg_dirty = False
        for name in CFG_PORTS:
            getattr(self.dut, name).value = getattr(self.cfg, name)

    def drive_sched(self, issue):
        dut = self.dut
        if issue is None:
            dut.row_valid.value = 0
            dut.row_cmd.value = 0
            dut.row_rank.value = 0
            dut.row_bank.value = 0
            dut.row_phase.value = 0
        else:
            cmd, rank, bank, phase = issue
            dut.row_valid.value = 1
            dut.row_cmd.value = cmd
            dut.row_rank.value = rank
            dut.row_bank.value = bank
            dut.row_phase.value = phase
        dut.rank_closed.value = sum(int(c) << r for r, c in enumerate(self.closed))
        dut.rank_demand.value = sum(int(d) << r for r, d in enumerate(self.demand))
        dut.rank_busy.value = sum(int(self.cycle < b) << r for r, b in enumerate(self.busy_until))
        lat_bank = self.lat_bank_now = self.lat_banks()
        if self.lat_churn:
            for r in range(self.n):
                for b in range(32):
                    if (self.lat_bank_prev[r] >> b) & 1 and self.rng.random() < self.lat_churn:
                        self.lat_left[r] |= 1 << b
        self.lat_left = [m & p for m, p in zip(self.lat_left, self.lat_bank_prev)]
        dut.lat_bank.value = sum(m << (32 * r) for r, m in enumerate(lat_bank))
        dut.lat_left.value = sum(m << (32 * r) for r, m in enumerate(self.lat_left))
        dut.commit_hold.value = self.commit_hold

    def sample(self):
        dut = self.dut
        n = self.n

        def v(name):
            return int(getattr(dut, name).value)

        return dict(
            abo_req_valid=v("abo_req_valid"), abo_req_cmd=v("abo_req_cmd"),
            abo_req_rank=v("abo_req_rank"),
            ref_req_valid=v("ref_req_valid"), ref_req_cmd=v("ref_req_cmd"),
            ref_req_rank=v("ref_req_rank"), ref_req_bank=v("ref_req_bank"),
            ref_urgent=v("ref_urgent"),
            pwr_req_valid=v("pwr_req_valid"), pwr_req_cmd=v("pwr_req_cmd"),
            pwr_req_rank=v("pwr_req_rank"),
            abo_block_act=bits(v("abo_block_act"), n), abo_close=bits(v("abo_close"), n),
            ref_block_act=bits(v("ref_block_act"), n), ref_close=bits(v("ref_close"), n),
            pwr_block_act=bits(v("pwr_block_act"), n), pwr_close=bits(v("pwr_close"), n),
            abo_col_allow=v("abo_col_allow"), abo_col_drive=bits(v("abo_col_drive"), n),
            abo_active=v("abo_active"),
            alert_stuck=v("alert_stuck"), abo_event=v("abo_event"),
            ref_debt=[(v("ref_debt") >> (4 * r)) & 0xF for r in range(n)],
            pd_state=bits(v("pd_state"), n), sr_state=bits(v("sr_state"), n),
            window_open=v("window_open"), window_err=v("window_err"),
            commit_hold=self.commit_hold,
        )

    # Scheduler decisions, from the previous cycle's requests
    def ready(self, key, content):
        last = self.seen.get(key)
        if last is None or last[0] != content:
            self.seen[key] = (content, 0, self.rng.randint(0, self.max_delay))
            last = self.seen[key]
        content, age, delay = last
        self.seen[key] = (content, age + 1, delay)
        return age >= delay

    def legal(self, cmd, rank):
        if rank >= self.n or self.cycle < self.busy_until[rank]:
            return False
        if self.pd[rank]:
            return cmd == ROW["PDX"]
        if self.sr[rank]:
            return cmd == ROW["SRX"]
        if cmd in (ROW["PDX"], ROW["SRX"]):
            return False
        if cmd in (ROW["REFAB"], ROW["REFSB"], ROW["RFMAB"], ROW["SRE"]):
            return self.closed[rank]
        return True

    def decide(self):
        p = self.prev
        if p is None or self.hold_row is not None:
            return None
        cands = []
        if p["abo_req_valid"]:
            cands.append(("abo", p["abo_req_cmd"], p["abo_req_rank"], 0))
        else:
            self.seen.pop("abo", None)
        if p["ref_req_valid"] and p["ref_urgent"]:
            cands.append(("ref", p["ref_req_cmd"], p["ref_req_rank"], p["ref_req_bank"]))
        if p["pwr_req_valid"]:
            cands.append(("pwr", p["pwr_req_cmd"], p["pwr_req_rank"], 0))
        else:
            self.seen.pop("pwr", None)
        if p["ref_req_valid"] and not p["ref_urgent"]:
            cands.append(("ref", p["ref_req_cmd"], p["ref_req_rank"], p["ref_req_bank"]))
        if not p["ref_req_valid"]:
            self.seen.pop("ref", None)
        for key, cmd, rank, bank in cands:
            if key == "ref" and self.ref_stall:
                continue
            if (cmd, rank) in self.held:
                continue
            if self.ready(key, (cmd, rank, bank)) and self.legal(cmd, rank):
                self.seen.pop(key, None)
                phase = self.rng.randint(0, 7) if cmd == ROW["RFMAB"] else 0
                return (cmd, rank, bank, phase)

        # Close claimed ranks, after a random column tail. A catch-up REFsb (urgent,
        # no claim) has its bank index closed; at rank level that is a close too.
        for r in range(self.n):
            claim = (p["ref_close"][r] or p["pwr_close"][r] or self.catch_up_request(p, r)
                     or (p["abo_close"][r] and not p["abo_col_allow"]) or p["commit_hold"])
            if claim and not self.closed[r] and not self.pd[r] and self.cycle >= self.busy_until[r]:
                if self.close_wait[r] is None:
                    self.close_wait[r] = self.rng.randint(0, 3)
                if self.close_wait[r] == 0:
                    self.close_wait[r] = None
                    return (ROW["PREAB"], r, 0, 0)
                self.close_wait[r] -= 1
                return None

        # Open rows for waiting traffic where no one blocks
        for r in range(self.n):
            blocked = (p["abo_block_act"][r] or p["ref_block_act"][r] or p["pwr_block_act"][r]
                       or self.catch_up_request(p, r) or p["commit_hold"])
            if (self.demand[r] and self.closed[r] and not blocked and not self.pd[r] and not self.sr[r]
                    and self.cycle >= self.busy_until[r] and self.rng.random() < self.act_prob):
                return (ROW["ACT"], r, 0, 0)
        return None

    @staticmethod
    def catch_up_request(p, r):
        return (p["ref_req_valid"] and p["ref_urgent"] and p["ref_req_cmd"] == ROW["REFSB"]
                and p["ref_req_rank"] == r and not p["ref_close"][r])

    def apply(self, issue):
        if issue is None:
            return
        cmd, r, bank, phase = issue
        cfg = self.cfg
        now = self.cycle
        self.issued.append((now, cmd, r))
        if cmd == ROW["REFSB"]:
            self.refsb_banks.append((now, r, bank))
        if cmd == ROW["ACT"]:
            self.closed[r] = False
        elif cmd in (ROW["PRE"], ROW["PREAB"]):
            self.closed[r] = True
            self.busy_until[r] = now + cycles(cfg.t_rp)
        elif cmd == ROW["REFAB"]:
            self.busy_until[r] = now + cycles(cfg.t_rfc)
        elif cmd == ROW["REFSB"]:
            self.busy_until[r] = now + cycles(cfg.t_rfcsb)
        elif cmd == ROW["RFMAB"]:
            self.busy_until[r] = now + cycles(cfg.t_rfm, phase)
            self.rfms[r].append((now, self.busy_until[r], 8 * now + phase + cfg.t_rfm))
        elif cmd == ROW["PDE"]:
            self.pd[r] = True
            self.busy_until[r] = now + cycles(cfg.t_pd)
        elif cmd == ROW["PDX"]:
            self.pd[r] = False
            self.busy_until[r] = now + cycles(cfg.t_xp)
        elif cmd == ROW["SRE"]:
            self.sr[r] = True
            self.busy_until[r] = now + cycles(cfg.t_csr)
        elif cmd == ROW["SRX"]:
            self.sr[r] = False
            self.busy_until[r] = now + cycles(cfg.t_xs)

    async def step(self):
        await FallingEdge(self.dut.clk)
        if self.row_idle:
            issue = None
            self.row_idle -= 1
        else:
            issue = self.hold_row if self.hold_row is not None else self.decide()
        self.hold_row = None
        if self.cfg_dirty:
            self.drive_cfg()
        self.dut.enable.value = self.enable
        self.dut.alert_n.value = self.alert_n
        self.dut.safe_state.value = self.safe_state
        self.dut.safe_start.value = self.safe_start
        self.drive_sched(issue)
        await ReadOnly()
        out = self.sample()
        inp = dict(enable=self.enable, alert_n=self.alert_n, demand=list(self.demand),
                   commit_hold=self.commit_hold,
                   closed=list(self.closed), lat_bank=self.lat_bank_now,
                   lat_left=list(self.lat_left),
                   cmd=None if issue is None else issue[0],
                   rank=None if issue is None else issue[1],
                   bank=0 if issue is None else issue[2],
                   phase=0 if issue is None else issue[3])
        self.model.step(self.cycle, inp, out)
        self.apply(issue)
        self.lat_bank_prev = self.lat_bank_now
        self.lat_left = [0] * self.n
        self.prev = out
        self.cycle += 1
        return out

    def lat_banks(self):
        return [sum(bit << i for i, bit in enumerate(self.lat_wait[r])) | self.lat_extra[r]
                for r in range(self.n)]

    async def run(self, n):
        for _ in range(n):
            await self.step()

    def force_row(self, cmd, rank, bank=0, phase=0):
        """Issue a command next cycle, as the scheduler would for another owner."""
        self.hold_row = (cmd, rank, bank, phase)

    def counted_rfms(self, r, k):
        """RFMabs of rank r issued before cycle k that count toward an alert seen in cycle k,
        because their tRFM had not ended when the device drove ALERT_n, ALERT_LAT cycles earlier."""
        return [rfm for rfm in self.rfms[r] if rfm[0] < k and rfm[1] > k - self.cfg.alert_lat]

    def count(self, cmd, rank=None, since=0):
        return sum(1 for c, x, r in self.issued
                   if x == cmd and c >= since and (rank is None or r == rank))

    def check(self):
        errs = self.model.errors
        assert not errs, f"{len(errs)} rule violations, first at cycle {errs[0][0]}: {errs[0][1]}"
