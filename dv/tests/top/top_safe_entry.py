"""Timing-safe mode at entry and exit: banks at the first slots, requests no slot serves, windows at off."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_ddr5 import ROW_COMMANDS, TIMER_SKEW, Command
from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import PortSet, named_seed
from top_safe import READ, REF_WINDOW, RFM_WINDOW, STATE_LEAVING, STATE_OFF, STATE_ON, WRITE, SafeBench, preload_zero

# Example table of the slot rules: reads of bank groups 0 to 7, writes of
# bank groups 0 to 7 and one idle slot, owners alternating, so port 0 owns
# the even bank groups and port 1 the odd ones
EXAMPLE_TABLE = ([(slot % 2, READ, slot, 0) for slot in range(8)]
                 + [(slot % 2, WRITE, slot, 0) for slot in range(8)] + [None])

ENTRY_DELAYS = range(2, 21, 3)


class RowLog:
    """Row commands of one subchannel as the device model takes them, each REFab with the debt it met."""

    def __init__(self, device):
        self.device = device
        self.commands = []
        self.refreshes = []
        device.step = self._step

    def _step(self, cycle, row=None, column=None):
        if row is not None:
            code, rank, bg, bank, address, phase = row
            name = ROW_COMMANDS.get(code, f"row{code}")
            self.commands.append(Command(cycle, phase, name, rank, bg, bank, address))
            if name == "REFab" and rank < self.device.rank_count:
                state = self.device.ranks[rank]
                self.refreshes.append((cycle, rank, self.device.debt(rank), state.next_due))
        return type(self.device).step(self.device, cycle, row, column)

    def find(self, name, first=0):
        return [command for command in self.commands if command.name == name and command.cycle >= first]

    def stop(self):
        del self.device.step


class EntryBench(SafeBench):
    """The example table of the slot rules on rank 0 of the small build."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.table = list(EXAMPLE_TABLE)

    def own_bank_groups(self, port):
        return sorted({entry[2] for entry in self.table if entry is not None and entry[0] == port})

    async def wait_state(self, wanted, cycles, what):
        start = self.env.cycle
        while (state := await self.state()) != wanted:
            assert self.env.cycle - start <= cycles, (
                f"{what}: SAFE_STATUS.STATE {state} after {self.env.cycle - start} cycles")
        return self.env.cycle


def open_banks(device):
    return [(index, bank_id, rank.open_row[bank_id]) for index, rank in enumerate(device.ranks)
            for bank_id in range(len(rank.open_row)) if rank.open_row[bank_id] is not None]


# Entry with rows left open by the drain

def owner_burst(bench, rng, reads, writes, used):
    """One-line reads and partial writes of both owners to their own bank groups, bank 0.

    Every line is new to the run, because preloading a line again would reset the
    model's copy of it but not the device's.
    """
    amap = bench.model.map
    requests = []
    for port in (0, 1):
        groups = bench.own_bank_groups(port)
        lines = []
        while len(lines) < reads + writes:
            line = amap.address(bank_group=rng.choice(groups), bank=0, row=rng.randrange(0x100, 0x104),
                                column=rng.randrange(64))
            if line not in used:
                used.add(line)
                lines.append(line)
        preload_zero(bench, lines)
        driver = bench.ports[port]
        for index, line in enumerate(lines[:reads]):
            requests.append(driver.issue_read(line, ident=index % 4))
        for index, line in enumerate(lines[reads:]):
            data = rng.randbytes(LINE_BYTES)
            strobes = [int(rng.random() < 0.5) for _ in range(LINE_BYTES)]
            requests.append(driver.issue_write(line, data, length=2, ident=index % 4, strobes=strobes))
    return requests


