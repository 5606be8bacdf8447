"""Functional cover points of the top-level test plan (doc/test_plan.rst)."""

import argparse
import itertools
import sys
from collections import Counter, defaultdict, deque
from functools import wraps
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from .vt_ddr5 import ABO_WINDOW_TCK, BANKS, BANKS_PER_GROUP, COLUMN_COMMANDS, ROW_COMMANDS, decode_address, decode_line
from .vt_model import FULL_LINE, LINE_BYTES, BurstType, burst_beats, line_accesses

COVERAGE_FILE = "coverage.yml"
READ_LIMIT = 32
WRITE_LIMIT = 16
WQ_DEPTH = {"large": 32, "small": 16}
RANKS = (0, 1)
PHASES = tuple(range(8))
ROW_NAMES = ("ACT", "PRE", "PREab", "REFab", "REFsb", "RFMab", "MRW", "PDE", "PDX", "SRE", "SRX")
COLUMN_NAMES = ("RD", "WR", "MRR")
POLICIES = ("open", "closed", "adaptive")
OUTCOMES = ("hit", "miss_closed", "conflict")
BURSTS = ("FIXED", "INCR", "WRAP")
SIZES = tuple(range(6))
ALIGNMENTS = ("aligned", "narrow", "unaligned")
LENGTHS = ("1", "2", "3-4", "5-8", "9-16", "17-64", "65-256")
RESPONSES = ("OKAY", "SLVERR", "DECERR")
ECC_STATUS = ("clean", "corrected", "uncorrectable")
REFRESH_TIMING = ("pulled_in", "due", "postponed", "urgent")


def length_bucket(beats):
    for limit, name in ((1, "1"), (2, "2"), (4, "3-4"), (8, "5-8"), (16, "9-16"), (64, "17-64")):
        if beats <= limit:
            return name
    return "65-256"


def alignment(address, size):
    if address % (1 << size):
        return "unaligned"
    return "narrow" if size < 5 else "aligned"


class Hits(dict):
    """Bin hit counts that keep the number of covered bins as they change."""

    def __init__(self, hits, at_least):
        super().__init__(hits)
        self.at_least = at_least
        self.covered = sum(1 for value in hits.values() if value >= at_least)

    def __setitem__(self, key, value):
        before = self.get(key, 0)
        super().__setitem__(key, value)
        if before < self.at_least <= value:
            self.covered += 1


# cocotb-coverage recounts every bin of an item twice per sample and searches
# the bins one by one, which made a slot sample cost as much as the rest of the
# monitor. These keep the covered count and look the bin up directly. They
# support only what this file uses: equality bins, no callbacks, no labels.

class CountedHits:
    """Replaces an item's bin table by a Hits table that keeps its covered count."""

    def __init__(self, name, **kwargs):
        fresh = name not in coverage_db
        super().__init__(name, **kwargs)
        if fresh:
            self._hits = Hits(self._hits, self._at_least)

    @property
    def coverage(self):
        return self._weight * self._hits.covered


class Point(CountedHits, CoverPoint):
    def __call__(self, function):
        transform = self._transformation

        @wraps(function)
        def sample(*args):
            result = transform(*args) if transform else (args if len(args) > 1 else args[0])
            hits = self._hits
            if result in hits:
                covered = hits.covered
                hits[result] += 1
                self._new_hits = [result]
                if hits.covered != covered:
                    self._parent._update_coverage(self._weight * (hits.covered - covered))
            else:
                self._new_hits = []
            return function(*args)

        return sample


class Cross(CountedHits, CoverCross):
    def __call__(self, function):
        items = [coverage_db[name] for name in self._items]

        @wraps(function)
        def sample(*args):
            hits = self._hits
            self._new_hits = []
            for key in itertools.product(*(item._new_hits for item in items)):
                if key in hits:
                    covered = hits.covered
                    hits[key] += 1
                    self._new_hits.append(key)
                    if hits.covered != covered:
                        self._parent._update_coverage(self._weight * (hits.covered - covered))
            return function(*args)

        return sample


