"""Write drains beside one port's mixed stream and another port's single requests: issue bound and idle bus."""

import math
import random

import cocotb
from cocotb.triggers import ClockCycles, SimTimeoutError, with_timeout

from tb.vt_cases import seeded
from tb.vt_env import CLK_PERIOD_NS
from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch, PortProbe, line_key
from tb.vt_traffic import Bench, RandomTraffic, answered_within, named_seed
from top_act_burst_one import FRONT_END, INSERT, ISSUE_SLACK, admission_bound

STREAM = 0
SINGLE = 1
ROWS = 3
BANKS = 8
COLUMNS = 16
STREAM_LINES = 96
SINGLE_LINES = 16
STREAM_DEPTH = 8
# The large build simulates about four times slower, so it runs a shorter stretch
SINGLE_REQUESTS = {"small": 100, "large": 30}
BANK_CYCLE = 24

# Three pick stages before a command is driven, and one cycle for the phase
# of a time counted in tCK
PICK_STAGES = 3
PHASE = 1


class Trace:
    """Every command the device models take, the AR of every read and the B of every write."""

    def __init__(self, bench, ports):
        self.commands = []
        self.writes_seen = 0
        self.reads = {port: [] for port in ports}
        self.answers = {port: [] for port in ports}
        self.watch = ColumnWatch(bench.env, self._command, rows=True)
        self.probes = []
        for port in ports:
            probe = PortProbe(bench.dut, port)
            probe.listeners.append(self._port_event(port, probe))
            self.probes.append(probe)

    def _command(self, kind, cycle, key):
        self.commands.append((cycle, kind, key))
        self.writes_seen += kind == "WR"

    def _port_event(self, port, probe):
        def seen(kind, cycle, value):
            if kind == "ar":
                self.reads[port].append((cycle, value))
            elif kind == "b":
                # B responses of a port come in AW order
                self.answers[port].append((cycle, probe.aw[len(self.answers[port])]))
        return seen

    def stop(self):
        self.watch.stop()
        for probe in self.probes:
            probe.stop()

    def column_cycles(self, kind):
        """Cycles of every RD or WR, per line key, in order."""
        found = {}
        for cycle, name, key in self.commands:
            if name == kind:
                found.setdefault(key, []).append(cycle)
        return found


def paired(requests, commands, env):
    """(request cycle, line key, command cycle or None) of each request, the n-th request of a line
    with the n-th command of that line. Each line belongs to one port, which admits its lines in
    request order, and the column commands of a line issue in admission order."""
    used = {}
    result = []
    for cycle, address in sorted(requests):
        key = line_key(env, address)
        index = used.get(key, 0)
        used[key] = index + 1
        listed = commands.get(key, [])
        result.append((cycle, key, listed[index] if index < len(listed) else None))
    return result


def lines_of(bench, rng):
    """Port 0's and port 1's lines: three rows of a few random banks, no line shared by the ports."""
    amap = bench.model.map
    build = bench.build
    banks = set()
    while len(banks) < BANKS:
        banks.add((rng.randrange(build.subchannels), rng.randrange(build.ranks), rng.randrange(8), rng.randrange(4)))
    rows = rng.sample(range(0x100, 0x8000), ROWS)
    pool = [amap.address(subchannel=subchannel, rank=rank, bank_group=group, bank=bank, row=row, column=column)
            for subchannel, rank, group, bank in sorted(banks) for row in rows
            for column in rng.sample(range(64), COLUMNS)]
    chosen = rng.sample(pool, STREAM_LINES + SINGLE_LINES)
    return chosen[:STREAM_LINES], chosen[STREAM_LINES:], sorted(banks), rows


async def single_requests(bench, lines, rng, count, read_limit, write_limit):
    """A one-line read and a full write in turn, each sent once the previous one is answered.

    Returns the number answered and the request that overran its limit, if any.
    """
    driver = bench.ports[SINGLE]
    for index in range(count):
        line = rng.choice(lines)
        if index % 2:
            request = driver.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=index % 4)
            limit = write_limit
        else:
            request = driver.issue_read(line, length=2, ident=index % 4)
            limit = read_limit
        try:
            await with_timeout(request.wait(), limit * CLK_PERIOD_NS, "ns")
        except SimTimeoutError:
            return index, request
    return count, None


