"""Reference model of refresh, ABO and power-state rules for one subchannel.

Written from the specification's "Refresh, ABO and power rules". It follows the
commands on the row slot and the inputs, keeps its own refresh debt per rank,
and reports every cycle in which the unit's requests or claims break a rule.
While a rank has queued entries, nothing is requested for it below the soft
level. The urgent level forces the refresh. Both sit below the critical level
by the interval ticks of one recovery, and in REFsb mode the soft level by two
more, so a postponed debt is never paid back to back ahead of its traffic. The one
refresh owed at SRX is requested at once all the same.
Below the urgent level a refresh waits once for the latency-class reads that
hold a bank of its rank (REFab) or bank index (REFsb) in the cycle it is first
wanted, until each of them has left its bank (lat_bank clear or lat_left). Urgent and
critical refreshes, the refresh owed at SRX and refreshes inside a recovery
never wait. REFsb takes each bank index once
per set of four, in any order, and a REFab starts a new set.
In REFsb mode a soft REFsb claims no rank, and the ranks an alert served owe
catch-up REFsb from the alert until their debt is paid; those are urgent and
claim no rank.
Inside a recovery only a critical refresh goes (a REFab in both modes), ahead of
the rank's next RFM or before ACTs resume. An RFMab counts toward an alert when
its tRFM had not ended as the device drove ALERT_n, ALERT_LAT cycles before the
unit sees it, so one that has just ended still counts. Every RFMab that counts
is one of the rank's RFMs for that alert.
Each rank has its own refresh mode. When REFSB_MODE changes, a rank that owes
refreshes pays them in its old mode, each from a debt of one as at the soft
level, and switches in the first cycle its debt is at or below zero: its timer restarts and its credit is restated
(n REFab become 4n REFsb, m REFsb become floor(m / 4) REFab). A rank in
self-refresh switches after the refresh owed at SRX.
"""
from dataclasses import dataclass, field, replace

ROW = dict(ACT=0, PRE=1, PREAB=2, REFAB=3, REFSB=4, RFMAB=5, MRW=6,
           PDE=7, PDX=8, SRE=9, SRX=10)
ROW_NAME = {v: k for k, v in ROW.items()}

PHASES = 8
# 180 ns at 2.5 ns per clk cycle
ABO_WINDOW_CYC = 72
# Cycles from a column command's pick to its drive
COL_PIPE_CYC = 3
# Cycles from a register change to the soft and urgent levels that use it
LEVEL_LAG = 2


def cycles(tck, phase=0):
    """Whole clk cycles covering `tck` DRAM clocks from `phase`."""
    return (tck + phase + PHASES - 1) // PHASES


