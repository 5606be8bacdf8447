"""DDR5 subchannel model: command decode, timing checks, PRAC, refresh debt and line storage."""

import re
from collections import deque
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "vt_dmc_regs.h"

ROW_COMMANDS = {
    0: "ACT", 1: "PRE", 2: "PREab", 3: "REFab", 4: "REFsb", 5: "RFMab",
    6: "MRW", 7: "PDE", 8: "PDX", 9: "SRE", 10: "SRX",
}
COLUMN_COMMANDS = {0: "RD", 1: "WR", 2: "MRR"}
TWO_TCK = {"ACT", "MRW", "RD", "WR", "MRR"}

BANK_GROUPS = 8
BANKS_PER_GROUP = 4
BANKS = BANK_GROUPS * BANKS_PER_GROUP

# ABO reaction window, 180 ns at tCK = 0.3125 ns
ABO_WINDOW_TCK = 576
ALERT_THRESHOLD_DEFAULT = 1 << 30

# ACTs already past the pick may still be driven this many cycles after the
# controller first sees ALERT_n low
ABO_ACT_DRAIN = 4

# An SRE picked before the alert was seen may still be driven this many
# cycles after the controller first sees ALERT_n low
SRE_AFTER_ALERT = 2

# Cycles the refresh timer may restart after the SRX reaches the slots
SRX_TIMER_SLACK = 2

# A refresh of the old kind picked before a change of CTRL.REFSB_MODE reached
# the controller may still reach the slots this many cycles after the
# rank switched modes
MODE_CHANGE_SLACK = 24

# The controller's refresh timers may run a few cycles ahead of or behind the
# model's, and a register write reaches the controller a few cycles after the
# model sees it. A change this close to a debt increment may therefore meet one
# owed refresh more or less in the controller than in the model. One more
# refresh of the old kind may follow the switch within the urgent latency, or
# the rank may switch without paying the refresh of that increment.
TIMER_SKEW = 32
URGENT_LATENCY = 48

# A REFab in REFsb mode belongs to an ABO recovery until the first ACT after
# the release, or at most this many cycles past T_RFC after it
RECOVERY_REFRESH_SLACK = 16

TIMING_NAMES = (
    "T_RCD", "T_RP", "T_RAS", "T_RC", "T_RTP", "T_WRP", "T_RRD_S", "T_RRD_L",
    "T_FAW", "T_CCD_S_RD", "T_CCD_L_RD", "T_CCD_S_WR", "T_CCD_L_WR",
    "T_WTR_S", "T_WTR_L", "T_RTW", "T_RANK", "T_RFC", "T_RFCSB", "T_RFM",
    "T_XP", "T_XS", "T_MRW", "T_MRD", "T_PD", "T_CSR", "T_REFI", "T_REFISB",
)


def read_register_header(path=HEADER):
    """Evaluate every `#define` of the register header into a dict.

    Keys are the macro names with and without the VT_ prefix. Function-like
    macros such as VT_QOS_BASE(n) become Python functions.
    """
    text = re.sub(r"/\*.*?\*/", "", Path(path).read_text(), flags=re.S)
    names = {"__builtins__": {}}
    pattern = re.compile(r"^#define\s+(\w+)(\((\w+)\))?\s+(.+?)\s*$")
    for line in text.splitlines():
        match = pattern.match(line.strip())
        if not match:
            continue
        name, _, argument, body = match.groups()
        body = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU][lL]*\b", r"\1", body)
        if argument:
            names[name] = eval(f"lambda {argument}: {body}", names)
        else:
            names[name] = eval(body, names)
    del names["__builtins__"]
    regs = dict(names)
    for name, value in names.items():
        if name.startswith("VT_"):
            regs[name[3:]] = value
    return regs


REGS = read_register_header()
TIMING_RESET = {name: REGS[name + "_RESET"] for name in TIMING_NAMES}


# Hsiao (72,64) code of the specification's ECC section

def _hsiao_columns():
    three = [v for v in range(256) if bin(v).count("1") == 3]
    five = [v for v in range(256) if bin(v).count("1") == 5]
    return three + five[:8]


HSIAO_COLUMNS = _hsiao_columns()


def _byte_check_table(position):
    """Check bits contributed by each value of data byte `position`."""
    table = []
    for value in range(256):
        check = 0
        for bit in range(8):
            if (value >> bit) & 1:
                check ^= HSIAO_COLUMNS[8 * position + bit]
        table.append(check)
    return table


_BYTE_CHECK = [_byte_check_table(position) for position in range(8)]
_COLUMN_TO_BIT = {column: ("data", i) for i, column in enumerate(HSIAO_COLUMNS)}
_COLUMN_TO_BIT.update({1 << j: ("check", j) for j in range(8)})


def check_byte(word):
    """Check bits of one 64-bit data word."""
    check = 0
    for position in range(8):
        check ^= _BYTE_CHECK[position][(word >> (8 * position)) & 0xFF]
    return check


def encode_line(data):
    """ECC lanes (128 bits) of a 512-bit line; odd beats carry zero."""
    lanes = 0
    for k in range(8):
        lanes |= check_byte((data >> (64 * k)) & ((1 << 64) - 1)) << (16 * k)
    return lanes


def critical_level(postpone, refsb):
    """Critical debt of the Refresh level table, in refreshes of the mode."""
    return max(postpone - (2 if refsb else 1), 1)


