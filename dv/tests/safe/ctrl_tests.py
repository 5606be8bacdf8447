"""Timing-safe sequencer and windows of one subchannel: leaving, against the rules for entry and exit."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

OFF, ENTERING, ON, LEAVING = 0, 1, 2, 3
REFAB, RFMAB = 3, 5

# Short windows keep each entry and exit to a few hundred cycles
CONFIG = dict(t_rfc=80, t_refi_cyc=200, cadence_cyc=400, rfm_count=0, lead=20,
              ref_offset=40, ref_len=60, rfm_offset=120, rfm_len=70)


class CtrlBench:
    def __init__(self, dut, **config):
        self.dut = dut
        self.config = dict(CONFIG, **config)
        self.cycle = 0
        self.on_at = None
        self.issue = None
        self.errors = []

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        for name, value in self.config.items():
            getattr(dut, name).value = value
        dut.timing_safe.value = 0
        dut.queues_empty.value = 1
        dut.engine_busy.value = 0
        dut.row_valid.value = 0
        dut.row_cmd.value = 0
        dut.row_rank.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    @property
    def state(self):
        return int(self.dut.state.value)

    async def step(self, cycles=1):
        """One cycle each: the maintenance path issues a window's request one cycle after it is seen."""
        dut = self.dut
        for _ in range(cycles):
            if self.issue is not None:
                dut.row_valid.value = 1
                dut.row_cmd.value, dut.row_rank.value = self.issue
            else:
                dut.row_valid.value = 0
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
            issued = self.issue is not None
            self.issue = None
            if int(dut.req_valid.value) and not issued:
                self.issue = (int(dut.req_cmd.value), int(dut.req_rank.value))
            state = self.state
            if state == ON and self.on_at is None:
                self.on_at = self.cycle
            if state == OFF:
                self.on_at = None
                busy = {name: int(getattr(dut, name).value) for name in ("req_valid", "claim", "hold_ahead")}
                if any(busy.values()):
                    self.errors.append(f"cycle {self.cycle}: mode off with a window running {busy}")
                    self.issue = None

    @property
    def tau(self):
        return self.cycle - self.on_at

    async def enter(self):
        self.dut.timing_safe.value = 1
        for _ in range(400):
            await self.step()
            if self.state == ON:
                return
        raise AssertionError(f"mode not on after 400 cycles, state {self.state}")

    async def leave(self, limit):
        """Clear TIMING_SAFE and return the cycles until the state reads off."""
        self.dut.timing_safe.value = 0
        for n in range(limit):
            await self.step()
            if self.state == OFF:
                return n + 1
        raise AssertionError(f"state {self.state} {limit} cycles after TIMING_SAFE was cleared")


def leave_limit(config):
    """Longest time leaving can take with no slot in flight: a REF window and a deferred RFM window."""
    return config["ref_len"] + config["rfm_len"] + 16


@cocotb.test()
async def leaving_ends_with_a_request_left(dut):
    """A request that no slot of its port names stays queued, and leaving still reaches off."""
    bench = CtrlBench(dut)
    await bench.reset()
    await bench.enter()
    dut.queues_empty.value = 0
    await bench.step(30)
    await bench.leave(leave_limit(bench.config))
    await bench.step(400)
    assert not bench.errors, "\n".join(bench.errors[:10])


async def sweep(dut, config, clears):
    """Enter, clear TIMING_SAFE at each tau in clears, and check that no window runs once off is read."""
    bench = CtrlBench(dut, **config)
    await bench.reset()
    for clear in clears:
        await bench.enter()
        await bench.step(clear - bench.tau)
        await bench.leave(leave_limit(bench.config))
        # A window that opened at off would claim at LEAD and issue after that
        await bench.step(config.get("lead", CONFIG["lead"]) + 40)
        assert not bench.errors, f"TIMING_SAFE cleared at tau {clear}:\n" + "\n".join(bench.errors[:10])


@cocotb.test()
async def no_window_after_off(dut):
    """Clearing TIMING_SAFE on every cycle around the opening of a REF and an RFM window."""
    ahead = 4
    ref_open = CONFIG["ref_offset"] - ahead
    rfm_open = CONFIG["rfm_offset"] - ahead
    clears = list(range(ref_open - 6, ref_open + 4)) + list(range(rfm_open - 6, rfm_open + 4))
    await sweep(dut, CONFIG, clears)


@cocotb.test()
async def deferred_rfm_window_runs_before_off(dut):
    """With the first RFM window inside the first REF window it is deferred, and a clear during the REF
    window leaves the mode only after the RFM window has run."""
    config = dict(CONFIG, rfm_offset=60)
    clears = list(range(config["ref_offset"], config["ref_offset"] + config["ref_len"], 6))
    await sweep(dut, config, clears)