@dataclass
class Cfg:
    refsb_mode: int = 0
    pd_en: int = 0
    sr_en: int = 0
    rfm_count: int = 1
    alert_lat: int = 2
    ref_postpone: int = 8
    ref_pullin: int = 8
    abo_drain_cyc: int = 8
    abo_stuck_cyc: int = 4096
    pd_idle_cyc: int = 64
    sr_idle_cyc: int = 8192
    t_refi_cyc: int = 780
    t_refisb_cyc: int = 195
    t_rfm: int = 1120
    t_rp: int = 116
    t_wrp: int = 90
    t_rfc: int = 512
    t_rfcsb: int = 416
    t_xp: int = 24
    t_xs: int = 544
    t_pd: int = 24
    t_csr: int = 48
    cadence_cyc: int = 1560
    safe_lead: int = 40
    ref_offset: int = 64
    ref_len: int = 128
    rfm_offset: int = 352
    rfm_len: int = 400
    num_ranks: int = 2

    @property
    def rfm_num(self):
        return (1, 2, 4, 4)[self.rfm_count]

    @property
    def interval(self):
        return self.interval_in(self.refsb_mode)

    @property
    def urgent_level(self):
        return self.urgent_level_in(self.refsb_mode)

    @property
    def critical_level(self):
        return self.critical_level_in(self.refsb_mode)

    def interval_in(self, refsb_mode):
        return self.t_refisb_cyc if refsb_mode else self.t_refi_cyc

    @property
    def soft_level(self):
        return self.soft_level_in(self.refsb_mode)

    @property
    def recovery_cycles(self):
        """One ABO recovery: the window, N RFMs per rank, the ranks a cycle apart."""
        return ABO_WINDOW_CYC + self.rfm_num * (cycles(self.t_rfm) + 1) + self.num_ranks - 1

    def span_in(self, refsb_mode):
        """H, the least number of intervals that covers one recovery, at most 7."""
        interval = self.interval_in(refsb_mode)
        span = 1
        while span < 7 and span * interval < self.recovery_cycles:
            span += 1
        return span

    @staticmethod
    def critical_margin(refsb_mode):
        return 2 if refsb_mode else 1

    def urgent_level_in(self, refsb_mode):
        margin = self.critical_margin(refsb_mode) + self.span_in(refsb_mode)
        return max(self.ref_postpone - margin, 1)

    def soft_level_in(self, refsb_mode):
        """Two below the urgent level in REFsb mode, the urgent level in REFab mode."""
        if not refsb_mode:
            return self.urgent_level_in(refsb_mode)
        margin = self.critical_margin(refsb_mode) + self.span_in(refsb_mode) + 2
        return max(self.ref_postpone - margin, 1)

    def critical_level_in(self, refsb_mode):
        return max(self.ref_postpone - self.critical_margin(refsb_mode), 1)

    @property
    def drain_cap(self):
        """Most cycles in which column commands may be driven from the alert cycle on."""
        return ABO_WINDOW_CYC - self.alert_lat - cycles(self.t_wrp) - cycles(self.t_rp) - 5

    @property
    def drain_drives(self):
        """Cycles after the alert cycle in which column commands may still be driven."""
        return max(min(self.abo_drain_cyc, self.drain_cap) - 1, 0)

    @property
    def drain_picks(self):
        """Cycles from the alert in which columns are still picked. A column command is
        driven three cycles after its pick, so the picks end three cycles before the drive."""
        return max(min(self.abo_drain_cyc, self.drain_cap) - COL_PIPE_CYC, 0)


@dataclass
class Abo:
    """One alert recovery as the model expects it."""
    seen: int
    served: list
    rfm_done: list
    first_rfm: list
    last_issue: int = -1
    rfm_end: int = -1
    high_since: bool = False
    low_since_rfm: bool = True
    ready_since: int = -1
    drain_end: int = -1
    drive_end: int = -1
    # RFMabs that count make up every served rank's RFMs, so nothing is drained
    no_drain: bool = False
    # Ranks that take a critical refresh before their first RFM, and those that took it
    ref_first: list = None
    ref_first_done: list = None
    # Seen while the previous recovery was still waiting for its release
    chained: bool = False


@dataclass
class Stats:
    refs: list = field(default_factory=list)
    ref_debt_at_issue: list = field(default_factory=list)
    min_debt: list = field(default_factory=list)
    max_debt: list = field(default_factory=list)
    alerts: int = 0
    events: int = 0
    rfms: list = field(default_factory=list)
    stuck_seen: int = 0
    releases: int = 0
    drains: list = field(default_factory=list)
    drives: list = field(default_factory=list)