def decode_line(data, lanes):
    """Return (status, syndrome, corrected data) as the specification's ECC table."""
    worst = "clean"
    syndrome = 0
    corrected = data
    for k in range(8):
        word = (data >> (64 * k)) & ((1 << 64) - 1)
        received = (lanes >> (16 * k)) & 0xFF
        code_syndrome = received ^ check_byte(word)
        syndrome |= code_syndrome << (8 * k)
        if code_syndrome == 0:
            continue
        hit = _COLUMN_TO_BIT.get(code_syndrome)
        if hit is None:
            worst = "uncorrectable"
            continue
        if worst == "clean":
            worst = "corrected"
        if hit[0] == "data":
            corrected ^= 1 << (64 * k + hit[1])
    return worst, syndrome, corrected


# Address map of the specification

def decode_address(address, build, hash_en):
    """Map an AXI byte address to (subchannel, rank, bg, bank, row, col)."""
    if build == "large":
        subchannel = (address >> 6) & 1
        bg = (address >> 7) & 7
        col = (address >> 10) & 63
        bank = (address >> 16) & 3
        rank = (address >> 18) & 1
        row = (address >> 19) & 0xFFFF
    else:
        subchannel = 0
        bg = (address >> 6) & 7
        col = (address >> 9) & 63
        bank = (address >> 15) & 3
        rank = 0
        row = (address >> 17) & 0xFFFF
    if hash_en:
        bg ^= row & 7
        bank ^= (row >> 3) & 3
    return subchannel, rank, bg, bank, row, col


def log_address(rank, bg, bank, row, col):
    """ECC_CE_ADDR / ECC_UE_ADDR bits 27:0 of a line."""
    return (rank << 27) | (bg << 24) | (bank << 22) | (row << 6) | col


class Command:
    """One decoded command at tCK resolution."""

    __slots__ = ("cycle", "phase", "time", "name", "rank", "bg", "bank", "addr")

    def __init__(self, cycle, phase, name, rank, bg=0, bank=0, addr=0):
        self.cycle = cycle
        self.phase = phase
        self.time = 8 * cycle + phase
        self.name = name
        self.rank = rank
        self.bg = bg
        self.bank = bank
        self.addr = addr

    @property
    def bank_id(self):
        return self.bg * BANKS_PER_GROUP + self.bank

    def __repr__(self):
        where = f"r{self.rank}"
        if self.name in ("ACT", "PRE", "RD", "WR"):
            where += f" bg{self.bg} b{self.bank}"
        elif self.name == "REFsb":
            where += f" idx{self.bank}"
        if self.name == "ACT":
            where += f" row 0x{self.addr:x}"
        elif self.name in ("RD", "WR", "MRR"):
            where += f" col 0x{self.addr:x}"
        elif self.name == "MRW":
            where += f" MA 0x{self.addr >> 8:02x} OP 0x{self.addr & 0xFF:02x}"
        return f"{self.name} {where} @{self.time} (cycle {self.cycle}.{self.phase})"


class Violation:
    """A broken rule, with both commands where there are two."""

    __slots__ = ("time", "subchannel", "rule", "first", "second", "detail")

    def __init__(self, time, subchannel, rule, first, second, detail=""):
        self.time = time
        self.subchannel = subchannel
        self.rule = rule
        self.first = first
        self.second = second
        self.detail = detail

    def __repr__(self):
        text = f"sc{self.subchannel} t={self.time} {self.rule}: {self.second}"
        if self.first is not None:
            text += f" after {self.first}"
        if self.detail:
            text += f" ({self.detail})"
        return text


class Line:
    """Stored burst: 512 data bits and 128 ECC lane bits; None until the write data arrives."""

    __slots__ = ("data", "ecc")

    def __init__(self, data=None, ecc=None):
        self.data = data
        self.ecc = ecc


class ModeChange:
    """A change of CTRL.REFSB_MODE as one rank sees it: the debt it owed then and when it switched."""

    __slots__ = ("cycle", "to_refsb", "debt", "in_self_refresh", "switched", "old_kind_paid", "increment_dropped")

    def __init__(self, cycle, to_refsb, debt, in_self_refresh):
        self.cycle = cycle
        self.to_refsb = to_refsb
        self.debt = debt
        self.in_self_refresh = in_self_refresh
        self.switched = None
        self.old_kind_paid = 0
        self.increment_dropped = False

    def __repr__(self):
        kinds = "REFab to REFsb" if self.to_refsb else "REFsb to REFab"
        return (f"{kinds} at cycle {self.cycle}, debt {self.debt}, switched at {self.switched}, "
                f"{self.old_kind_paid} refreshes of the old kind")


class Rank:
    """State of one rank: banks, last commands, PRAC counters, refresh debt."""

    def __init__(self):
        self.open_row = [None] * BANKS
        self.opened_by = [None] * BANKS
        self.mode = "active"
        self.last = {}
        self.last_bank = [dict() for _ in range(BANKS)]
        self.last_bg = [dict() for _ in range(BANK_GROUPS)]
        self.last_refsb = [None] * BANKS_PER_GROUP
        self.last_pre_any = None
        self.last_column = None
        self.faw = deque(maxlen=4)
        self.counters = [dict() for _ in range(BANKS)]
        self.mr = {}
        self.mrw_log = []

        self.refresh_started = False
        self.refsb = False
        self.switch_pending = False
        self.switched_from = None
        self.near_increment = False
        self.after_increment = False
        self.extra_old_kind = None
        self.late_increment = None
        self.mode_changes = []
        self.debt = 0
        self.next_due = 0
        self.debt_max = 0
        self.debt_min = 0
        self.over_limit = False
        self.refsb_done = set()
        self.refresh_log = []
        self.pd_log = []
        self.sr_log = []

    def any_open(self):
        for bank_id, row in enumerate(self.open_row):
            if row is not None:
                return bank_id
        return None