class Read:
    """One read as the ports and the device show it. The insert is at the latest `inserted`."""

    def __init__(self, port, ar, key, inserted, rd):
        self.port = port
        self.ar = ar
        self.key = key
        self.inserted = inserted
        self.rd = rd

    def older_aged(self, reads, age_cap):
        """Reads that may be older aged RQ entries of this read's bank: admitted before it as far
        as the ports show, and with their RD after this read's age cap and before its own RD."""
        count = 0
        for other in reads:
            if other is self or other.key[:4] != self.key[:4] or other.rd is None:
                continue
            before = other.ar < self.ar if other.port == self.port else other.ar < self.inserted
            if before and self.ar + age_cap < other.rd < (self.rd if self.rd is not None else math.inf):
                count += 1
        return count


def reads_of(trace, env, admission):
    """Every read with its RD and the latest cycle of its insert.

    A port's reads to a subchannel are admitted in AR order, so each one still
    waiting for its RD at our AR may be admitted ahead of ours, each within the
    admission bound.
    """
    rds = trace.column_cycles("RD")
    reads = []
    for port, requests in trace.reads.items():
        waits = paired(requests, rds, env)
        for ar, key, rd in waits:
            ahead = sum(1 for other_ar, other_key, other_rd in waits
                        if other_ar < ar and other_key[0] == key[0] and (other_rd is None or other_rd > ar))
            reads.append(Read(port, ar, key, ar + FRONT_END + (ahead + 1) * admission[port] + INSERT, rd))
    return reads


def stalls(commands, reads, writes, subchannel, limit):
    """Runs of more than `limit` cycles without a command on the subchannel while a queued read
    could go in read mode: a row hit, or a miss to a closed bank, with no write of its line queued.

    Each run is (last command, next command, reads that could go).
    """
    open_rows = {}
    found = []
    previous = None
    for cycle, kind, key in commands:
        if key[0] != subchannel:
            continue
        if previous is not None and cycle - previous - 1 > limit:
            ready = []
            for read in reads:
                if read.key[0] != subchannel or read.inserted > previous or (read.rd is not None and read.rd < cycle):
                    continue
                row = open_rows.get(read.key[:4])
                if row is not None and row != read.key[4]:
                    continue
                if any(write_key == read.key and answered < cycle and (wr is None or wr > previous)
                       for answered, write_key, wr in writes):
                    continue
                ready.append((read.port, read.ar, read.key[1:4], "hit" if row is not None else "closed"))
            if ready:
                found.append((previous, cycle, ready))
        if kind == "ACT":
            open_rows[key[:4]] = key[4]
        elif kind == "PRE":
            open_rows.pop(key[:4], None)
        elif kind == "PREab":
            open_rows = {bank: row for bank, row in open_rows.items() if bank[:2] != key[:2]}
        previous = cycle
    return found