@cocotb.test()
@only_on("small")
async def entry_closes_rows_before_first_slot(dut):
    """Open page policy, sixteen owner requests and TIMING_SAFE set a few cycles after them."""
    name = "safe-entry-open-rows"
    bench = EntryBench(dut, name)
    env = bench.env
    env.watchdog(60_000)
    await bench.start(mode=False)
    await bench.configure()
    rng = random.Random(named_seed(name))
    device = env.dev[0]

    used = set()
    for delay in ENTRY_DELAYS:
        requests = owner_burst(bench, rng, reads=4, writes=4, used=used)
        await ClockCycles(dut.clk, delay)
        await env.reg_write("CTRL", env.ctrl | env.regs["CTRL_TIMING_SAFE"])
        on = await bench.wait_state(STATE_ON, bench.entry_bound() + 64, "entry")
        for request in requests:
            await request.wait()
        dut._log.info("set %d cycles after the requests: on at cycle %d, banks open now %s", delay, on,
                      open_banks(device))
        env.check()
        await bench.leave(cycles=2 * bench.cadence)

    await bench.finish()
    status = await env.reg_read("SAFE_STATUS")
    assert not (status >> 4) & 3, f"CONFIG_ERR set: SAFE_STATUS 0x{status:x}"


# A request that no slot of its port serves

@cocotb.test()
@only_on("small")
async def leaving_serves_write_to_unowned_bank_group(dut):
    """Port 0 owns the even bank groups and writes one full line to bank group 1 in the mode."""
    name = "safe-unowned-write"
    bench = EntryBench(dut, name)
    env = bench.env
    env.watchdog(30_000)
    await bench.start()
    assert 1 not in bench.own_bank_groups(0)

    line = bench.model.map.address(bank_group=1, bank=2, row=0x123, column=5)
    data = random.Random(named_seed(name)).randbytes(LINE_BYTES)
    write = bench.ports[0].issue_write(line, data, length=2, ident=1)
    await write.wait()
    written = env.cycle

    # Leaving, bounded by two cadence periods
    await env.reg_write("CTRL", env.ctrl & ~env.regs["CTRL_TIMING_SAFE"])
    start = env.cycle
    off = None
    while env.cycle - start <= 2 * bench.cadence:
        state = await bench.state()
        if state == STATE_OFF:
            off = env.cycle
            break
        assert state == STATE_LEAVING, f"SAFE_STATUS.STATE {state} while leaving"

    # Admission is stopped while leaving, so the read-back only goes once off
    if off is not None:
        await env.wait_line(line, cycles=2000)
        await bench.ports[0].read(line, ident=2)
    await bench.finish()
    stored = env.dev[0].line(*env.locate(line)[1:])
    assert off is not None, (
        f"leaving not done {env.cycle - start} cycles after TIMING_SAFE was cleared: SAFE_STATUS.STATE {state}, "
        f"write to bank group 1 acknowledged at cycle {written}, in the device: {stored is not None}")


# Windows after the mode reaches off

@cocotb.test()
@only_on("small")
async def no_window_after_off(dut):
    """Each RFM window falls due inside a REF window, and TIMING_SAFE is cleared in that REF window."""
    name = "safe-window-at-off"
    bench = EntryBench(dut, name)
    env = bench.env
    env.watchdog(30_000)
    await bench.start(mode=False)
    await bench.configure()

    # RFM window offset inside the first REF window, so every RFM window is
    # deferred to the end of a REF window (CONFIG_ERR, by the window rules)
    rfm_offset = REF_WINDOW[0] + 40
    await env.reg_write("SAFE_RFM_WIN", rfm_offset | RFM_WINDOW[1] << 16)
    device = env.dev[0]
    log = RowLog(device)
    await bench.enter()
    tau_zero = bench.on_cycle

    # Clear once the REF window's REFab is seen, with the RFM window pending
    first = tau_zero - 16
    for _ in range(bench.cadence):
        if log.find("REFab", first) and not log.find("RFMab", first):
            break
        await RisingEdge(dut.clk)
    refab = log.find("REFab", first)
    assert refab and not log.find("RFMab", first), "no REFab of the first REF window before its RFMab"
    await env.reg_write("CTRL", env.ctrl & ~env.regs["CTRL_TIMING_SAFE"])
    cleared = env.cycle
    off = await bench.wait_state(STATE_OFF, 2 * bench.cadence, "leaving")

    await ClockCycles(dut.clk, 600)
    log.stop()
    await bench.finish()
    late = [command for command in log.commands if command.cycle > off and command.name == "RFMab"]
    dut._log.info("REFab at %d, TIMING_SAFE cleared at %d, off read at %d, RFMab after off %s",
                  refab[0].cycle, cleared, off, late[:4])
    assert not device.alerts, f"alerts at cycles {[alert.cycle for alert in device.alerts]}"
    assert not late, f"RFMab with no alert after SAFE_STATUS read off at cycle {off}: {late[:4]}"