# Impossible shapes: a full-width beat is never narrow, a byte beat never
# unaligned, a narrow beat never counts as aligned and WRAP needs an aligned start
SHAPE_IGNORED = [(None, 5, "narrow"), (None, 0, "unaligned"), ("WRAP", None, "unaligned")]
SHAPE_IGNORED += [(None, size, "aligned") for size in range(5)]


# Command slots

@Point("top.slot.row.command", xf=lambda name, rank, phase: name, bins=ROW_NAMES)
@Point("top.slot.row.rank", xf=lambda name, rank, phase: rank, bins=RANKS)
@Point("top.slot.row.phase", xf=lambda name, rank, phase: phase, bins=PHASES)
@Cross("top.slot.row.command_rank_phase",
            items=["top.slot.row.command", "top.slot.row.rank", "top.slot.row.phase"])
def sample_row(name, rank, phase):
    pass


@Point("top.slot.column.command", xf=lambda name, rank, phase: name, bins=COLUMN_NAMES)
@Point("top.slot.column.rank", xf=lambda name, rank, phase: rank, bins=RANKS)
@Point("top.slot.column.phase", xf=lambda name, rank, phase: phase, bins=PHASES)
@Cross("top.slot.column.command_rank_phase",
            items=["top.slot.column.command", "top.slot.column.rank", "top.slot.column.phase"])
def sample_column(name, rank, phase):
    pass


@Point("top.page.outcome", xf=lambda outcome, policy: outcome, bins=OUTCOMES)
@Point("top.page.policy", xf=lambda outcome, policy: policy, bins=POLICIES)
@Cross("top.page.outcome_policy", items=["top.page.outcome", "top.page.policy"])
def sample_page(outcome, policy):
    pass


# AXI

@Point("top.axi.read.burst", xf=lambda burst, size, align: burst, bins=BURSTS)
@Point("top.axi.read.size", xf=lambda burst, size, align: size, bins=SIZES)
@Point("top.axi.read.alignment", xf=lambda burst, size, align: align, bins=ALIGNMENTS)
@Cross("top.axi.read.shape", items=["top.axi.read.burst", "top.axi.read.size", "top.axi.read.alignment"],
            ign_bins=SHAPE_IGNORED)
def sample_read_shape(burst, size, align):
    pass


@Point("top.axi.write.burst", xf=lambda burst, size, align: burst, bins=BURSTS)
@Point("top.axi.write.size", xf=lambda burst, size, align: size, bins=SIZES)
@Point("top.axi.write.alignment", xf=lambda burst, size, align: align, bins=ALIGNMENTS)
@Cross("top.axi.write.shape", items=["top.axi.write.burst", "top.axi.write.size", "top.axi.write.alignment"],
            ign_bins=SHAPE_IGNORED)
def sample_write_shape(burst, size, align):
    pass


@Point("top.axi.read.length", bins=LENGTHS)
def sample_read_length(bucket):
    pass


@Point("top.axi.write.length", bins=LENGTHS)
def sample_write_length(bucket):
    pass


@Point("top.axi.read.response", bins=RESPONSES)
def sample_read_response(response):
    pass


@Point("top.axi.write.response", bins=RESPONSES)
def sample_write_response(response):
    pass


@Point("top.axi.read.id_switch", bins=("after_last", "mid_burst"))
def sample_id_switch(where):
    pass


@Point("top.queue.ready_low_at_limit", bins=("AR", "AW"))
def sample_ready_low(channel):
    pass


@Point("top.hazard.between_ports", bins=("RAW", "WAR", "WAW", "partial_next_to_full"))
def sample_hazard(kind):
    pass


# ECC

@Point("top.ecc.access", xf=lambda access, status: access, bins=("read", "rmw_read"))
@Point("top.ecc.status", xf=lambda access, status: status, bins=ECC_STATUS)
@Cross("top.ecc.access_status", items=["top.ecc.access", "top.ecc.status"])
def sample_ecc(access, status):
    pass


