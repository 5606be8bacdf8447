"""Timing-safe mode: an alert right after a recovery, or right after its release, while both ranks are critical."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_ddr5 import ABO_WINDOW_TCK, ROW_COMMANDS, Command
from tb.vt_env import only_on
from tb.vt_traffic import PortSet, named_seed
from top_safe import (ACT_CAP, LEAD, READ, SLOT_LEN, SafeBench, check_table, owned, preload_zero, slot_word,
                      wait_for)

RFM_COUNT_FIELD = 0
REF_LENGTH = 128
RFM_LENGTH = 200

# The REF windows are placed so that their REFab comes this many cycles after
# a tick of the refresh timers. The debt then sits at one, which is critical
# with POSTPONE 1 or 2, from each tick until that REFab.
REF_AFTER_TICK = 380

# Two timings of the second alert. After the release: the first alert comes
# early enough before a tick that its recovery ends before the controller's
# tick, and the second one just after the model's tick. As the recovery ends:
# the tick falls in the tRFM of the first recovery's RFMs, and the second
# alert comes in the cycle that tRFM ends at the device. The first alert's
# lead on the tick is counted from the controller's tick in the first case
# and from the model's in the second. The span is what the second recovery
# needs after the tick.
AFTER_RELEASE = dict(name="safe-abo-critical", before=200, span=240)
AS_RECOVERY_ENDS = dict(name="safe-abo-critical-recovery-end", before=110, span=300)
SECOND_AFTER_TICK = 4

READS_PER_PORT = 8
ROWS = range(0x600, 0x610)


class RowLog:
    """Row commands of one subchannel as the device model takes them."""

    def __init__(self, device):
        self.device = device
        self.commands = []
        device.step = self._step

    def _step(self, cycle, row=None, column=None):
        if row is not None:
            code, rank, bg, bank, address, phase = row
            name = ROW_COMMANDS.get(code, f"row{code}")
            self.commands.append(Command(cycle, phase, name, rank, bg, bank, address))
        return type(self.device).step(self.device, cycle, row, column)

    def find(self, name, rank=None, first=0, last=None):
        return [command for command in self.commands
                if command.name == name and rank in (None, command.rank)
                and command.cycle >= first and (last is None or command.cycle <= last)]

    def stop(self):
        del self.device.step


class CriticalBench(SafeBench):
    """Timing-safe mode with one RFM per alert and the REF windows well after each timer tick."""

    def __init__(self, dut, name, timing):
        super().__init__(dut, name)
        self.second = timing

    async def start(self, postpone):
        env = self.env
        await env.start(seed=named_seed(self.name))

        # PULLIN 0 from the start, so the ranks build no credit before entry
        await env.reg_write("REF_CFG", postpone)
        await self.init(ctrl={"RFM_COUNT": RFM_COUNT_FIELD})
        self.timing = dict(env.dev[0].timing)
        self.ports = PortSet(env, self.model)
        self.device = env.dev[0]
        self.log = RowLog(self.device)
        self.lead = await self.timer_lead()
        self.correction = 0

        # The entry's own latency is only known once the first windows are
        # seen, so a phase that leaves no room is corrected by one re-entry
        interval = self.timing["T_REFI"]
        for _ in range(2):
            await self.enter()
            ref, rfm = await self.first_windows()
            self.tick = self.quiet_tick(ref, rfm)
            if self.tick is not None:
                return self
            self.correction += (ref.cycle - self.device.ranks[0].next_due) % interval - REF_AFTER_TICK
            await self.leave()
            self.configured = False
        raise AssertionError(f"no timer tick with room for both alerts after re-entry (REFab at {ref.cycle}, "
                             f"RFMab at {rfm.cycle}, tick at {self.device.ranks[0].next_due})")

    async def until(self, cycle):
        if cycle > self.env.cycle:
            await ClockCycles(self.dut.clk, cycle - self.env.cycle)

    async def next_command(self, name, rank, first, cycles):
        await wait_for(self.env, lambda: self.log.find(name, rank, first), cycles,
                       f"{name} to rank {rank} of subchannel 0 from cycle {first}")
        return self.log.find(name, rank, first)[0]

    async def timer_lead(self):
        """Cycles by which an idle rank's REFab comes before the model's tick of its timer."""
        due = self.device.ranks[0].next_due
        refab = await self.next_command("REFab", 0, self.env.cycle, due + 200 - self.env.cycle)
        return due - refab.cycle

    async def configure(self):
        env = self.env
        _, close = check_table(self.table, self.timing, self.build.ranks)
        interval = self.timing["T_REFI"]
        assert LEAD >= close + 1 + -(-self.timing["T_RP"] // 8)
        assert REF_LENGTH >= LEAD + 16 + -(-self.timing["T_RFC"] // 8)
        assert RFM_LENGTH >= LEAD + 16 + -(-self.timing["T_RFM"] // 8) + 2 * self.build.ranks
        assert REF_AFTER_TICK - LEAD + REF_LENGTH + 12 + RFM_LENGTH <= interval
        self.cadence = 2 * interval
        self.configured = True
        await env.reg_write("SAFE_FRAME", SLOT_LEN | len(self.table) << 16)
        await env.reg_write("SAFE_LEAD", LEAD)
        await env.reg_write("CADENCE", self.cadence)
        for slot, entry in enumerate(self.table):
            await env.reg_write(env.regs["SAFE_SLOT"](slot), slot_word(entry))

        # Window offsets last, from the timers' phase. Entry waits 80 cycles
        # after a refresh, so we enter well clear of a tick, and early enough
        # in the interval that the first REF window opens within T_REFI.
        while not 200 <= self.device.ranks[0].next_due - env.cycle <= 320:
            await ClockCycles(self.dut.clk, 16)
        start = env.cycle
        await env.reg_write("SAFE_ACT_CAP", ACT_CAP)
        write = env.cycle - start
        entry = env.cycle + 3 * write + 8
        ref_offset = self.device.ranks[0].next_due - entry + REF_AFTER_TICK - LEAD - self.correction
        rfm_offset = ref_offset + REF_LENGTH + 12
        await env.reg_write("SAFE_REF_WIN", ref_offset | REF_LENGTH << 16)
        await env.reg_write("SAFE_RFM_WIN", rfm_offset | RFM_LENGTH << 16)
        self.entry_written = env.cycle
        self.dut._log.info("%s: REF window offset %d, RFM window offset %d, cadence %d, REFab %d cycles "
                           "ahead of the model's tick", self.name, ref_offset, rfm_offset, self.cadence, self.lead)

    async def first_windows(self):
        interval = self.timing["T_REFI"]
        ref = await self.next_command("REFab", 0, self.entry_written, 3 * interval)
        rfm = await self.next_command("RFMab", 0, self.entry_written, 3 * interval)
        self.dut._log.info("%s: entered by cycle %d, first REF window REFab at %d and cadence RFMab at %d, "
                           "model's tick at %d", self.name, self.on_cycle, ref.cycle, rfm.cycle,
                           self.device.ranks[0].next_due)
        return ref, rfm

    def quiet_tick(self, ref, rfm):
        """A tick with no window from the first alert to the end of the second recovery, or None."""
        env = self.env
        interval = self.timing["T_REFI"]
        busy = [(ref.cycle + k * interval - LEAD - 4, ref.cycle + k * interval - LEAD + REF_LENGTH + 4)
                for k in range(-1, 12)]
        busy += [(rfm.cycle + k * self.cadence - LEAD - 4, rfm.cycle + k * self.cadence - LEAD + RFM_LENGTH + 4)
                 for k in range(-1, 6)]
        before = self.before_tick()
        due = self.device.ranks[0].next_due
        for tick in range(due, due + 8 * interval, interval):
            first, last = tick - before - 16, tick + self.second["span"]
            if first > env.cycle + 16 and all(end < first or begin > last for begin, end in busy):
                return tick
        return None

    def before_tick(self):
        if self.second is AFTER_RELEASE:
            return self.second["before"] + max(self.lead, 0)
        return self.second["before"]

    def reads(self, rng):
        """Reads on subchannel 0 from port 0 (rank 0 slots) and port 2 (rank 1 slots)."""
        requests = []
        amap = self.model.map
        for port in (0, 2):
            places = owned(self.table, port, READ)
            lines = set()
            while len(lines) < READS_PER_PORT:
                rank, bg = rng.choice(places)
                lines.add(amap.address(subchannel=0, rank=rank, bank_group=bg, bank=rng.randrange(4),
                                       row=rng.choice(ROWS), column=rng.randrange(64)))
            preload_zero(self, sorted(lines))
            requests += [self.ports[port].issue_read(line, ident=index % 4) for index, line in enumerate(sorted(lines))]
        return requests


def recovery_faults(log, alert, label):
    """The first RFM of every rank within 180 ns of the alert at the device, no ACT until the release."""
    faults = []
    for rank in alert.ranks:
        first = alert.first_rfm[rank]
        if first is None:
            faults.append(f"{label}: no RFM to rank {rank}")
        elif first - 8 * alert.cycle > ABO_WINDOW_TCK:
            faults.append(f"{label}: first RFM to rank {rank} {first - 8 * alert.cycle} tCK after the alert, "
                          f"window {ABO_WINDOW_TCK}")
    if alert.release is None:
        return faults + [f"{label}: not released"]
    acts = [command for command in log.find("ACT", first=alert.gate_cycle + 1)
            if command.time < alert.release]
    if acts:
        faults.append(f"{label}: ACT before the release at {alert.release} tCK: {acts[:4]}")
    return faults


def describe(log, alert, start):
    """Row commands from the alert to the first ACT after its release."""
    commands = []
    for command in log.commands:
        if command.cycle < start or command.name not in ("REFab", "RFMab", "PREab", "ACT", "PDX"):
            continue
        commands.append(command)
        if command.name == "ACT" and alert.release is not None and command.time >= alert.release:
            break
    listed = ", ".join(f"{command.name} r{command.rank} {command.time - 8 * alert.cycle:+d}" for command in commands)
    return f"alert at cycle {alert.cycle}, release {alert.release}: tCK from the alert {listed or 'none'}"


async def release_of(bench, alert):
    env = bench.env
    await wait_for(env, lambda: alert.release is not None and 8 * env.cycle >= alert.release, 2000,
                   f"release of the alert at cycle {alert.cycle}")
    return env.cycle


async def forced_alert(dut, device):
    device.force_alert()
    await ClockCycles(dut.clk, 2)
    return device.alert


async def critical_rank_second_alert(dut, postpone, timing):
    name = f"{timing['name']}-postpone{postpone}"
    bench = CriticalBench(dut, name, timing)
    env = bench.env
    env.watchdog(200_000)
    await bench.start(postpone)
    device = bench.device
    log = bench.log
    rng = random.Random(named_seed(name))
    critical = max(postpone - 1, 1)
    tick = bench.tick
    ranks = range(env.rank_count)

    await bench.until(tick - bench.before_tick())
    first = await forced_alert(dut, device)

    # After the release, with both ranks idle and critical
    if timing is AFTER_RELEASE:
        released = await release_of(bench, first)
        assert released < tick - max(bench.lead, 0), (
            f"the first recovery ended at cycle {released}, after the refresh tick at {tick}")
        await bench.until(max(tick + SECOND_AFTER_TICK, released + 4))
        debts = [device.debt(rank) for rank in ranks]
        assert not log.find("ACT", first=released), "ACT between the two alerts"

    # As the last tRFM of the first recovery ends, with both ranks critical since the tick
    else:
        await bench.until(tick + 1)
        debts = [device.debt(rank) for rank in ranks]
        while first.release is None:
            await ClockCycles(dut.clk, 1)
        released = -(-first.release // 8)
        assert first.last_rfm.cycle < tick - max(bench.lead, 0), (
            f"the first recovery's last RFM at cycle {first.last_rfm.cycle} came after the refresh tick at {tick}")
        await bench.until(released - 2)
    assert all(debt >= critical for debt in debts), f"debts {debts} before the second alert, critical level {critical}"

    second = await forced_alert(dut, device)
    assert second is not first and not second.running_rfm
    requests = bench.reads(rng)
    for request in requests:
        await request.wait()
    await ClockCycles(dut.clk, 200)

    # A critical rank takes a REFab before its first RFM when the alert comes
    # before ACTs resume. An alert after the release is a fresh one, so the
    # rank's REFab then follows its first RFM and still goes before ACTs resume.
    faults = recovery_faults(log, first, "first alert") + recovery_faults(log, second, "second alert")
    resumed = log.find("ACT", first=second.gate_cycle + 1)
    for rank in second.ranks:
        rfm = second.first_rfm[rank]
        refabs = log.find("REFab", rank, first.last_rfm.cycle + 1)
        before_rfm = [command for command in refabs if rfm is not None and command.time < rfm]
        before_acts = [command for command in refabs if not resumed or command.cycle < resumed[0].cycle]
        listed = ", ".join(f"{command.time - 8 * second.cycle:+d} tCK" for command in before_acts) or "none"
        if timing is AS_RECOVERY_ENDS and not before_rfm:
            faults.append(f"second alert: no REFab to critical rank {rank} before its first RFM "
                          f"(before ACTs resumed: {listed})")
        if timing is AFTER_RELEASE and (before_rfm or not before_acts):
            faults.append(f"second alert, a fresh one: critical rank {rank} must take its first RFM and then "
                          f"a REFab before ACTs resume (REFabs before ACTs resumed: {listed})")
    windows = (log.find("RFMab", first=first.cycle - LEAD, last=second.cycle - 1)
               + log.find("REFab", first=first.cycle - LEAD, last=first.last_rfm.cycle))
    dut._log.info("%s: POSTPONE %d, tick at %d, debts %s before the second alert, which came %d cycles after "
                  "the first release\n  first: %s\n  second: %s", name, postpone, tick, debts,
                  second.cycle - released, describe(log, first, first.cycle), describe(log, second, second.cycle))
    log.stop()
    await bench.finish()
    assert len(windows) == len(first.ranks), f"other refreshes or RFMs around the first recovery: {windows}"
    assert resumed, "no ACT after the second recovery"
    assert not faults, "\n".join(faults)


@cocotb.test()
@only_on("large")
async def critical_rank_alert_after_release_postpone_1(dut):
    await critical_rank_second_alert(dut, 1, AFTER_RELEASE)


@cocotb.test()
@only_on("large")
async def critical_rank_alert_after_release_postpone_2(dut):
    await critical_rank_second_alert(dut, 2, AFTER_RELEASE)


@cocotb.test()
@only_on("large")
async def critical_refab_as_recovery_ends_postpone_1(dut):
    await critical_rank_second_alert(dut, 1, AS_RECOVERY_ENDS)


@cocotb.test()
@only_on("large")
async def critical_refab_as_recovery_ends_postpone_2(dut):
    await critical_rank_second_alert(dut, 2, AS_RECOVERY_ENDS)
