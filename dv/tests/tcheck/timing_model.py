"""Reference model of the command timing rules, written from the specification's timing table.

Times are absolute tCK (8 * cycle + phase). The model keeps a window of recent
commands and finds the earliest time of a command as the largest
(source time + rule) over every source the table names, so it shares no
structure with the counter-based RTL.
"""

from dataclasses import dataclass

PHASES = 8
BANK_GROUPS = 8
BANKS_PER_GROUP = 4
BANKS_PER_RANK = BANK_GROUPS * BANKS_PER_GROUP

TIMING_FIELDS = [
    "t_rcd", "t_rp", "t_ras", "t_rc", "t_rtp", "t_wrp", "t_rrd_s", "t_rrd_l", "t_faw",
    "t_ccd_s_rd", "t_ccd_l_rd", "t_ccd_s_wr", "t_ccd_l_wr", "t_wtr_s", "t_wtr_l", "t_rtw",
    "t_rank", "t_rfc", "t_rfcsb", "t_rfm", "t_xp", "t_xs", "t_mrw", "t_mrd", "t_pd", "t_csr",
]
TIMING_WIDTH = {name: 12 for name in TIMING_FIELDS}
TIMING_WIDTH.update({"t_refi_cyc": 16, "t_refisb_cyc": 16})

RESET_TIMING = dict(
    t_rcd=52, t_rp=116, t_ras=52, t_rc=167, t_rtp=16, t_wrp=90, t_rrd_s=8, t_rrd_l=16,
    t_faw=32, t_ccd_s_rd=8, t_ccd_l_rd=16, t_ccd_s_wr=8, t_ccd_l_wr=32, t_wtr_s=66,
    t_wtr_l=90, t_rtw=16, t_rank=12, t_rfc=512, t_rfcsb=416, t_rfm=1120, t_xp=24,
    t_xs=544, t_mrw=16, t_mrd=45, t_pd=24, t_csr=48, t_refi_cyc=780, t_refisb_cyc=195,
)

# Row command codes and column command codes of the command-slot interface
ROW_CODES = dict(ACT=0, PRE=1, PREAB=2, REFAB=3, REFSB=4, RFMAB=5, MRW=6, PDE=7, PDX=8, SRE=9, SRX=10)
COL_CODES = dict(RD=0, WR=1, MRR=2)
LONG = {"ACT", "MRW", "RD", "WR", "MRR"}
COLUMN = {"RD", "WR", "MRR"}

# Rank-level commands in the order the checker reports them
RANK_CMDS = ["PREAB", "REFAB", "REFSB0", "REFSB1", "REFSB2", "REFSB3", "RFMAB", "MRW", "MRR",
             "PDE", "PDX", "SRE", "SRX"]


def pack_timing(timing):
    """Pack a timing dict into the vt_timing_t bit vector (first field highest)."""
    value = 0
    for name in TIMING_FIELDS + ["t_refi_cyc", "t_refisb_cyc"]:
        width = TIMING_WIDTH[name]
        value = (value << width) | (timing.get(name, 0) & ((1 << width) - 1))
    return value


@dataclass
class Cmd:
    kind: str
    rank: int
    bg: int = 0
    bank: int = 0
    time: int = 0

    def same_bank(self, other):
        return self.rank == other.rank and self.bg == other.bg and self.bank == other.bank