# Sampled by the scrub tests, which know the lines the scrubber reads
@Point("top.ecc.scrub_read", bins=ECC_STATUS)
def sample_scrub(status):
    pass


# Refresh, ABO and power

@Point("top.refresh.kind", xf=lambda kind, timing: kind, bins=("REFab", "REFsb"))
@Point("top.refresh.timing", xf=lambda kind, timing: timing, bins=REFRESH_TIMING)
@Cross("top.refresh.kind_timing", items=["top.refresh.kind", "top.refresh.timing"])
def sample_refresh(kind, timing):
    pass


@Point("top.refresh.mode_change", bins=("to_refsb_owed", "to_refsb_not_owed", "to_refab_owed",
                                         "to_refab_not_owed", "in_self_refresh"))
def sample_refresh_mode_change(kind):
    pass


@Point("top.refresh.cadence_rfm", bins=(True,))
def sample_cadence_rfm(seen):
    pass


@Point("top.abo.alert_during_rfm", bins=("cadence", "recovery"))
def sample_alert_in_rfm(kind):
    pass


@Point("top.safe.mode_change", bins=("entry_under_traffic", "exit_under_traffic"))
def sample_mode_change(kind):
    pass


@Point("top.abo.rfms_per_alert", bins=(1, 2, 4))
def sample_rfm_count(count):
    pass


@Point("top.abo.alert_during_refresh", bins=("REFab", "REFsb"))
def sample_alert_in_refresh(kind):
    pass


@Point("top.abo.second_alert_after_recovery", bins=(True,))
def sample_second_alert(seen):
    pass


# ABO isolation

@Point("top.abo.acts_to_first_rfm", bins=("0", "1", "2", "3-4", "5+"))
def sample_acts_to_first_rfm(bucket):
    pass


@Point("top.abo.stuck_repeat", bins=(True,))
def sample_stuck_repeat(seen):
    pass


@Point("top.abo.writes_after_release", bins=("none", "some", "half_queue"))
def sample_writes_after_release(bucket):
    pass


@Point("top.abo.hazard_while_gated", bins=("RAW", "WAR", "WAW"))
def sample_hazard_while_gated(kind):
    pass


def act_bucket(count):
    if count >= 5:
        return "5+"
    return "3-4" if count >= 3 else str(count)


@Point("top.power.transition",
            bins=("PDE", "PDX", "SRE", "SRX", "PDX_then_refresh", "SRX_then_refresh", "PDX_then_RFMab"))
def sample_power(transition):
    pass


# Latency class and queue sharing, sampled by the tests that measure them

@Point("top.latency.read_across_recovery", bins=("REFab", "REFsb"))
def sample_latency_across_recovery(mode):
    pass


@Point("top.qos.starved_request", bins=("read", "write"))
def sample_starved_request(kind):
    pass


@Point("top.qos.write_queue_at_cap", bins=(True,))
def sample_write_queue_at_cap(seen):
    pass


@Point("top.power.alert_in_self_refresh_entry", bins=("aborted", "picked_before_seen"))
def sample_alert_in_entry(outcome):
    pass


@Point("top.power.commit_in_self_refresh", bins=(True,))
def sample_commit_in_self_refresh(seen):
    pass


def export(path=COVERAGE_FILE):
    coverage_db.export_to_yaml(str(path))


_export_registered = False


def _register_export():
    """Write the coverage file when the simulator shuts down."""
    global _export_registered
    if _export_registered:
        return
    _export_registered = True
    # cocotb 2.1 has no public end-of-run hook; its shutdown list also runs
    # when the regression ends through stop_simulator
    import cocotb._shutdown
    cocotb._shutdown.register(export)


class Bank:
    __slots__ = ("row", "served", "outcome", "closed_at", "closed_row", "closed_by_pre")

    def __init__(self):
        self.row = None
        self.served = False
        self.outcome = None
        self.closed_at = None
        self.closed_row = None
        self.closed_by_pre = False