@seeded("drain_stall_seeds.txt")
async def stream_beside_single_requests(dut, seed):
    name = f"drain-stall-seed{seed}"
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    env.watchdog(200_000)
    rng = random.Random(named_seed(name))

    stream_lines, single_lines, banks, rows = lines_of(bench, rng)
    for line in stream_lines + single_lines:
        bench.model.preload(line, bytes(LINE_BYTES))
    age_cap = (await env.reg_read("AGE_CAP")) & 0xFFFF
    write_age_cap = (await env.reg_read("WR_AGE_CAP")) & 0xFFFF
    admission = {port: await admission_bound(bench, port) for port in (STREAM, SINGLE)}
    dut._log.info("%s: banks (subchannel, rank, bank group, bank) %s, rows %s", name, banks,
                  [hex(row) for row in rows])

    # A read that could go in read mode (a row hit, or a miss to a closed
    # bank) waits at most for one timing rule. The longest is T_RFC after a
    # REFab, so a longer run without any command means a drain holds the bus
    # with nothing it can issue.
    stall_limit = math.ceil(env.dev[0].timing["T_RFC"] / 8) + PHASE + PICK_STAGES

    # Port 1's requests get twice the read issue bound with every other read
    # of the queue aged at its bank, and twice the write issue bound, before
    # the run stops and reports them
    read_limit = 2 * (FRONT_END + admission[SINGLE] + INSERT + age_cap + ISSUE_SLACK
                      + (build.rq_depth - 1) * BANK_CYCLE)
    write_bound = FRONT_END + admission[SINGLE] + INSERT + write_age_cap + ISSUE_SLACK
    write_limit = 2 * write_bound

    trace = Trace(bench, (STREAM, SINGLE))
    stream = RandomTraffic(bench.ports[STREAM], f"{name}-stream", stream_lines, write_fraction=0.5,
                           partial_fraction=0.0, narrow_fraction=0.0, depth=STREAM_DEPTH)
    stream_task = cocotb.start_soon(stream.run(count=10 ** 6))
    await ClockCycles(dut.clk, 200)
    count = SINGLE_REQUESTS[bench.build_name]
    answered, overrun = await single_requests(bench, single_lines, rng, count, read_limit, write_limit)
    stream.stop()

    # The last writes below LOW are written once they pass WR_AGE_CAP
    if overrun is None:
        await answered_within(bench, write_limit, f"{name}: after the stream stopped")
        await stream_task
        written_by = env.cycle + write_bound
        while trace.writes_seen < sum(map(len, trace.answers.values())) and env.cycle < written_by:
            await ClockCycles(dut.clk, 16)
    trace.stop()

    # Issue bound from the AR: the front end, the admission bound, the insert,
    # AGE_CAP + 320 and one bank cycle per older aged read of the bank. A read
    # of port 1 has nothing of its port ahead of it, so in the small build at
    # reset it gets 6 + 6 + 1 + 832 = 845 cycles, or 869 with one older aged read.
    reads = reads_of(trace, env, admission)
    late = []
    worst = {}
    for read in reads:
        older = read.older_aged(reads, age_cap)
        bound = read.inserted - read.ar + age_cap + ISSUE_SLACK + older * BANK_CYCLE
        took = None if read.rd is None else read.rd - read.ar
        if took is None or took > bound:
            late.append((read.port, read.ar, read.key[1:4], took, bound, older))
        elif read.port not in worst or took - bound > worst[read.port][0] - worst[read.port][1]:
            worst[read.port] = (took, bound)

    wrs = trace.column_cycles("WR")
    writes = [write for requests in trace.answers.values() for write in paired(requests, wrs, env)]
    unwritten = [(answered_at, key[1:]) for answered_at, key, wr in writes if wr is None]
    found = {subchannel: stalls(trace.commands, reads, writes, subchannel, stall_limit)
             for subchannel in range(build.subchannels)}
    found = {subchannel: runs for subchannel, runs in found.items() if runs}
    commands = {kind: sum(map(len, cycles.values())) for kind, cycles in (("RD", trace.column_cycles("RD")),
                                                                          ("WR", wrs))}
    alerts = [(device.index, alert.cycle) for device in env.dev for alert in device.alerts]
    dut._log.info("%s: port %d answered %d of %d requests, port %d sent %d; %d reads and %d writes, worst read "
                  "(cycles, bound) per port %s; runs of more than %d idle cycles with a read ready %s", name, SINGLE,
                  answered, count, STREAM, stream.issued, len(reads), len(writes), worst, stall_limit,
                  [(subchannel, before, after, len(ready)) for subchannel, runs in found.items()
                   for before, after, ready in runs])

    def stalled():
        return "; ".join(f"subchannel {subchannel} from cycle {before} to {after} with {len(ready)} reads ready, "
                         f"(port, AR, rank/bg/bank, state) {ready[:3]}"
                         for subchannel, runs in found.items() for before, after, ready in runs[:3])

    assert overrun is None, (
        f"port {SINGLE}'s request {answered + 1}, a {overrun.kind} of 0x{overrun.arguments['address']:x}, not "
        f"answered within {read_limit if overrun.kind == 'read' else write_limit} cycles; late reads (port, AR, "
        f"rank/bg/bank, cycles, bound, older aged) {late[:4]}; stalls: {stalled() or 'none'}")
    await bench.finish()
    assert not alerts, f"the issue bound assumes no alert, the device raised ALERT_n (subchannel, cycle) {alerts}"
    assert not late, (f"{len(late)} of {len(reads)} reads past the issue bound, (port, AR cycle, rank/bg/bank, "
                      f"cycles to RD, bound, older aged reads of the bank) {late[:6]}; stalls: {stalled() or 'none'}")
    assert not found, f"bus idle for more than {stall_limit} cycles with a read ready: {stalled()}"
    assert not unwritten, (f"{len(unwritten)} writes not written within {write_bound} cycles of the last response, "
                           f"(B cycle, line) {unwritten[:4]}")
    assert commands == {"RD": len(reads), "WR": len(writes)}, (
        f"{commands['RD']} RD and {commands['WR']} WR for {len(reads)} reads and {len(writes)} writes")