def rfm_counts_for_alert(rfm, alert_cycle, t_rfm):
    """True when an RFMab counts for an alert the device drives in `alert_cycle`.

    It counts unless its T_RFM ended before that cycle, so one still in
    progress in the cycle counts, as does one that starts later.
    """
    return rfm.time + t_rfm > 8 * alert_cycle


class Alert:
    """One ALERT_n assertion and the ABO recovery that answers it."""

    def __init__(self, cycle, ranks, gate_cycle, previous=None):
        self.cycle = cycle
        self.previous = previous
        self.deadline = 8 * cycle + ABO_WINDOW_TCK
        self.gate_cycle = gate_cycle
        self.ranks = ranks
        self.rfms = {rank: 0 for rank in ranks}
        self.first_rfm = {rank: None for rank in ranks}
        self.running_rfm = {}
        self.acts_rank = {rank: 0 for rank in ranks}
        self.acts_bank = {rank: [0] * BANKS for rank in ranks}
        self.last_rfm = None
        self.release = None
        self.late_reported = False
        self.forced = False
        self.stuck_until = None
        self.high_cycle = None
        self.first_act = None
        self.critical_at_release = None
        self.taken_first = set()

    def rfms_done(self, needed):
        return all(self.rfms[rank] >= needed for rank in self.ranks)