class Request:
    __slots__ = ("port", "write", "lines", "partial", "keys")

    def __init__(self, port, write, lines):
        self.port = port
        self.write = write
        self.lines = lines
        self.partial = {}
        self.keys = []


class Coverage:
    """Samples the cover points from the environment's slot monitor, AXI channels and device models."""

    def __init__(self, env):
        self.env = env
        self.regs = env.regs
        self.ports = env.port_count
        self.wq_depth = WQ_DEPTH[env.build]
        self.faulted = False
        export()
        _register_export()
        self.reset_banks()
        self.drop_outstanding()
        for device in env.dev:
            device.cover = self
        for port, master in enumerate(env.axi):
            self._hook_port(port, master)

    # Slots and page outcome

    def reset_banks(self):
        self.released = [None] * self.env.subchannel_count
        self.banks = {}
        self.last_row_command = {}
        for k in range(self.env.subchannel_count):
            for rank in range(self.env.rank_count):
                self.banks[k, rank] = [Bank() for _ in range(BANKS)]
                self.last_row_command[k, rank] = None

    def policy(self):
        value = (self.env.ctrl & self.regs["CTRL_PAGE_POLICY_MASK"]) >> self.regs["CTRL_PAGE_POLICY_SHIFT"]
        return POLICIES[value] if value < len(POLICIES) else None

    def slots(self, k, cycle, row, column, events):
        """One monitored cycle of subchannel k: raw slot tuples and the device's data events."""
        if row is not None:
            name = ROW_COMMANDS.get(row[0])
            if name is not None:
                sample_row(name, row[1], row[5])
                self._row_command(k, cycle, name, row)
        if column is not None:
            name = COLUMN_COMMANDS.get(column[0])
            if name is not None:
                sample_column(name, column[1], column[5])
                if self.released[k] is not None:
                    self._column_after_release(k, name)
                if name != "MRR":
                    self._column_command(k, column)
        for kind, command, line in events:
            if kind == "RD":
                self._read_event(k, command, line)

    def _row_command(self, k, cycle, name, row):
        _, rank, bg, bank, addr, phase = row
        banks = self.banks.get((k, rank))
        if banks is None:
            return
        time = 8 * cycle + phase
        if name == "ACT":
            state = banks[bg * BANKS_PER_GROUP + bank]
            rc = self.env.dev[k].t("T_RC")
            conflict = (state.closed_by_pre and state.closed_row != addr
                        and time - state.closed_at <= rc)
            state.row = addr
            state.served = False
            state.outcome = "conflict" if conflict else "miss_closed"
        elif name == "PRE":
            self._close(banks[bg * BANKS_PER_GROUP + bank], time, True)
        elif name == "PREab":
            for state in banks:
                self._close(state, time, False)

        previous = self.last_row_command[k, rank]
        if name in ("PDE", "PDX", "SRE", "SRX"):
            sample_power(name)
        elif name in ("REFab", "REFsb") and previous in ("PDX", "SRX"):
            sample_power(f"{previous}_then_refresh")
        elif name == "RFMab" and previous == "PDX":
            sample_power("PDX_then_RFMab")
        if name == "RFMab":
            device = self.env.dev[k]
            self.cadence_rfm(device, device.ranks[rank].last["RFMab"])
        self.last_row_command[k, rank] = name

    @staticmethod
    def _close(state, time, single):
        if state.row is None:
            return
        state.closed_at = time
        state.closed_row = state.row
        state.closed_by_pre = single
        state.row = None

    def _column_command(self, k, column):
        _, rank, bg, bank, _, _ = column
        banks = self.banks.get((k, rank))
        if banks is None:
            return
        state = banks[bg * BANKS_PER_GROUP + bank]
        if state.row is None:
            return
        outcome = "hit" if state.served else state.outcome
        state.served = True
        policy = self.policy()
        if policy is not None:
            sample_page(outcome, policy)

    # ECC outcome of each RD, as the stored line decodes

    def _read_event(self, k, command, line):
        device = self.env.dev[k]
        row = device.ranks[command.rank].open_row[command.bank_id]
        key = (k, command.rank, command.bg, command.bank, row, command.addr & 63)
        reads = self.device_lines["read", key]
        partials = self.device_lines["partial", key]
        if reads and not partials:
            access = "read"
        elif partials and not reads:
            access = "rmw_read"
        else:
            return
        status = "clean"
        if line in device.damaged and line.data is not None:
            status = decode_line(line.data, line.ecc)[0]
        sample_ecc(access, status)

    # Refresh, ABO and power, called by the device models

    def refresh(self, device, command, debt):
        """A refresh of `device` with `debt` refreshes owed before it is paid."""
        unit = 4 if device.refsb_mode else 1
        urgent = max(device.postpone - unit, 1)
        if debt < 1:
            timing = "pulled_in"
        elif debt >= urgent:
            timing = "urgent"
        elif debt > 1:
            timing = "postponed"
        else:
            timing = "due"
        sample_refresh(command.name, timing)

    def refresh_mode_change(self, change):
        """A rank sees CTRL.REFSB_MODE change, with or without refreshes owed."""
        if change.in_self_refresh:
            kind = "in_self_refresh"
        else:
            kind = ("to_refsb_" if change.to_refsb else "to_refab_") + ("owed" if change.debt > 0 else "not_owed")
        sample_refresh_mode_change(kind)

    def alert_raised(self, device, alert):
        time = 8 * alert.cycle
        for index in alert.ranks:
            last = device.ranks[index].last
            refab = last.get("REFab")
            refsb = last.get("REFsb")
            if refab is not None and time - refab.time < device.t("T_RFC"):
                sample_alert_in_refresh("REFab")
            if refsb is not None and time - refsb.time < device.t("T_RFCSB"):
                sample_alert_in_refresh("REFsb")
        if len(device.alerts) > 1:
            previous = device.alerts[-2]
            if previous.release is not None and time - previous.release <= ABO_WINDOW_TCK:
                sample_second_alert(True)
        self._alert_in_rfm(device, alert)

    def _alert_in_rfm(self, device, alert):
        """An RFMab still running at the alert, from a recovery or from a cadence window."""
        if not alert.running_rfm:
            return
        previous = device.alerts[-2] if len(device.alerts) > 1 else None
        running = set(map(id, alert.running_rfm.values()))
        from_recovery = previous is not None and id(previous.last_rfm) in running
        sample_alert_in_rfm("recovery" if from_recovery else "cadence")

    def cadence_rfm(self, device, command):
        alert = device.alert
        if alert is None or (alert.release is not None and command.time >= alert.release):
            sample_cadence_rfm(True)

    def ctrl_written(self, old, new):
        """CTRL.TIMING_SAFE set or cleared while a port has a request outstanding."""
        bit = self.regs["CTRL_TIMING_SAFE"]
        if (old ^ new) & bit and (any(self.read_count) or any(self.write_count)):
            sample_mode_change("entry_under_traffic" if new & bit else "exit_under_traffic")

    def alert_released(self, device, alert):
        if alert.rfms:
            sample_rfm_count(min(alert.rfms.values()))
        self._watch_release(device)

    def abo_rfm(self, device, alert, rank):
        """An RFMab of `alert` to `rank`, already counted in the alert."""
        count = alert.rfms[rank]
        if count == 1:
            sample_acts_to_first_rfm(act_bucket(alert.acts_rank[rank]))
        elif count == device.rfm_per_alert + 1:
            sample_stuck_repeat(True)

    def _watch_release(self, device):
        """Count the WRs that follow a recovery on its subchannel until the first RD."""
        self.released[device.index] = 0

    def _column_after_release(self, k, name):
        if name == "WR":
            self.released[k] += 1
            return
        count = self.released[k]
        self.released[k] = None
        if 2 * count >= self.wq_depth:
            sample_writes_after_release("half_queue")
        else:
            sample_writes_after_release("some" if count else "none")

    def _hazard_while_gated(self, kind):
        for device in self.env.dev:
            alert = device.alert
            if alert is not None and (alert.release is None or 8 * device.cycle < alert.release):
                sample_hazard_while_gated(kind)
                return

    # AXI channels

    def drop_outstanding(self):
        """Forget every request in flight, after a clk-domain reset dropped them."""
        self.reads = defaultdict(deque)
        self.writes = defaultdict(deque)
        self.read_count = [0] * self.ports
        self.write_count = [0] * self.ports
        self.by_line = defaultdict(list)
        self.device_lines = Counter()
        self.pending_aw = [deque() for _ in range(self.ports)]
        self.pending_w = [deque() for _ in range(self.ports)]
        self.last_rid = [None] * self.ports
        self.in_burst = [False] * self.ports
        self.waiting = {}

    def _sample_safely(self, callback, port, obj):
        # A sampling fault is logged, never raised, because it would kill the
        # cocotbext-axi channel task that called us
        try:
            callback(port, obj)
        except Exception as error:
            if not self.faulted:
                self.env.log.warning("coverage sampling stopped on port %d: %r", port, error)
            self.faulted = True

    def _hook_port(self, port, master):
        def after_drive(channel, callback):
            drive = channel.bus.drive

            def drive_and_sample(obj, *args, **kwargs):
                drive(obj, *args, **kwargs)
                if not self.faulted:
                    self._sample_safely(callback, port, obj)

            channel.bus.drive = drive_and_sample

        def after_receive(channel, callback):
            put = channel.queue.put_nowait

            def put_and_sample(obj):
                put(obj)
                if not self.faulted:
                    self._sample_safely(callback, port, obj)

            channel.queue.put_nowait = put_and_sample

        after_drive(master.read_if.ar_channel, self._ar)
        after_drive(master.write_if.aw_channel, self._aw)
        after_drive(master.write_if.w_channel, self._w)
        after_receive(master.read_if.r_channel, self._r)
        after_receive(master.write_if.b_channel, self._b)

    def _shape(self, obj, prefix):
        address = int(getattr(obj, prefix + "addr"))
        length = int(getattr(obj, prefix + "len")) + 1
        size = int(getattr(obj, prefix + "size"))
        burst = int(getattr(obj, prefix + "burst"))
        return address, length, size, burst

    def _lines(self, address, length, size, burst, write):
        try:
            beats = burst_beats(address, length, size, BurstType(burst))
        except ValueError:
            return [], []
        return beats, line_accesses(beats, burst == BurstType.FIXED, write=write)

    def _device_key(self, line):
        return decode_address(line, self.env.build, self.env.hash_en)

    def _ar(self, port, ar):
        address, length, size, burst = self._shape(ar, "ar")
        if burst < len(BURSTS) and size in SIZES:
            sample_read_shape(BURSTS[burst], size, alignment(address, size))
        sample_read_length(length_bucket(length))

        _, accesses = self._lines(address, length, size, burst, False)
        lines = sorted({access.line for access in accesses})
        request = Request(port, False, lines)
        for line in lines:
            if any(other.write and other.port != port for other in self.by_line[line]):
                sample_hazard("RAW")
                self._hazard_while_gated("RAW")
                break
        self._track(request, "read", lines)
        self.reads[port, int(ar.arid)].append(request)
        self.read_count[port] += 1
        if self._at_limit(port, "AR"):
            self.waiting[port, "AR"] = True

    def _aw(self, port, aw):
        address, length, size, burst = self._shape(aw, "aw")
        if burst < len(BURSTS) and size in SIZES:
            sample_write_shape(BURSTS[burst], size, alignment(address, size))
        sample_write_length(length_bucket(length))

        beats, accesses = self._lines(address, length, size, burst, True)
        request = Request(port, True, sorted({access.line for access in accesses}))
        for line in request.lines:
            self.by_line[line].append(request)
        self.writes[port, int(aw.awid)].append(request)
        self.write_count[port] += 1
        if self._at_limit(port, "AW"):
            self.waiting[port, "AW"] = True
        self.pending_aw[port].append((request, beats, accesses))
        self._match_w(port)

    def _w(self, port, w):
        self.pending_w[port].append(int(w.wstrb))
        self._match_w(port)

    def _match_w(self, port):
        """Pair W beats with their AW, in AW order, and classify each line as full or partial."""
        pending_aw = self.pending_aw[port]
        pending_w = self.pending_w[port]
        while pending_aw and len(pending_w) >= len(pending_aw[0][1]):
            request, beats, accesses = pending_aw.popleft()
            strobes = [pending_w.popleft() for _ in beats]
            masks = Counter()
            for access in accesses:
                mask = 0
                for index in access.beats:
                    first, count = beats[index]
                    for byte in range(count):
                        if strobes[index] >> ((first + byte) % 32) & 1:
                            mask |= 1 << ((first + byte) % LINE_BYTES)
                masks[access.line] |= mask
            for line, mask in masks.items():
                request.partial[line] = mask != FULL_LINE
            self._write_hazards(request)
            partial_lines = [line for line, partial in request.partial.items() if partial]
            self._track(request, "partial", partial_lines, index=False)

    def _write_hazards(self, request):
        found = set()
        for line in request.lines:
            partial = request.partial.get(line)
            for other in self.by_line[line]:
                if other.port == request.port:
                    continue
                if not other.write:
                    found.add("WAR")
                    continue
                found.add("WAW")
                other_partial = other.partial.get(line)
                if partial is not None and other_partial is not None and partial != other_partial:
                    found.add("partial_next_to_full")
        for kind in sorted(found):
            sample_hazard(kind)
            self._hazard_while_gated(kind)

    def _track(self, request, kind, lines, index=True):
        for line in lines:
            if index:
                self.by_line[line].append(request)
            key = (kind, self._device_key(line))
            self.device_lines[key] += 1
            request.keys.append(key)

    def _retire(self, request):
        for line in request.lines:
            entries = self.by_line.get(line)
            if entries and request in entries:
                entries.remove(request)
                if not entries:
                    del self.by_line[line]
        for key in request.keys:
            self.device_lines[key] -= 1
            if self.device_lines[key] <= 0:
                del self.device_lines[key]

    def _r(self, port, r):
        response = int(r.rresp)
        if response != 1:
            sample_read_response(RESPONSES[response - 1 if response else 0])
        ident = int(r.rid)
        if self.last_rid[port] is not None and ident != self.last_rid[port]:
            sample_id_switch("mid_burst" if self.in_burst[port] else "after_last")
        self.last_rid[port] = ident
        last = int(r.rlast)
        self.in_burst[port] = not last
        if last:
            queue = self.reads.get((port, ident))
            if queue:
                self._retire(queue.popleft())
                self.read_count[port] -= 1

    def _b(self, port, b):
        response = int(b.bresp)
        if response != 1:
            sample_write_response(RESPONSES[response - 1 if response else 0])
        queue = self.writes.get((port, int(b.bid)))
        if queue:
            self._retire(queue.popleft())
            self.write_count[port] -= 1

    def _at_limit(self, port, channel):
        """True when every address but the one on the bus is accepted and they fill the limit."""
        if channel == "AR":
            return self.read_count[port] - 1 == READ_LIMIT
        return self.write_count[port] - 1 == WRITE_LIMIT

    def poll_ready(self):
        """Called each monitored cycle while a port has an address waiting at its limit."""
        dut = self.env.dut
        for (port, channel) in list(self.waiting):
            prefix = f"s{port}_axi_{channel.lower()}"
            valid, ready = prefix + "valid", prefix + "ready"
            if not self._at_limit(port, channel):
                del self.waiting[port, channel]
                continue
            if int(getattr(dut, ready).value):
                del self.waiting[port, channel]
            elif int(getattr(dut, valid).value):
                sample_ready_low(channel)
                del self.waiting[port, channel]