# A REF window falls due inside an RFM window, with PULLIN 0, so a REFab
# after off at zero debt away from a timer tick can only be the window's

REF_INSIDE_RFM = 100
SHORT_RFM_WINDOW = (20, 340)
NO_PULLIN = 0x08


@cocotb.test()
@only_on("small")
async def no_ref_window_after_off(dut):
    """Each REF window falls due inside an RFM window of two RFMs, and TIMING_SAFE is cleared in that RFM window."""
    name = "safe-ref-window-at-off"
    bench = EntryBench(dut, name)
    env = bench.env
    env.watchdog(30_000)
    await env.start(seed=named_seed(name))
    await env.reg_write("REF_CFG", NO_PULLIN)
    await bench.bring_up(mode=False)
    bench.ports = PortSet(env, bench.model)
    await env.reg_write("CTRL", env.ctrl_value({"RFM_COUNT": 1}))
    await bench.configure()
    await env.reg_write("SAFE_RFM_WIN", SHORT_RFM_WINDOW[0] | SHORT_RFM_WINDOW[1] << 16)
    await env.reg_write("SAFE_REF_WIN", REF_INSIDE_RFM | REF_WINDOW[1] << 16)
    device = env.dev[0]
    log = RowLog(device)

    # Enter just after a refresh, so the rank's next tick comes late in the
    # first T_REFI, after the deferred REF window
    refreshed = len(device.ranks[0].refresh_log)
    for _ in range(2 * bench.timing["T_REFI"]):
        if len(device.ranks[0].refresh_log) > refreshed:
            break
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 100)
    await bench.enter()
    tau_zero = bench.on_cycle

    # Clear once the RFM window's first RFMab is seen, with the REF window pending
    for _ in range(bench.cadence):
        if log.find("RFMab", tau_zero - 16):
            break
        await RisingEdge(dut.clk)
    rfmab = log.find("RFMab", tau_zero - 16)
    assert rfmab and not log.find("REFab", tau_zero - 16), "no RFMab of the first RFM window before its REFab"
    await env.reg_write("CTRL", env.ctrl & ~env.regs["CTRL_TIMING_SAFE"])
    cleared = env.cycle
    off = await bench.wait_state(STATE_OFF, 2 * bench.cadence, "leaving")

    await ClockCycles(dut.clk, 600)
    log.stop()
    await bench.finish()
    after = [entry for entry in log.refreshes if entry[0] > off]
    pulled = [(cycle, rank, debt) for cycle, rank, debt, due in after
              if debt <= -device.pullin and due - cycle > TIMER_SKEW]
    dut._log.info("RFMab at %d, TIMING_SAFE cleared at %d, off read at %d, REFab after off "
                  "(cycle, rank, debt, next tick) %s", rfmab[0].cycle, cleared, off, after[:4])
    assert not device.alerts, f"alerts at cycles {[alert.cycle for alert in device.alerts]}"
    assert not pulled, (
        f"REFab after SAFE_STATUS read off at cycle {off} at a debt of {pulled[0][2]} with PULLIN 0, "
        f"away from a timer tick (cycle, rank, debt) {pulled[:4]}")