def separations(src, dst, t):
    """Every (rule, tCK) from command src to command dst, as the timing table reads."""
    rules = []
    same_rank = src.rank == dst.rank
    s, d = src.kind, dst.kind
    d_read = d in ("RD", "MRR")
    s_read = s in ("RD", "MRR")
    # Rank-wide waits after REFab, RFMab, PDX, SRX and MRW
    if same_rank:
        if s == "REFAB":
            rules.append(("tRFC", t["t_rfc"]))
        if s == "RFMAB":
            rules.append(("tRFM", t["t_rfm"]))
        if s == "PDX":
            rules.append(("tXP", t["t_xp"]))
        if s == "SRX":
            rules.append(("tXS", t["t_xs"]))
        if s == "MRW":
            if d in ("MRW", "MRR"):
                rules.append(("tMRW", t["t_mrw"]))
            else:
                rules.append(("tMRD", t["t_mrd"]))
        if s == "PDE" and d == "PDX":
            rules.append(("tPD", t["t_pd"]))
        if s == "SRE" and d == "SRX":
            rules.append(("tCSR", t["t_csr"]))
    # Bank rules
    if s == "ACT" and same_rank:
        if d == "ACT" and src.same_bank(dst):
            rules.append(("tRC", t["t_rc"]))
        if d == "ACT":
            rules.append(("tRRD_L", t["t_rrd_l"]) if src.bg == dst.bg else ("tRRD_S", t["t_rrd_s"]))
        if d in ("RD", "WR") and src.same_bank(dst):
            rules.append(("tRCD", t["t_rcd"]))
        if d == "PRE" and src.same_bank(dst):
            rules.append(("tRAS", t["t_ras"]))
        if d == "PREAB":
            rules.append(("tRAS_PREAB", t["t_ras"]))
    if s == "PRE" and same_rank:
        if d == "ACT" and src.same_bank(dst):
            rules.append(("tRP", t["t_rp"]))
        if d in ("REFAB", "RFMAB", "SRE", "MRW", "PDE"):
            rules.append(("tRP_RANK", t["t_rp"]))
        if d == "REFSB" and src.bank == dst.bank:
            rules.append(("tRP_REFSB", t["t_rp"]))
    if s == "PREAB" and same_rank:
        if d == "ACT":
            rules.append(("tRP_PREAB", t["t_rp"]))
        if d in ("REFAB", "RFMAB", "SRE", "REFSB", "MRW", "PDE"):
            rules.append(("tRP_RANK", t["t_rp"]))
    if s == "REFSB" and same_rank:
        if d == "ACT" and dst.bank == src.bank:
            rules.append(("tRFCSB_ACT", t["t_rfcsb"]))
        if d == "REFSB":
            rules.append(("tRFCSB_REF", t["t_rfcsb"]))
    # Column to precharge
    if s == "RD" and same_rank:
        if d == "PRE" and src.same_bank(dst):
            rules.append(("tRTP", t["t_rtp"]))
        if d == "PREAB":
            rules.append(("tRTP", t["t_rtp"]))
    if s == "WR" and same_rank:
        if d == "PRE" and src.same_bank(dst):
            rules.append(("tWRP", t["t_wrp"]))
        if d == "PREAB":
            rules.append(("tWRP", t["t_wrp"]))
    # Column to column
    if s in COLUMN and d in COLUMN:
        if not same_rank:
            rules.append(("tRANK", t["t_rank"]))
        if s_read and d == "WR":
            rules.append(("tRTW", t["t_rtw"]))
        if same_rank:
            same_bg = src.bg == dst.bg
            if s_read and d_read:
                rules.append(("tCCD_L_RD", t["t_ccd_l_rd"]) if same_bg else ("tCCD_S_RD", t["t_ccd_s_rd"]))
            if s == "WR" and d == "WR":
                rules.append(("tCCD_L_WR", t["t_ccd_l_wr"]) if same_bg else ("tCCD_S_WR", t["t_ccd_s_wr"]))
            if s == "WR" and d_read:
                rules.append(("tWTR_L", t["t_wtr_l"]) if same_bg else ("tWTR_S", t["t_wtr_s"]))
    return rules


def key(cmd):
    return cmd.kind, cmd.rank, cmd.bg, cmd.bank


def targets(ranks):
    """Every command the checker reports a look-ahead for."""
    cmds = []
    for rank in range(ranks):
        for bg in range(BANK_GROUPS):
            for bank in range(BANKS_PER_GROUP):
                cmds += [Cmd(kind, rank, bg, bank) for kind in ("ACT", "PRE", "RD", "WR")]
        for name in RANK_CMDS:
            if name.startswith("REFSB"):
                cmds.append(Cmd("REFSB", rank, 0, int(name[-1])))
            else:
                cmds.append(Cmd(name, rank))
    return cmds