class Ddr5Subchannel:
    """Every rank of one DDR5 subchannel behind the command-slot interface.

    `step` takes one clk cycle of row and column slots and returns the data
    events for the PHY model. Rules are checked with the timing values the test
    programmed, and every broken rule is appended to `violations`.
    """

    def __init__(self, index=0, ranks=1, timing=None):
        self.index = index
        self.rank_count = ranks
        self.timing = dict(TIMING_RESET)
        if timing:
            self.timing.update(timing)
        self.previous_timing = None
        self.postpone = REGS["REF_CFG_RESET"] & 0xF
        self.pullin = (REGS["REF_CFG_RESET"] >> 4) & 0xF
        self.refsb_mode = False
        self.check_kind = False
        self.alert_threshold = ALERT_THRESHOLD_DEFAULT
        self.rfm_per_alert = 2
        self.alert_latency = (REGS["PHY_CFG_RESET"] >> 16) & 0xF
        self.act_drain = ABO_ACT_DRAIN
        self.violations = []
        self.abo_max_rank = [0] * ranks
        self.abo_max_bank = [0] * ranks
        self.alerts = []
        self.cover = None
        self.reset()

    # Configuration

    def reset(self):
        """dram_reset_n low: every state and every stored line is lost."""
        self.ranks = [Rank() for _ in range(self.rank_count)]
        self.lines = {}
        self.damaged = set()
        self.ca_busy_end = -1
        self._ca_owner = None
        self.last_read = None
        self.alert_n = 1
        self.alert = None
        self.alert_hold = 0
        self._alert_request = False
        self.cycle = 0

    def set_timing(self, values, transition=False):
        """Program timing values; during a commit each rule takes the smaller of old and new."""
        self.previous_timing = dict(self.timing) if transition else None
        self.timing.update(values)

    def end_transition(self):
        self.previous_timing = None

    def t(self, name):
        value = self.timing[name]
        if self.previous_timing is not None:
            value = min(value, self.previous_timing[name])
        return value

    def refresh_unit(self, rank=None):
        """Debt units per refresh of the mode in force: one bank index is one unit."""
        refsb = self.refsb_mode if rank is None or not rank.refresh_started else rank.refsb
        return 1 if refsb else BANKS_PER_GROUP

    def refresh_interval(self, rank=None):
        refsb = self.refsb_mode if rank is None or not rank.refresh_started else rank.refsb
        return self.timing["T_REFISB"] if refsb else self.timing["T_REFI"]

    def set_refsb_mode(self, refsb_mode, cycle):
        """A change of CTRL.REFSB_MODE: each rank first pays what it owes in the old mode.

        A rank with debt keeps its timer and takes refreshes of the old kind
        until the debt is paid, and then switches. A rank without debt
        switches at once. A rank in self-refresh switches after the refresh it
        owes at SRX.
        """
        if refsb_mode == self.refsb_mode:
            return
        self.refsb_mode = refsb_mode
        for rank in self.ranks:
            if not rank.refresh_started:
                continue
            rank.late_increment = None
            if rank.refsb == refsb_mode:
                rank.switch_pending = False
                continue
            change = ModeChange(cycle, refsb_mode, rank.debt / self.refresh_unit(rank), rank.mode == "sr")
            rank.mode_changes.append(change)
            if self.cover is not None:
                self.cover.refresh_mode_change(change)
            unit = self.refresh_unit(rank)
            since = cycle - (rank.next_due - self.refresh_interval(rank))
            rank.near_increment = rank.mode != "sr" and rank.next_due - cycle <= TIMER_SKEW
            rank.after_increment = rank.mode != "sr" and 0 < rank.debt <= unit and since <= TIMER_SKEW
            if rank.mode == "sr" or rank.debt > 0:
                rank.switch_pending = True
            else:
                self._switch_mode(rank, cycle)

    def _switch_mode(self, rank, cycle):
        """Timer restart with the new interval and the credit restated in the new mode."""
        if rank.refsb and rank.debt < 0:
            rank.debt = -BANKS_PER_GROUP * (-rank.debt // BANKS_PER_GROUP)
        old_kind = "REFsb" if rank.refsb else "REFab"
        rank.switched_from = (old_kind, cycle)
        rank.extra_old_kind = None
        if rank.near_increment:
            latest = max(cycle, rank.next_due) + self.t("T_RFC") // 8 + URGENT_LATENCY
            rank.extra_old_kind = (old_kind, latest)
        rank.refsb = self.refsb_mode
        rank.switch_pending = False
        rank.next_due = cycle + self.refresh_interval(rank)
        rank.mode_changes[-1].switched = cycle

    def start_refresh(self, cycle):
        """Start the debt timers no later than the controller's own timers start.

        The kind of each refresh is checked from then on.
        """
        self.check_kind = True
        for rank in self.ranks:
            if not rank.refresh_started:
                self._start_timer(rank, cycle)

    def _start_timer(self, rank, cycle):
        rank.refresh_started = True
        rank.refsb = self.refsb_mode
        rank.next_due = cycle + self.refresh_interval(rank)

    def debt(self, rank):
        """Debt of a rank in refreshes of the mode in force for it."""
        rank = self.ranks[rank]
        return rank.debt / self.refresh_unit(rank)

    # Stored data

    def line(self, rank, bg, bank, row, col):
        return self.lines.get((rank, bg, bank, row, col))

    def inject_error(self, rank, bg, bank, row, col, data_bits=(), check_bits=()):
        """Flip data bits (0 to 511) and check bits ((codeword, bit)) of a stored line."""
        key = (rank, bg, bank, row, col)
        old = self.lines.get(key) or Line(0, 0)
        data = old.data or 0
        ecc = old.ecc or 0
        for bit in data_bits:
            data ^= 1 << bit
        for codeword, bit in check_bits:
            ecc ^= 1 << (16 * codeword + bit)
        line = Line(data, ecc)
        self.lines[key] = line
        self.damaged.add(line)

    # Per-cycle entry

    def step(self, cycle, row=None, column=None):
        """Decode one cycle of slots, each (code, rank, bg, bank, addr, phase) or None."""
        self.cycle = cycle
        if row is None and column is None:
            self._tick(cycle)
            self._alert_tick(cycle)
            return []
        commands = []
        if row is not None:
            name = ROW_COMMANDS.get(row[0])
            command = Command(cycle, row[5], name or f"row{row[0]}", row[1], row[2], row[3], row[4])
            if name is None:
                self._violate("bad_command", None, command)
            else:
                commands.append(command)
        if column is not None:
            name = COLUMN_COMMANDS.get(column[0])
            command = Command(cycle, column[5], name or f"col{column[0]}", column[1], column[2], column[3], column[4])
            if name is None:
                self._violate("bad_command", None, command)
            else:
                commands.append(command)

        if len(commands) == 2:
            self._check_pair(commands[0], commands[1])
        commands.sort(key=lambda c: c.phase)

        events = []
        for command in commands:
            self._check_ca(command)
            if command.rank >= self.rank_count:
                self._violate("rank_range", None, command)
                continue
            event = self._execute(command)
            if event is not None:
                events.append(event)
        self._tick(cycle)
        self._alert_tick(cycle)
        return events

    def idle_in_reset(self, cycle, row_valid, column_valid):
        """A cycle with dram_reset_n low: the device is in reset and takes no command."""
        self.cycle = cycle
        if row_valid or column_valid:
            self._violate("command_in_reset", None, Command(cycle, 0, "command", 0))

    # Checks shared by every command

    def _violate(self, rule, first, second, detail=""):
        self.violations.append(Violation(second.time, self.index, rule, first, second, detail))

    def _need(self, rule, first, second, minimum):
        if first is not None and second.time - first.time < minimum:
            self._violate(rule, first, second, f"{second.time - first.time} < {minimum} tCK")

    def _check_ca(self, command):
        length = 2 if command.name in TWO_TCK else 1
        if command.time <= self.ca_busy_end:
            self._violate("ca_overlap", self._ca_owner, command)
        if command.time + length - 1 > self.ca_busy_end:
            self.ca_busy_end = command.time + length - 1
            self._ca_owner = command

    def _check_pair(self, row, column):
        if column.name not in ("RD", "WR") or row.rank != column.rank:
            return
        closes = (
            (row.name == "PRE" and row.bank_id == column.bank_id)
            or row.name in ("PREab", "REFab", "RFMab")
            or (row.name == "REFsb" and row.bank == column.bank)
        )
        if closes:
            self._violate("same_cycle_pair", row, column)

    def _check_rank_state(self, rank, command):
        if rank.mode == "pd" and command.name != "PDX":
            self._violate("power_down", rank.pd_log[-1] if rank.pd_log else None, command)
        if rank.mode == "sr" and command.name != "SRX":
            self._violate("self_refresh", rank.sr_log[-1] if rank.sr_log else None, command)
        if command.name == "PDX" and rank.mode != "pd":
            self._violate("pdx_not_in_power_down", None, command)
        if command.name == "SRX" and rank.mode != "sr":
            self._violate("srx_not_in_self_refresh", None, command)

    def _check_timing(self, rank, command):
        name = command.name
        last = rank.last
        self._need("tRFC", last.get("REFab"), command, self.t("T_RFC"))
        self._need("tRFM", last.get("RFMab"), command, self.t("T_RFM"))
        self._need("tXP", last.get("PDX"), command, self.t("T_XP"))
        self._need("tXS", last.get("SRX"), command, self.t("T_XS"))
        if name in ("MRW", "MRR"):
            self._need("tMRW", last.get("MRW"), command, self.t("T_MRW"))
        else:
            self._need("tMRD", last.get("MRW"), command, self.t("T_MRD"))

        if name in ("ACT", "PRE", "RD", "WR"):
            bank = rank.last_bank[command.bank_id]
            same_bg = rank.last_bg[command.bg]
            other_bg = {}
            for bg, entry in enumerate(rank.last_bg):
                if bg == command.bg:
                    continue
                for key, previous in entry.items():
                    if key not in other_bg or previous.time > other_bg[key].time:
                        other_bg[key] = previous

        if name == "ACT":
            self._need("tRP", bank.get("PRE"), command, self.t("T_RP"))
            self._need("tRP", last.get("PREab"), command, self.t("T_RP"))
            self._need("tRC", bank.get("ACT"), command, self.t("T_RC"))
            self._need("tRRD_L", same_bg.get("ACT"), command, self.t("T_RRD_L"))
            self._need("tRRD_S", other_bg.get("ACT"), command, self.t("T_RRD_S"))
            self._need("tRFCSB", rank.last_refsb[command.bank], command, self.t("T_RFCSB"))
            if len(rank.faw) == 4:
                self._need("tFAW", rank.faw[0], command, self.t("T_FAW"))
        elif name == "PRE":
            self._need("tRAS", bank.get("ACT"), command, self.t("T_RAS"))
            self._need("tRTP", bank.get("RD"), command, self.t("T_RTP"))
            self._need("tWRP", bank.get("WR"), command, self.t("T_WRP"))
        elif name == "PREab":
            self._need("tRAS", last.get("ACT"), command, self.t("T_RAS"))
            self._need("tRTP", last.get("RD"), command, self.t("T_RTP"))
            self._need("tWRP", last.get("WR"), command, self.t("T_WRP"))
        elif name == "RD":
            self._need("tRCD", bank.get("ACT"), command, self.t("T_RCD"))
            self._need("tCCD_L_RD", same_bg.get("RD"), command, self.t("T_CCD_L_RD"))
            self._need("tCCD_S_RD", other_bg.get("RD"), command, self.t("T_CCD_S_RD"))
            self._need("tCCD_S_RD", last.get("MRR"), command, self.t("T_CCD_S_RD"))
            self._need("tWTR_L", same_bg.get("WR"), command, self.t("T_WTR_L"))
            self._need("tWTR_S", other_bg.get("WR"), command, self.t("T_WTR_S"))
        elif name == "MRR":
            self._need("tCCD_S_RD", last.get("RD"), command, self.t("T_CCD_S_RD"))
            self._need("tCCD_S_RD", last.get("MRR"), command, self.t("T_CCD_S_RD"))
            self._need("tWTR_S", last.get("WR"), command, self.t("T_WTR_S"))
        elif name == "WR":
            self._need("tRCD", bank.get("ACT"), command, self.t("T_RCD"))
            self._need("tCCD_L_WR", same_bg.get("WR"), command, self.t("T_CCD_L_WR"))
            self._need("tCCD_S_WR", other_bg.get("WR"), command, self.t("T_CCD_S_WR"))
            self._need("tRTW", self.last_read, command, self.t("T_RTW"))
        elif name == "PDX":
            self._need("tPD", last.get("PDE"), command, self.t("T_PD"))
        elif name == "SRX":
            self._need("tCSR", last.get("SRE"), command, self.t("T_CSR"))

        if name in ("REFab", "RFMab", "MRW", "SRE", "PDE"):
            self._need("tRP", rank.last_pre_any, command, self.t("T_RP"))
            self._need("tRP", last.get("PREab"), command, self.t("T_RP"))
        if name == "REFsb":
            for bg in range(len(rank.last_bg)):
                refreshed = rank.last_bank[bg * BANKS_PER_GROUP + command.bank]
                self._need("tRP", refreshed.get("PRE"), command, self.t("T_RP"))
            self._need("tRP", last.get("PREab"), command, self.t("T_RP"))
        if name == "REFsb":
            self._need("tRFCSB", last.get("REFsb"), command, self.t("T_RFCSB"))

        if name in ("RD", "WR", "MRR"):
            for other_index, other in enumerate(self.ranks):
                if other_index != command.rank:
                    self._need("tRANK", other.last_column, command, self.t("T_RANK"))

    def _check_banks(self, rank, command):
        name = command.name
        if name == "ACT":
            if rank.open_row[command.bank_id] is not None:
                self._violate("act_to_open_bank", rank.opened_by[command.bank_id], command)
        elif name in ("RD", "WR"):
            if rank.open_row[command.bank_id] is None:
                self._violate("column_to_closed_bank", None, command)
            if command.addr >> 6:
                self._violate("column_address", None, command)
        elif name in ("REFab", "RFMab", "SRE", "MRW"):
            open_bank = rank.any_open()
            if open_bank is not None:
                self._violate("bank_open", rank.opened_by[open_bank], command)
        elif name == "REFsb":
            for bg in range(BANK_GROUPS):
                bank_id = bg * BANKS_PER_GROUP + command.bank
                if rank.open_row[bank_id] is not None:
                    self._violate("bank_open", rank.opened_by[bank_id], command)

    # Command effects

    def _execute(self, command):
        rank = self.ranks[command.rank]
        self._check_rank_state(rank, command)
        self._check_timing(rank, command)
        self._check_banks(rank, command)
        self._check_abo(rank, command)

        name = command.name
        event = None
        if name == "ACT":
            rank.open_row[command.bank_id] = command.addr
            rank.opened_by[command.bank_id] = command
            rank.faw.append(command)
        elif name == "PRE":
            self._close(rank, command.bank_id, command)
            rank.last_pre_any = command
        elif name == "PREab":
            for bank_id in range(BANKS):
                self._close(rank, bank_id, command)
        elif name == "REFab":
            self._refresh(rank, command, BANKS_PER_GROUP)
            rank.refsb_done.clear()
        elif name == "REFsb":
            if command.bank in rank.refsb_done:
                self._violate("refsb_repeat", None, command, "bank index refreshed twice in one set")
            rank.refsb_done.add(command.bank)
            if len(rank.refsb_done) == BANKS_PER_GROUP:
                rank.refsb_done.clear()
            rank.last_refsb[command.bank] = command
            self._refresh(rank, command, 1)
        elif name == "RFMab":
            self._mitigate(rank)
        elif name == "MRW":
            rank.mr[command.addr >> 8] = command.addr & 0xFF
            rank.mrw_log.append(command)
        elif name == "PDE":
            rank.mode = "pd"
            rank.pd_log.append(command)
        elif name == "PDX":
            rank.mode = "active"
        elif name == "SRE":
            if rank.refresh_started and rank.debt > 0:
                self._violate("self_refresh_with_debt", None, command, f"debt {self.debt(command.rank)}")
            rank.mode = "sr"
            rank.sr_log.append(command)
        elif name == "SRX":
            rank.mode = "active"
            rank.refsb_done.clear()
            if rank.refresh_started:
                self._leave_self_refresh(rank, command)
        elif name in ("RD", "WR"):
            key = (command.rank, command.bg, command.bank, rank.open_row[command.bank_id], command.addr & 63)
            if name == "WR":
                line = Line()
                self.lines[key] = line
                event = ("WR", command, line)
            else:
                event = ("RD", command, self.lines.get(key) or Line(0, 0))
        elif name == "MRR":
            event = ("MRR", command, rank.mr.get(command.addr & 0xFF, 0))

        rank.last[name] = command
        if name in ("ACT", "PRE", "RD", "WR"):
            rank.last_bank[command.bank_id][name] = command
        if name in ("ACT", "RD", "WR"):
            rank.last_bg[command.bg][name] = command
        if name in ("RD", "WR", "MRR"):
            rank.last_column = command
        if name in ("RD", "MRR"):
            self.last_read = command
        return event

    def _leave_self_refresh(self, rank, command):
        """One refresh is owed at SRX and the timer restarts, so time in self-refresh owes nothing.

        A rank that was in self-refresh at a mode change owes it in the old mode.
        """
        rank.debt = self.refresh_unit(rank)
        rank.debt_max = max(rank.debt_max, 1)
        rank.next_due = command.cycle + SRX_TIMER_SLACK + self.refresh_interval(rank)
        if rank.debt <= self.postpone * self.refresh_unit(rank):
            rank.over_limit = False

    def _close(self, rank, bank_id, command):
        row = rank.open_row[bank_id]
        if row is None:
            return
        counters = rank.counters[bank_id]
        counters[row] = counters.get(row, 0) + 1
        rank.open_row[bank_id] = None
        rank.opened_by[bank_id] = None
        if counters[row] >= self.alert_threshold and self.alert_n:
            self._raise_alert(command.cycle)

    def _mitigate(self, rank):
        """RFMab: every bank resets its highest counter."""
        for counters in rank.counters:
            if counters:
                hottest = max(counters, key=counters.get)
                counters[hottest] = 0

    def _refresh(self, rank, command, units):
        if not rank.refresh_started:
            self._start_timer(rank, command.cycle)
        self._check_refresh_kind(rank, command)
        # A REFsb picked before a switch to REFab mode pays nothing in that mode
        if command.name == "REFsb" and not rank.refsb and self.check_kind:
            units = 0
        unit = self.refresh_unit(rank)
        if self.cover is not None:
            self.cover.refresh(self, command, rank.debt / unit)
        rank.debt -= units
        rank.debt_min = min(rank.debt_min, rank.debt / unit)
        rank.refresh_log.append(command)
        if rank.debt <= self.postpone * unit:
            rank.over_limit = False
        if rank.switch_pending:
            rank.mode_changes[-1].old_kind_paid += 1
            if rank.debt <= 0:
                # The controller's timer runs ahead of ours, so it may already
                # have counted our next increment and still owe one refresh
                late = (command.name, rank.debt, rank.next_due)
                self._switch_mode(rank, command.cycle)
                if late[2] - command.cycle <= TIMER_SKEW:
                    rank.late_increment = late
        elif command.name == ("REFsb" if rank.refsb else "REFab"):
            rank.late_increment = None

    def _check_refresh_kind(self, rank, command):
        """REFab in REFab mode and REFsb in REFsb mode, with two exceptions.

        A refresh of the kind a rank has just left was picked before the change
        reached the controller. A REFab in REFsb mode inside an ABO recovery is
        the recovery's own refresh.
        """
        expected = "REFsb" if rank.refsb else "REFab"
        if command.name == expected or not self.check_kind:
            return
        if rank.late_increment is not None and rank.late_increment[0] == command.name:
            # The controller counted the increment before its last refresh of the
            # old kind, so the rank goes back to that mode, takes its increments
            # since and pays this refresh there
            _, rank.debt, rank.next_due = rank.late_increment
            rank.late_increment = None
            rank.refsb = not rank.refsb
            rank.switch_pending = True
            rank.mode_changes[-1].switched = None
            unit = self.refresh_unit(rank)
            while command.cycle >= rank.next_due:
                rank.debt += unit
                rank.next_due += self.refresh_interval(rank)
            return
        if rank.switched_from is not None:
            kind, cycle = rank.switched_from
            if kind == command.name and command.cycle - cycle <= MODE_CHANGE_SLACK:
                return
        if rank.extra_old_kind is not None:
            kind, latest = rank.extra_old_kind
            if kind == command.name and command.cycle <= latest:
                rank.extra_old_kind = None
                return
        change = rank.mode_changes[-1] if rank.mode_changes else None
        if rank.switch_pending and rank.after_increment and not change.old_kind_paid:
            # The controller switched before it counted the increment that the
            # model counted just before the change
            rank.debt -= self.refresh_unit(rank)
            rank.after_increment = False
            self._switch_mode(rank, change.cycle)
            change.increment_dropped = True
            return
        if command.name == "REFab" and self._in_recovery(command):
            return
        pending = " with the change of mode pending" if rank.switch_pending else ""
        self._violate("refresh_kind", None, command, f"{expected} mode in force{pending}")

    def _in_recovery(self, command):
        alert = self.alert
        if alert is None or command.cycle < alert.cycle:
            return False
        if alert.release is None:
            return True
        if alert.first_act is not None and command.time > alert.first_act:
            return False
        return command.time < alert.release + self.t("T_RFC") + 8 * RECOVERY_REFRESH_SLACK

    # Refresh debt and ABO deadlines

    def _tick(self, cycle):
        for index, rank in enumerate(self.ranks):
            if not rank.refresh_started or rank.mode == "sr":
                continue
            unit = self.refresh_unit(rank)
            limit = self.postpone * unit
            while cycle >= rank.next_due:
                rank.debt += unit
                rank.next_due += self.refresh_interval(rank)
                rank.debt_max = max(rank.debt_max, rank.debt / unit)
                if rank.debt > limit and not rank.over_limit:
                    rank.over_limit = True
                    self._violate(
                        "refresh_debt", None, Command(cycle, 0, "timer", index),
                        f"debt {rank.debt / unit} above postpone limit {self.postpone}",
                    )
        self._release_after_running_rfm(cycle)
        for each in self.alerts[-2:]:
            if each.critical_at_release is None and each.release is not None and 8 * cycle + 7 >= each.release:
                each.critical_at_release = {index for index in each.ranks if self._critical(index, cycle)}
        alert = self.alert
        if alert is not None and not alert.late_reported and 8 * cycle + 7 > alert.deadline:
            late = [rank for rank in alert.ranks if alert.first_rfm[rank] is None]
            if late:
                alert.late_reported = True
                self._violate(
                    "abo_window", None, Command(cycle, 7, "timer", late[0]),
                    f"no RFM within {ABO_WINDOW_TCK} tCK of the alert at cycle {alert.cycle}",
                )

    def _raise_alert(self, cycle):
        ranks = [index for index, rank in enumerate(self.ranks) if rank.mode != "sr"]
        alert_cycle = cycle + 1
        gate = alert_cycle + self.alert_latency + self.act_drain
        self.alert = Alert(alert_cycle, ranks, gate, self.alert)
        self.alerts.append(self.alert)
        self.alert_n = 0
        self._count_running_rfms(self.alert)
        if self.cover is not None:
            self.cover.alert_raised(self, self.alert)

    # An RFMab running at the alert

    def _count_running_rfms(self, alert):
        """Count an RFMab still in its tRFM in the cycle ALERT_n falls as its rank's first RFM.

        The rank takes no command before that tRFM ends, so a recovery RFM could
        never start within the window. This holds in both modes, for a cadence
        RFM as well as for the last RFMs of the previous recovery. An RFMab
        issued after this call, from the cycle before the alert on, is counted
        as it issues.
        """
        for index in alert.ranks:
            running = self.ranks[index].last.get("RFMab")
            if running is None or not rfm_counts_for_alert(running, alert.cycle, self.t("T_RFM")):
                continue
            alert.running_rfm[index] = running
            alert.first_rfm[index] = running.time
            alert.rfms[index] = 1
            alert.last_rfm = running
        if alert.running_rfm and alert.rfms_done(self.rfm_per_alert):
            alert.release = max(command.time for command in alert.running_rfm.values()) + self.t("T_RFM")

    def _release_after_running_rfm(self, cycle):
        """Raise ALERT_n again when running RFMs alone made up the whole recovery.

        ALERT_n is held low until they end, so the controller sees the alert.
        """
        alert = self.alert
        if alert is None or self.alert_n or not alert.running_rfm:
            return
        if alert.release is not None and 8 * cycle + 7 >= alert.release:
            self.alert_n = 1
            if self.cover is not None:
                self.cover.alert_released(self, alert)

    def inject_alert(self):
        """A forced alert raised at once, so it is in `alerts` when this returns.

        It gets the date that a forced alert gets in the next step, one cycle
        after the step it is raised in, because the PHY model has already
        sampled ALERT_n for the coming cycle.
        """
        self.force_alert()
        self._alert_tick(self.cycle + 1)

    def _check_abo(self, rank, command):
        alert = self.alert
        if alert is None:
            return
        name = command.name
        index = command.rank
        before_first = index in alert.ranks and alert.first_rfm[index] is None
        if name == "ACT":
            for each in (alert, alert.previous):
                resumed = each is not None and each.release is not None and command.time >= each.release
                if resumed and each.first_act is None:
                    each.first_act = command.time
            if command.cycle >= alert.cycle and before_first:
                alert.acts_rank[index] += 1
                alert.acts_bank[index][command.bank_id] += 1
            blocked = alert.release is None or command.time < alert.release
            if command.cycle > alert.gate_cycle and blocked:
                self._violate("abo_act", None, command, f"ACT during ABO of the alert at cycle {alert.cycle}")
        elif name in ("REFab", "REFsb"):
            # None on a rank before its first RFM once the pick drain is over, except a critical REFab taken first
            late = command.cycle > alert.gate_cycle and alert.release is None
            if late and before_first and not self._taken_first(alert, command):
                self._violate("abo_refresh", None, command,
                              f"refresh before rank {index}'s first RFM of the alert at cycle {alert.cycle}")
        elif name == "SRE" and index in alert.ranks and alert.release is None:
            late_pick = command.cycle <= alert.cycle + self.alert_latency + SRE_AFTER_ALERT
            if late_pick and alert.first_rfm[index] is None:
                alert.ranks.remove(index)
                # With every rank in self-refresh nothing is left to recover, so the device lets go
                if not alert.ranks:
                    alert.release = command.time
                    self.alert_n = 1
            elif alert.rfms[index] < self.rfm_per_alert:
                self._violate("abo_self_refresh", None, command)
        elif name == "RFMab" and index in alert.ranks and alert.release is None:
            if alert.first_rfm[index] is None:
                alert.first_rfm[index] = command.time
                if command.time > alert.deadline:
                    self._violate("abo_window", None, command, f"first RFM {command.time - 8 * alert.cycle} tCK after the alert")
                self.abo_max_rank[index] = max(self.abo_max_rank[index], alert.acts_rank[index])
                self.abo_max_bank[index] = max(self.abo_max_bank[index], max(alert.acts_bank[index]))
            alert.rfms[index] += 1
            alert.last_rfm = command
            if self.cover is not None:
                self.cover.abo_rfm(self, alert, index)
            if alert.rfms_done(self.rfm_per_alert) and alert.stuck_until is None:
                if self.alert_hold:
                    alert.stuck_until = command.cycle + self.alert_hold
                    return
                alert.release = command.time + self.t("T_RFM")
                alert.high_cycle = command.cycle + 1
                self.alert_n = 1
                if self.cover is not None:
                    self.cover.alert_released(self, alert)

    def _critical(self, index, cycle):
        """Debt at the critical level, or one below with the model's tick within the timer skew."""
        rank = self.ranks[index]
        if not rank.refresh_started:
            return False
        level = critical_level(self.postpone, rank.refsb)
        debt = rank.debt / self.refresh_unit(rank)
        return debt >= level or (debt >= level - 1 and rank.next_due - cycle <= TIMER_SKEW)

    def _running_at(self, index, cycle):
        """A refresh or RFMab of the rank issued by `cycle` and running to its end."""
        rank = self.ranks[index]
        end = 8 * cycle + 7
        for refresh in reversed(rank.refresh_log):
            if refresh.cycle <= cycle:
                length = self.t("T_RFC") if refresh.name == "REFab" else self.t("T_RFCSB")
                if refresh.time + length > end:
                    return True
                break
        rfm = rank.last.get("RFMab")
        return rfm is not None and rfm.cycle <= cycle and rfm.time + self.t("T_RFM") > end

    def _taken_first(self, alert, command):
        """A critical idle rank's one REFab ahead of its first RFM, for an alert seen before ACTs resume."""
        previous = alert.previous
        index = command.rank
        seen = alert.cycle + self.alert_latency
        if command.name != "REFab" or index in alert.taken_first or previous is None or previous.release is None:
            return False
        if previous.last_rfm is None or previous.last_rfm.cycle >= seen:
            return False
        if previous.first_act is not None and previous.first_act < 8 * seen:
            return False
        if 8 * seen >= previous.release:
            owing = [rank for rank in previous.critical_at_release or ()
                     if not any(previous.last_rfm.cycle < refresh.cycle <= seen
                                for refresh in self.ranks[rank].refresh_log)]
            if not owing:
                return False
        if not self._critical(index, seen) or self._running_at(index, seen):
            return False
        alert.taken_first.add(index)
        return True

    # Alerts raised and held by a test

    def force_alert(self, hold=0):
        """Assert ALERT_n in the next cycle, as a counter at threshold would.

        With `hold`, ALERT_n stays low that many cycles after the RFMs of the
        alert are complete, as a stuck alert does.
        """
        assert self.alert_n, "ALERT_n is already low"
        self._alert_request = True
        self.alert_hold = hold

    def _alert_tick(self, cycle):
        if self._alert_request:
            self._alert_request = False
            if self.alert_n:
                self._raise_alert(cycle)
                self.alert.forced = True
        alert = self.alert
        if alert is None or alert.stuck_until is None or self.alert_n or cycle < alert.stuck_until:
            return

        # ALERT_n goes high in the next cycle. The controller sees it ALERT_LAT
        # cycles later and may drive an ACT from the cycle after that.
        self.alert_hold = 0
        alert.high_cycle = cycle + 1
        seen_high = alert.high_cycle + self.alert_latency
        alert.release = max(8 * (seen_high + 1), alert.last_rfm.time + self.t("T_RFM"))
        self.alert_n = 1
        if self.cover is not None:
            self.cover.alert_released(self, alert)

    def rfm_rounds(self, alert):
        """Complete sets of RFMs that every rank of an alert received."""
        return min(alert.rfms[rank] for rank in alert.ranks) // self.rfm_per_alert if alert.ranks else 0

    def clear_abo_max(self):
        """ABO_MAX_CLEAR: both maxima back to zero."""
        self.abo_max_rank = [0] * self.rank_count
        self.abo_max_bank = [0] * self.rank_count