class RefmModel:
    def __init__(self, cfg, nranks, log):
        self.cfg = cfg
        self.n = nranks
        self.log = log
        self.errors = []
        # The unit takes the recovery length and the span H from the registers in
        # two registered steps, so its levels follow a change that much later.
        # The recovery length comes first, so RFM_COUNT reaches the span one
        # cycle after the other fields.
        self.span_rfm_count = cfg.rfm_count
        self.levels = [self.level_set()] * LEVEL_LAG
        self.debt = [0] * nranks
        # Latency-class hold: the cycle each rank's refresh was first wanted
        # below the urgent level, and the cycle from which the holder of each
        # bank has held it
        self.claim_at = [None] * nranks
        self.held_since = [[None] * 32 for _ in range(nranks)]
        self.sb_done = [set() for _ in range(nranks)]
        # A release decided in the cycle a tick lands is allowed
        self.prev_debt = [0] * nranks
        self.count = [0] * nranks
        self.issued_bank = 0
        self.pd = [False] * nranks
        self.sr = [False] * nranks
        self.srx_at = [None] * nranks
        self.srx_owed = [False] * nranks
        self.idle = [0] * nranks
        self.alert_high = [0] * nranks
        self.abo = None
        # Last RFM and last refresh or RFM of each rank: (issue cycle, end cycle),
        # and the last eight RFMs of each rank
        self.rfm_at = [(-1, -1)] * nranks
        self.rfm_all = [[] for _ in range(nranks)]
        self.busy_end = [-1] * nranks
        self.commit = 0
        self.catch_up = [False] * nranks
        self.enabled = False
        # The unit takes CTRL.REFSB_MODE one cycle after it changes, and each
        # rank follows it once its debt is paid
        self.refsb_mode = cfg.refsb_mode
        self.refsb_mode_next = cfg.refsb_mode
        self.mode = [cfg.refsb_mode] * nranks
        self.switches = [[] for _ in range(nranks)]
        self.stats = Stats(refs=[0] * nranks, ref_debt_at_issue=[[] for _ in range(nranks)],
                           min_debt=[0] * nranks, max_debt=[0] * nranks,
                           rfms=[0] * nranks)

    def error(self, cyc, msg):
        if len(self.errors) < 20:
            self.log.error("cycle %d: %s", cyc, msg)
        self.errors.append((cyc, msg))

    @staticmethod
    def restate(debt, to_refsb):
        """Credit (debt at or below zero) in the new mode: n REFab are 4n REFsb,
        m REFsb are floor(m / 4) REFab."""
        if to_refsb:
            return 4 * debt
        return -((-debt) // 4)

    def changing(self, r):
        return self.mode[r] != self.refsb_mode

    def level_set(self):
        cfg = replace(self.cfg, rfm_count=self.span_rfm_count)
        return {mode: (cfg.soft_level_in(mode), cfg.urgent_level_in(mode)) for mode in (0, 1)}

    def urgent_level(self, r):
        return self.levels[0][self.mode[r]][1]

    def soft_level(self, r):
        """Ahead of a mode change every owed refresh is soft."""
        if self.changing(r):
            return 1
        return self.levels[0][self.mode[r]][0]

    def soft_go(self, r):
        return self.debt[r] >= self.soft_level(r)

    def light(self, r):
        """A REFsb that closes only its bank index: catch-up, or soft below the urgent level."""
        if self.catching(r):
            return True
        return bool(self.mode[r]) and self.soft_go(r) and self.debt[r] < self.urgent_level(r)

    def critical_level(self, r):
        return self.cfg.critical_level_in(self.mode[r])

    # Refresh wants, from the specification
    def due(self, r):
        return self.debt[r] >= 1

    def pull_ok(self, r, demand):
        return not demand[r] and self.debt[r] > -self.cfg.ref_pullin

    def requestable(self, r, demand):
        """A due refresh waits for the soft level while the rank has traffic queued,
        except the one owed at SRX. A catch-up REFsb is urgent."""
        if self.pull_ok(r, demand):
            return True
        return self.due(r) and (not demand[r] or self.debt[r] >= self.urgent_level(r)
                                or self.catching(r) or self.srx_owed[r] or self.soft_go(r))

    def avail(self, r):
        return not self.pd[r] and not self.sr[r]

    def refresh_hold(self, r):
        """No refresh starts on a rank between an alert and its first RFM, except a
        critical one that a free rank takes first."""
        a = self.abo
        if a is None:
            return False
        return a.served[r] and not a.first_rfm[r] and not a.ref_first[r]

    def critical(self, r):
        return self.debt[r] >= self.critical_level(r)

    def ref_critical(self, r):
        return self.critical(r) and self.avail(r) and not self.commit

    def rfm_running(self, r, k):
        at, end = self.rfm_at[r]
        return at < k < end

    def counted_rfms(self, r, k):
        """RFMabs issued before cycle k that count toward an alert seen in cycle k:
        their tRFM had not ended when the device drove ALERT_n, ALERT_LAT cycles earlier."""
        driven = k - self.cfg.alert_lat
        return [(at, end) for at, end in self.rfm_all[r] if at < k and end > driven]

    def rfms_done(self):
        a = self.abo
        return all(a.rfm_done[r] >= self.cfg.rfm_num or not a.served[r] or self.sr[r]
                   for r in range(self.n))

    def abo_ready(self, k, alert_n):
        """Recovery complete: RFMs done, tRFM over, alert_n high since, and no
        critical refresh owed. The rest is paid after the release."""
        a = self.abo
        # With every rank in self-refresh there is no RFM to wait for
        none_served = not any(a.served[r] and not self.sr[r] for r in range(self.n))
        owed = any(self.ref_critical(r) and self.prev_debt[r] >= self.critical_level(r)
                   and a.served[r] for r in range(self.n))
        return (self.rfms_done() and a.high_since and alert_n
                and (a.last_issue >= 0 or none_served) and k >= a.rfm_end and not owed)

    def lat_exempt(self, r, abo_on):
        """Refreshes that never wait for latency-class reads."""
        return (self.debt[r] >= self.urgent_level(r) or self.critical(r) or self.srx_owed[r]
                or abo_on)

    def sb_left(self, r):
        return [i for i in range(4) if i not in self.sb_done[r]]

    def held(self, r, index, k, slack):
        """Bank index held for the rank's refresh in cycle k. The unit's claim may
        sit a cycle either side of ours, so `slack` -1 tells what must hold the
        refresh and +1 what may."""
        if self.claim_at[r] is None:
            return slack > 0
        if k <= self.claim_at[r] + max(slack, 0):
            return slack > 0
        return any(since is not None and since <= self.claim_at[r] + slack
                   for since in self.held_since[r][index::4])

    def lat_blocked(self, r, k, slack):
        """Below the urgent level, no index left in the set, or for a REFab no index
        at all, is free of the holders the refresh waits for."""
        indices = self.sb_left(r) if self.mode[r] else range(4)
        if self.mode[r]:
            return all(self.held(r, i, k, slack) for i in indices)
        return any(self.held(r, i, k, slack) for i in indices)

    def catching(self, r):
        return self.catch_up[r] and self.due(r)

    def step(self, k, inp, out):
        """Check cycle k. `inp` holds the inputs and the command issued in cycle k,
        `out` the unit's outputs in cycle k; state is that at the start of k."""
        cfg = self.cfg
        n = self.n
        demand = inp["demand"]
        closed = inp["closed"]
        cmd, rank = inp["cmd"], inp["rank"]
        enable = inp["enable"]
        alert_n = inp["alert_n"]
        lat_bank = inp.get("lat_bank", [0] * n)
        lat_left = inp.get("lat_left", [0] * n)
        commit = inp.get("commit_hold", 0)
        self.commit = commit

        self.refsb_mode = self.refsb_mode_next
        self.refsb_mode_next = cfg.refsb_mode
        self.levels = self.levels[1:] + [self.level_set()]
        self.span_rfm_count = cfg.rfm_count

        if not enable:
            self.enabled = False
            self.debt = [0] * n
            self.count = [0] * n
            self.catch_up = [False] * n
            self.claim_at = [None] * n
            self.sb_done = [set() for _ in range(n)]
            self.srx_owed = [False] * n
            self.mode = [self.refsb_mode] * n
            return
        self.enabled = True

        # ABO: a new alert
        a = self.abo
        new_alert = False
        if not alert_n:
            if a is None:
                new_alert = True
            elif self.rfms_done() and a.high_since:
                new_alert = True
        if new_alert:
            old = a
            if a is None:
                served = [not self.sr[r] for r in range(n)]
            else:
                served = a.served
            # RFMabs that count are the rank's first RFMs for the alert
            counted = [self.counted_rfms(r, k) if served[r] else [] for r in range(n)]
            running = [bool(counted[r]) for r in range(n)]
            self.abo = a = Abo(seen=k, served=served, rfm_done=[len(x) for x in counted],
                               first_rfm=list(running), ref_first=[False] * n,
                               ref_first_done=[False] * n, chained=old is not None,
                               no_drain=all(len(counted[r]) >= cfg.rfm_num for r in range(n) if served[r]))
            if any(running):
                a.last_issue = max(at for x in counted for at, _ in x)
                a.rfm_end = max(end for x in counted for _, end in x)
            if old is not None:
                # After the last RFM: a rank with a critical refresh that is not
                # refreshing takes it before its first RFM
                for r in range(n):
                    if not served[r] or self.sr[r] or running[r]:
                        continue
                    refreshing = k < self.busy_end[r] and not self.rfm_running(r, k)
                    if not refreshing and self.ref_critical(r):
                        a.ref_first[r] = True
            self.stats.alerts += 1

        # ABO gate, released only once recovery has completed
        if a is not None:
            ready = self.abo_ready(k, alert_n)
            if not ready:
                a.ready_since = -1
            elif a.ready_since < 0:
                a.ready_since = k
            if not all(out["abo_block_act"][r] for r in range(n)):
                if ready:
                    self.abo = a = None
                    self.stats.releases += 1
                else:
                    self.error(k, f"ACT gate open during an ABO recovery (alert_n {alert_n}, "
                                  f"seen {a.seen}, ready {ready}, high {a.high_since}, "
                                  f"done {self.rfms_done()}, end {a.rfm_end})")
            elif ready and k - a.ready_since > 3:
                self.error(k, "ACT gate still closed after recovery completed")
                a.ready_since = k
            if a is not None:
                if a.drain_end < 0 and not out["abo_col_allow"]:
                    a.drain_end = k
                    self.stats.drains.append(k - a.seen)
                if a.drain_end < 0 and k >= a.seen + cfg.drain_picks:
                    self.error(k, "column picks run past the ABO drain window")
                    a.drain_end = k
                # A column that stage 3 takes in cycle k is driven in cycle k + 1. A new
                # alert before ACTs resume, or one that finds every served rank in an
                # RFMab, finds no open row, so it has no window to check.
                if not (a.chained or a.no_drain):
                    drive = k < a.seen + cfg.drain_drives
                    for r in range(n):
                        if a.served[r] and out["abo_col_drive"][r] != drive:
                            self.error(k, f"rank {r} column drive {out['abo_col_drive'][r]}, the window "
                                          f"{'allows' if drive else 'has ended for'} a column in cycle {k + 1}")
                    if a.drive_end < 0 and not any(out["abo_col_drive"][r] for r in range(n) if a.served[r]):
                        a.drive_end = k
                        self.stats.drives.append(k - a.seen)
        elif not alert_n and not all(out["abo_block_act"]):
            self.error(k, "ACT gate open while alert_n is low")

        # Requests against the rules
        abo_on = a is not None and (k > a.seen or a.chained)

        def hold(r):
            return self.refresh_hold(r) or (a is not None and k == a.seen and not a.ref_first[r])

        def abo_wants(r):
            return self.critical(r)

        if out["ref_req_valid"]:
            r = out["ref_req_rank"]
            if r >= n:
                self.error(k, f"refresh request for missing rank {r}")
            else:
                if not self.avail(r):
                    self.error(k, f"refresh requested for rank {r} in power-down or self-refresh")
                if hold(r):
                    self.error(k, f"refresh requested for rank {r} between an alert and its first RFM")
                if abo_on and not abo_wants(r):
                    self.error(k, f"refresh requested for rank {r} during a recovery at debt {self.debt[r]}")
                if commit:
                    self.error(k, "refresh requested during a timing commit")
                if not (self.due(r) or self.pull_ok(r, demand)):
                    self.error(k, f"refresh requested for rank {r} at debt {self.debt[r]} "
                                  f"with demand {demand[r]}")
                want_cmd = ROW["REFSB"] if self.mode[r] and not abo_on else ROW["REFAB"]
                if out["ref_req_cmd"] != want_cmd:
                    self.error(k, f"refresh request type {out['ref_req_cmd']}")
                bank = out["ref_req_bank"]
                if want_cmd == ROW["REFSB"] and bank in self.sb_done[r]:
                    self.error(k, f"REFsb bank {bank} again in one set {sorted(self.sb_done[r])}")
                if not self.lat_exempt(r, abo_on):
                    if want_cmd == ROW["REFSB"] and self.held(r, bank, k, -1):
                        self.error(k, f"REFsb requested for rank {r} index {bank} while a "
                                      "latency-class read queued before it holds the index")
                    if want_cmd == ROW["REFAB"] and self.lat_blocked(r, k, -1):
                        self.error(k, f"REFab requested for rank {r} below the urgent level "
                                      "while a latency-class read queued before it waits")
                urgent = (self.debt[r] >= self.urgent_level(r) or self.catching(r) or abo_on
                          or self.soft_go(r) or (self.srx_owed[r] and self.due(r)))
                if demand[r] and not urgent and not self.srx_owed[r]:
                    self.error(k, f"refresh requested for rank {r} at debt {self.debt[r]} "
                                  "below the soft level, or at it with a latency-class read "
                                  "waiting, while traffic waits")
                if bool(out["ref_urgent"]) != urgent:
                    self.error(k, f"ref_urgent {out['ref_urgent']} at debt {self.debt[r]}, "
                                  f"catch-up {self.catching(r)}")
        elif out["ref_urgent"]:
            self.error(k, "ref_urgent without a request")

        any_want = False
        for r in range(n):
            if cmd in (ROW["REFAB"], ROW["REFSB"]) and rank == r:
                # The request drops in the cycle its refresh is issued
                continue
            urgent = self.debt[r] >= self.urgent_level(r)
            wants = self.requestable(r, demand)
            lat_free = self.lat_exempt(r, abo_on) or not self.lat_blocked(r, k, 1)
            if self.avail(r) and not hold(r) and wants and lat_free:
                any_want = True
            claimed = out["ref_block_act"][r] or out["ref_close"][r]
            if out["ref_block_act"][r] != out["ref_close"][r]:
                self.error(k, f"rank {r} refresh block and close differ")
            if abo_on:
                # Inside a recovery a refresh claims its rank, which the ABO has closed.
                # A REFab that the ABO requests itself goes under the ABO's claim.
                abo_refab = (out["abo_req_valid"] and out["abo_req_cmd"] == ROW["REFAB"]
                             and out["abo_req_rank"] == r and out["abo_close"][r])
                if claimed and not abo_wants(r):
                    self.error(k, f"rank {r} claimed during a recovery at debt {self.debt[r]}")
                if (self.avail(r) and not hold(r) and self.critical(r) and not commit
                        and not claimed and not abo_refab):
                    self.error(k, f"rank {r} critical at debt {self.debt[r]} during a recovery "
                                  "but not claimed")
            elif self.light(r):
                if claimed:
                    self.error(k, f"rank {r} claimed for a catch-up or soft REFsb")
            elif self.avail(r) and not hold(r) and urgent and not claimed:
                self.error(k, f"rank {r} urgent at debt {self.debt[r]} but not claimed")
            if claimed and not wants:
                self.error(k, f"rank {r} claimed with no refresh owed or pulled in")
            if claimed and not urgent and demand[r] and not self.srx_owed[r] and not self.soft_go(r):
                self.error(k, f"rank {r} claimed for a postponed refresh while traffic waits")
        # During an ABO the unit may hold pulled-in refreshes back. A refresh
        # issued in this cycle drops the request, and the other rank's request
        # follows a cycle later.
        issuing = cmd in (ROW["REFAB"], ROW["REFSB"])
        if any_want and not out["ref_req_valid"] and a is None and not commit and not issuing:
            self.error(k, "refresh wanted but not requested")
        if issuing and out["ref_req_valid"] and out["ref_req_rank"] == rank:
            self.error(k, f"refresh requested for rank {rank} again in the cycle its refresh issues")

        # Power-state requests
        if out["pwr_req_valid"]:
            r, c = out["pwr_req_rank"], out["pwr_req_cmd"]
            if c in (ROW["PDE"], ROW["SRE"]):
                if a is not None or not alert_n:
                    self.error(k, f"{ROW_NAME[c]} requested during an alert")
                if self.pd[r] or self.sr[r]:
                    self.error(k, f"{ROW_NAME[c]} requested for rank {r} already down")
            if c == ROW["PDE"]:
                if not cfg.pd_en or self.idle[r] < cfg.pd_idle_cyc:
                    self.error(k, f"PDE for rank {r} after {self.idle[r]} idle cycles")
                if self.due(r):
                    self.error(k, f"PDE for rank {r} with a refresh due")
            if c == ROW["SRE"]:
                if not cfg.sr_en or self.idle[r] < cfg.sr_idle_cyc:
                    self.error(k, f"SRE for rank {r} after {self.idle[r]} idle cycles")
                if self.debt[r] > 0:
                    self.error(k, f"SRE for rank {r} with debt {self.debt[r]}")
                if not closed[r]:
                    self.error(k, f"SRE for rank {r} with open banks")
                if self.alert_high[r] <= cfg.alert_lat:
                    self.error(k, f"SRE for rank {r} only {self.alert_high[r]} cycles after "
                                  "the last precharge or alert")
            # A commit lets a rank leave power-down only to close it or for an alert
            if commit and c in (ROW["PDE"], ROW["SRE"], ROW["SRX"]):
                self.error(k, f"{ROW_NAME[c]} requested for rank {r} during a timing commit")
            if commit and c == ROW["PDX"] and closed[r] and alert_n and a is None:
                self.error(k, f"PDX requested for closed rank {r} during a timing commit")
            if c == ROW["PDX"] and not self.pd[r]:
                self.error(k, f"PDX for rank {r} not in power-down")
            if c == ROW["SRX"] and not self.sr[r]:
                self.error(k, f"SRX for rank {r} not in self-refresh")

        # A refresh wanted in power-down, pulled in or owed, wakes the rank
        exit_requested = out["pwr_req_valid"] and out["pwr_req_cmd"] in (ROW["PDX"], ROW["SRX"])
        for r in range(n):
            waking = cmd == ROW["PDX"] and rank == r
            owes = self.due(r) or self.pull_ok(r, demand)
            if self.pd[r] and not waking and not exit_requested and ((owes and not commit) or (commit and not closed[r])):
                self.error(k, f"rank {r} in power-down at debt {self.debt[r]} with no exit requested")

        # RFM requests
        if out["abo_req_valid"]:
            r = out["abo_req_rank"]
            if a is None:
                self.error(k, "RFM requested with no alert")
            elif out["abo_req_cmd"] == ROW["REFAB"]:
                # With several ranks taking a REFab first, the ABO requests some of them
                if not a.ref_first[r] or sum(a.ref_first) + sum(a.ref_first_done) < 2:
                    self.error(k, f"ABO REFab requested for rank {r}, which takes no refresh first "
                                  "alongside another rank")
                elif not self.ref_critical(r):
                    self.error(k, f"ABO REFab requested for rank {r} at debt {self.debt[r]}")
            elif out["abo_req_cmd"] != ROW["RFMAB"]:
                self.error(k, f"ABO request type {out['abo_req_cmd']}")
            elif not a.served[r] or self.sr[r]:
                self.error(k, f"RFM requested for rank {r} in self-refresh")
            elif a.ref_first[r]:
                self.error(k, f"RFM requested for rank {r} ahead of its critical refresh")
            elif a.first_rfm[r] and self.ref_critical(r):
                self.error(k, f"RFM requested for rank {r} at critical debt {self.debt[r]}")

        # Commands issued in this cycle
        sr_before = list(self.sr)
        debt_before = list(self.debt)
        due_before = [self.due(r) for r in range(n)]
        catching_before = [self.catching(r) for r in range(n)]
        if cmd is not None:
            self.issued_bank = inp.get("bank", 0)
            self.issue(k, cmd, rank, inp.get("phase", 0), out)

        # alert_n high since the last RFM
        if a is not None and self.abo is a:
            if self.rfms_done() and k > a.last_issue and alert_n:
                a.high_since = True

        if out["abo_event"]:
            self.stats.events += 1
        if out["alert_stuck"]:
            self.stats.stuck_seen += 1

        # Catch-up: ranks served by the alert, from the cycle after it is seen
        # until their debt is paid
        a = self.abo
        abo_after = a is not None and (k >= a.seen or a.chained)
        for r in range(n):
            refreshed = cmd in (ROW["REFAB"], ROW["REFSB"]) and rank == r
            low = (self.requestable(r, demand) and not refreshed
                   and not self.lat_exempt(r, abo_after))
            if not low:
                self.claim_at[r] = None
            elif self.claim_at[r] is None:
                self.claim_at[r] = k
            for b in range(32):
                if not (lat_bank[r] >> b) & 1:
                    self.held_since[r][b] = None
                elif (lat_left[r] >> b) & 1 or self.held_since[r][b] is None:
                    self.held_since[r][b] = k
        for r in range(n):
            if not self.mode[r] or not due_before[r]:
                self.catch_up[r] = False
            elif a is not None and k > a.seen:
                self.catch_up[r] = a.served[r]

        # Timers and idle counters for the next cycle. A rank switches mode in a
        # cycle that starts with its debt at or below zero, and the switch
        # restarts its timer.
        self.prev_debt = list(self.debt)
        for r in range(n):
            if (self.changing(r) and debt_before[r] <= 0 and not sr_before[r]
                    and self.srx_at[r] != k):
                self.mode[r] = self.refsb_mode
                self.debt[r] = self.restate(self.debt[r], self.mode[r])
                self.count[r] = 0
                self.switches[r].append(k)
            elif self.srx_at[r] == k:
                self.debt[r] = 1
                self.count[r] = 0
                self.srx_at[r] = None
                self.srx_owed[r] = True
            elif not sr_before[r]:
                self.count[r] += 1
                if self.count[r] >= cfg.interval_in(self.mode[r]):
                    self.count[r] = 0
                    self.debt[r] += 1
            else:
                self.count[r] = 0
            self.stats.min_debt[r] = min(self.stats.min_debt[r], self.debt[r])
            self.stats.max_debt[r] = max(self.stats.max_debt[r], self.debt[r])
            if self.debt[r] > cfg.ref_postpone:
                self.error(k, f"rank {r} debt {self.debt[r]} above the postpone limit")
            self.idle[r] = 0 if demand[r] else self.idle[r] + 1
            if not alert_n or (cmd in (ROW["PRE"], ROW["PREAB"]) and rank == r):
                self.alert_high[r] = 0
            else:
                self.alert_high[r] += 1

    def issue(self, k, cmd, r, phase, out):
        cfg = self.cfg
        a = self.abo
        if cmd in (ROW["REFAB"], ROW["REFSB"]):
            if a is not None and k > a.seen and self.refresh_hold(r):
                self.error(k, f"refresh started on rank {r} before its first RFM")
            if a is not None and a.ref_first is not None:
                if a.ref_first[r]:
                    a.ref_first_done[r] = True
                a.ref_first[r] = False
            self.srx_owed[r] = False
            self.busy_end[r] = k + cycles(cfg.t_rfc if cmd == ROW["REFAB"] else cfg.t_rfcsb, phase)
            if cmd == ROW["REFSB"]:
                bank = self.issued_bank
                if bank in self.sb_done[r]:
                    self.error(k, f"REFsb to rank {r} index {bank} twice in one set")
                self.sb_done[r].add(bank)
                if len(self.sb_done[r]) == 4:
                    self.sb_done[r] = set()
            else:
                self.sb_done[r] = set()
            self.stats.ref_debt_at_issue[r].append(self.debt[r])
            # A refresh of the other kind, picked before a mode change, pays
            # what it covers: four REFsb for a REFab, nothing in REFab mode for a REFsb
            own = (cmd == ROW["REFSB"]) == bool(self.mode[r])
            if own:
                self.debt[r] -= 1
            elif self.mode[r]:
                self.debt[r] -= 4
            self.stats.refs[r] += 1
            if own and self.debt[r] < -cfg.ref_pullin:
                self.error(k, f"rank {r} pulled in to debt {self.debt[r]}, below -PULLIN")
        elif cmd == ROW["RFMAB"]:
            self.stats.rfms[r] += 1
            self.rfm_at[r] = (k, k + cycles(cfg.t_rfm, phase))
            self.rfm_all[r] = self.rfm_all[r][-7:] + [self.rfm_at[r]]
            if a is None:
                self.error(k, f"RFM on rank {r} outside an ABO")
                return
            if not a.served[r]:
                self.error(k, f"RFM on rank {r}, which was in self-refresh at the alert")
            if self.rfms_done():
                if not a.high_since and k >= a.last_issue + cfg.abo_stuck_cyc - 1:
                    a.rfm_done = [0] * self.n
                else:
                    self.error(k, f"extra RFM on rank {r}")
            if a.rfm_done[r] >= cfg.rfm_num:
                self.error(k, f"extra RFM on rank {r}")
            a.rfm_done[r] += 1
            a.first_rfm[r] = True
            a.last_issue = k
            a.rfm_end = self.rfm_at[r][1]
            self.busy_end[r] = a.rfm_end
            a.high_since = False
            served = [x for x in range(self.n) if a.served[x] and not self.sr[x]]
            if len(served) > 1:
                spread = max(a.rfm_done[x] for x in served) - min(a.rfm_done[x] for x in served)
                if spread > 1:
                    self.error(k, f"RFMs not interleaved: {a.rfm_done}")
        elif cmd == ROW["PDE"]:
            self.pd[r] = True
        elif cmd == ROW["PDX"]:
            self.pd[r] = False
        elif cmd == ROW["SRE"]:
            self.sr[r] = True
            # An SRE picked before the alert was seen is driven up to two cycles later
            if a is not None and k > a.seen + 2:
                self.error(k, f"SRE on rank {r} during an ABO")
        elif cmd == ROW["SRX"]:
            self.sr[r] = False
            # The timer restarts and one refresh is owed one cycle after the
            # rank leaves self-refresh
            self.srx_at[r] = k + 1