# Merge of the coverage files of a run

def merge(paths):
    """Sum the bin hits of every cover point over the given coverage files."""
    import yaml

    points = {}
    for path in paths:
        with open(path) as stream:
            data = yaml.safe_load(stream) or {}
        for name, item in data.items():
            bins = item.get("bins:_hits")
            if bins is None:
                continue
            merged = points.setdefault(name, Counter())
            for bin_name, hits in bins.items():
                merged[bin_name] += hits
    return points


def table(points):
    """Rows of (point, bins hit, bins total) and one total row per group."""
    rows = []
    groups = defaultdict(lambda: [0, 0])
    for name in sorted(points):
        bins = points[name]
        hit = sum(1 for hits in bins.values() if hits > 0)
        rows.append((name, hit, len(bins)))
        group = groups[".".join(name.split(".")[:2])]
        group[0] += hit
        group[1] += len(bins)
    return rows, sorted((name, hit, total) for name, (hit, total) in groups.items())


def hit_by(paths):
    """For every point, the run folders whose file has at least one of its bins hit."""
    found = defaultdict(set)
    for path in paths:
        run = path.parent.name.removeprefix("run_") if path.name == COVERAGE_FILE else path.stem
        for name, bins in merge([path]).items():
            if any(hits > 0 for hits in bins.values()):
                found[name].add(run)
    return found