class TimingModel:
    def __init__(self, ranks, timing):
        self.ranks = ranks
        self.t = dict(timing)
        self.window = max(self.t[name] for name in TIMING_FIELDS) + 2 * PHASES
        self.history = []
        self.acts = [[] for _ in range(ranks)]
        self.power_down = [False] * ranks
        self.self_refresh = [False] * ranks
        self.busy0_cycle = None

        # Rule lookups, filled as command pairs turn up
        self.rules = {}
        self.targets = targets(ranks)
        self.effects = {}

        # The largest (source time + rule) per target over every command issued.
        # A command that has left the window can only bound times before the
        # current cycle, so remaining() reads this instead of scanning the
        # window and gets the same answer.
        self.latest = {key(cmd): 0 for cmd in self.targets}

    def rules_between(self, src, dst):
        pair = key(src), key(dst)
        rules = self.rules.get(pair)
        if rules is None:
            rules = self.rules[pair] = separations(src, dst, self.t)
        return rules

    def issue(self, cmd):
        self.history.append(cmd)
        if cmd.kind == "ACT":
            self.acts[cmd.rank] = (self.acts[cmd.rank] + [cmd.time])[-4:]
        if cmd.kind == "PDE":
            self.power_down[cmd.rank] = True
        if cmd.kind == "PDX":
            self.power_down[cmd.rank] = False
        if cmd.kind == "SRE":
            self.self_refresh[cmd.rank] = True
        if cmd.kind == "SRX":
            self.self_refresh[cmd.rank] = False
        if cmd.kind in LONG and cmd.time % PHASES == PHASES - 1:
            self.busy0_cycle = cmd.time // PHASES + 1

        # Push the source's rules onto every target
        source = key(cmd)
        effects = self.effects.get(source)
        if effects is None:
            effects = []
            for dst in self.targets:
                rules = self.rules_between(cmd, dst)
                if rules:
                    effects.append((key(dst), max(value for _, value in rules)))
            self.effects[source] = effects
        latest = self.latest
        for target, value in effects:
            if cmd.time + value > latest[target]:
                latest[target] = cmd.time + value

    def end_cycle(self, cycle):
        horizon = PHASES * (cycle + 1) - self.window
        self.history = [c for c in self.history if c.time >= horizon]

    def legal_state(self, dst):
        pd, sr = self.power_down[dst.rank], self.self_refresh[dst.rank]
        if dst.kind == "PDX":
            return pd
        if dst.kind == "SRX":
            return sr
        return not pd and not sr

    def earliest(self, dst, cycle):
        """Earliest tCK for dst and the rules that set it; None when the power state forbids it."""
        if not self.legal_state(dst):
            return None, []
        best, names = 0, []
        candidates = []
        for src in self.history:
            for name, value in self.rules_between(src, dst):
                candidates.append((src.time + value, name))
        if dst.kind == "ACT" and len(self.acts[dst.rank]) == 4:
            candidates.append((self.acts[dst.rank][0] + self.t["t_faw"], "tFAW"))
        if self.busy0_cycle == cycle:
            candidates.append((PHASES * cycle + 1, "CA"))
        for time, name in candidates:
            if time > best:
                best, names = time, [name]
            elif time == best and time > 0:
                names.append(name)
        return best, names

    def remaining(self, dst, cycle, limit=63):
        """tCK left from the start of cycle, saturated like the checker's look-ahead."""
        if not self.legal_state(dst):
            return limit
        time = self.latest.get(key(dst))
        if time is None:
            time, _ = self.earliest(dst, cycle)
        else:
            if dst.kind == "ACT" and len(self.acts[dst.rank]) == 4:
                time = max(time, self.acts[dst.rank][0] + self.t["t_faw"])
            if self.busy0_cycle == cycle:
                time = max(time, PHASES * cycle + 1)
        return min(max(time - PHASES * cycle, 0), limit)

    def faw_remaining(self, rank, index, cycle, limit=63):
        acts = list(reversed(self.acts[rank]))
        if index >= len(acts):
            return 0
        return min(max(acts[index] + self.t["t_faw"] - PHASES * cycle, 0), limit)


def pair_legal(row, col):
    """Same-cycle rules for a row and a column command (None when absent)."""
    if row is None or col is None:
        return True
    row_len = 2 if row.kind in LONG else 1
    rs, cs = row.time % PHASES, col.time % PHASES
    if rs < cs + 2 and cs < rs + row_len:
        return False
    if row.rank == col.rank and row.kind not in ("ACT", "PRE"):
        return False
    if row.kind == "PRE" and row.same_bank(col):
        return False
    return True