def holes(points):
    return [(name, bin_name) for name in sorted(points) for bin_name, hits in points[name].items() if hits == 0]


def print_rst(rows, groups):
    for title, first, entries in (("Points", "point", rows), ("Groups", "group", groups)):
        print(f".. list-table:: {title}\n   :header-rows: 1\n")
        print(f"   * - {first}\n     - bins hit\n     - bins")
        for name, hit, total in entries:
            print(f"   * - ``{name}``\n     - {hit}\n     - {total}")
        print()
    hit = sum(row[1] for row in rows)
    total = sum(row[2] for row in rows)
    print(f"{len(rows)} points, {hit} of {total} bins hit")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Merge the coverage files found under the given folders.")
    parser.add_argument("folders", nargs="+", type=Path)
    parser.add_argument("--holes", action="store_true", help="list every bin never hit")
    parser.add_argument("--by-run", action="store_true", help="list the runs that hit each point")
    parser.add_argument("--rst", action="store_true", help="print the tables as reStructuredText list tables")
    arguments = parser.parse_args(argv)

    # make test moves each run's file into the coverage folder of its item
    paths = sorted(path for folder in arguments.folders for path in folder.rglob("*.yml"))
    if not paths:
        sys.exit(f"no coverage files under {' '.join(map(str, arguments.folders))}")
    points = merge(paths)
    rows, groups = table(points)
    if arguments.rst:
        print_rst(rows, groups)
        return
    width = max(len(name) for name, _, _ in rows + groups)
    print(f"{len(paths)} coverage files, {len(rows)} points")
    print(f"{'point':<{width}}  hit  total")
    for name, hit, total in rows:
        print(f"{name:<{width}} {hit:>4} {total:>6}")
    print()
    print(f"{'group':<{width}}  hit  total")
    for name, hit, total in groups:
        print(f"{name:<{width}} {hit:>4} {total:>6}")
    hit = sum(row[1] for row in rows)
    total = sum(row[2] for row in rows)
    print(f"{'all':<{width}} {hit:>4} {total:>6}")
    if arguments.holes:
        print()
        for name, bin_name in holes(points):
            print(f"hole {name} {bin_name}")
    if arguments.by_run:
        print()
        found = hit_by(paths)
        for name, _, _ in rows:
            print(f"{name:<{width}} {' '.join(sorted(found.get(name, ()))) or '-'}")


if __name__ == "__main__":
    main()
