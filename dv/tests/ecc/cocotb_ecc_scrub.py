"""Patrol scrubber against the walk model: order, interval, reads out, passes, enable."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from tests.ecc import scrub_model as sm

BUILD = sm.LARGE if os.environ.get("TB_BUILD", "large") == "large" else sm.SMALL
SUBCH = int(os.environ.get("TB_SUBCH", "0"))


class Bench:
    """Drives admission and read returns and checks every cycle against the model."""

    def __init__(self, dut, seed, ready_prob=1.0, return_delay=(8, 40)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.return_delay = return_delay
        self.cycle = 0
        self.cfg = dict(enable=1, scrub_en=0, timing_safe=0, hash_en=0, scrub_interval=1,
                        capacity_mb=1)
        self.line = 0
        self.passes = 0
        self.returns = []
        self.outstanding = 0
        self.last_admit = None
        self.run_start = 0
        self.was_running = False
        self.admitted = []
        self.pass_end_at = None
        self.last_cfg = dict(self.cfg)
        self.changed_at = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2.5, unit="ns").start())
        self.dut.rst_n.value = 0
        self.drive(ready=0, done=0)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # The first cycle out of reset passes before the first step
        self.run_start = -1
        self.was_running = bool(self.running())

    def drive(self, ready, done):
        for name, value in self.cfg.items():
            getattr(self.dut, name).value = value
        self.dut.req_ready.value = ready
        self.dut.done.value = done

    def running(self):
        c = self.cfg
        return c["enable"] and c["scrub_en"] and not c["timing_safe"]

    def interval(self):
        return max(self.cfg["scrub_interval"], 1)

    async def step(self):
        await FallingEdge(self.dut.clk)
        running = self.running()
        if self.cfg != self.last_cfg:
            self.changed_at = self.cycle
            self.last_cfg = dict(self.cfg)
        if running and not self.was_running:
            self.run_start = self.cycle
        self.was_running = running
        done = 1 if self.returns and self.returns[0] <= self.cycle else 0
        if done:
            self.returns.pop(0)
        ready = int(self.rng.random() < self.ready_prob)
        self.drive(ready, done)
        await ReadOnly()
        self.check(ready, done, running)
        self.cycle += 1

    def check(self, ready, done, running):
        dut = self.dut
        if self.pass_end_at is not None and int(dut.passes.value) == self.passes + 1:
            self.end_pass()
        valid = int(dut.req_valid.value)
        lines = sm.lines_below(BUILD, self.cfg["capacity_mb"])
        address = sm.line_address(BUILD, SUBCH, self.line)
        assert int(dut.line_addr.value) == (address >> 6) & 0xFFFFFFFF, \
            f"cycle {self.cycle}: SCRUB_ADDR {int(dut.line_addr.value):#x}, line {self.line}"
        assert int(dut.passes.value) == self.passes, \
            f"cycle {self.cycle}: passes {int(dut.passes.value)}, model {self.passes}"

        # The line after the last one ends the pass once every read is back
        if self.line >= lines and self.line > 0 and self.outstanding == 0:
            if self.pass_end_at is None:
                self.pass_end_at = self.cycle
            assert self.cycle - self.pass_end_at <= 2, f"cycle {self.cycle}: pass did not end"
        if valid:
            assert running, f"cycle {self.cycle}: request while the scrubber is off"
            assert self.line < lines, f"cycle {self.cycle}: request at line {self.line} of {lines}"
            assert self.outstanding < BUILD.outstanding_max, f"cycle {self.cycle}: too many out"
            assert self.cycle - self.run_start >= self.interval() - 1
            if self.last_admit is not None:
                spacing = self.cycle - self.last_admit
                assert spacing >= self.interval(), f"cycle {self.cycle}: {spacing} after the last"
            want = sm.decode(BUILD, address, self.cfg["hash_en"])
            assert int(dut.req_addr.value) == want, \
                f"cycle {self.cycle}: line {self.line} addr {int(dut.req_addr.value):#x}, model {want:#x}"
            assert int(dut.req_write.value) == 1 and int(dut.req_scrub.value) == 1
            assert int(dut.req_partial.value) == 0 and int(dut.req_lat_class.value) == 0
        elif running and self.line < lines and self.outstanding < BUILD.outstanding_max:
            # A request is due two cycles after the interval, the capacity or the
            # pass end, the decode included
            due = max(self.run_start + self.interval(), self.changed_at + 2)
            if self.last_admit is not None:
                due = max(due, self.last_admit + max(self.interval(), 2))
            assert self.cycle <= due + 1, f"cycle {self.cycle}: request overdue since {due}"
        if valid and ready:
            self.admitted.append(self.line)
            self.line += 1
            self.outstanding += 1
            self.last_admit = self.cycle
            back = self.cycle + self.rng.randint(*self.return_delay)
            self.returns.append(max([back] + [r + 1 for r in self.returns[-1:]]))
        if done:
            self.outstanding -= 1

    def end_pass(self):
        self.passes += 1
        self.line = 0
        self.pass_end_at = None
        self.changed_at = self.cycle

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.run(1)
        raise AssertionError(f"{what} not reached in {limit} cycles")


@cocotb.test()
async def full_pass(dut):
    """One whole pass of 1 MiB with hashing and backpressure, then line 0 again."""
    bench = Bench(dut, seed=31, ready_prob=0.7)
    bench.cfg.update(scrub_en=1, hash_en=1, scrub_interval=0)
    await bench.start()
    lines = sm.lines_below(BUILD, 1)
    await bench.run_until(lambda: bench.passes == 1, 8 * lines, "first pass")
    assert bench.admitted == list(range(lines)), "lines skipped or repeated"
    await bench.run_until(lambda: bench.line == 20, 400, "second pass start")
    assert bench.admitted[lines:] == list(range(20))


@cocotb.test()
async def reads_out_bound(dut):
    """Slow returns hold the scrubber at a quarter of the write queue."""
    bench = Bench(dut, seed=32, return_delay=(200, 260))
    bench.cfg.update(scrub_en=1, scrub_interval=2)
    await bench.start()
    await bench.run(1000)
    assert len(bench.admitted) >= 3 * BUILD.outstanding_max


@cocotb.test()
async def interval_and_enable(dut):
    """Spacing follows SCRUB_INTERVAL; SCRUB_EN, TIMING_SAFE and init stop and resume the walk."""
    bench = Bench(dut, seed=33, ready_prob=0.5)
    bench.cfg.update(scrub_en=1, scrub_interval=37)
    await bench.start()
    await bench.run(800)
    walked = len(bench.admitted)
    assert walked >= 15
    for key, off in (("scrub_en", 0), ("timing_safe", 1), ("enable", 0)):
        bench.cfg[key] = off
        held = bench.line
        await bench.run(300)
        assert bench.line == held, f"{key}: walked while off"
        bench.cfg[key] = 1 - off
        await bench.run(300)
        assert bench.line > held, f"{key}: no resume"
    bench.cfg["scrub_interval"] = 5
    await bench.run(300)


@cocotb.test()
async def capacity_lowered(dut):
    """A capacity at or below the walk ends the pass; zero capacity leaves the walk idle."""
    bench = Bench(dut, seed=34, return_delay=(20, 30))
    bench.cfg.update(scrub_en=1, scrub_interval=3)
    await bench.start()
    await bench.run(600)
    assert bench.line > 50
    bench.cfg["capacity_mb"] = 0
    await bench.run_until(lambda: bench.passes == 1, 200, "pass end at zero capacity")
    await bench.run(200)
    assert bench.line == 0 and bench.passes == 1
    bench.cfg["capacity_mb"] = 1
    await bench.run(200)
    assert bench.admitted[-1] > 10 and bench.admitted.count(0) == 2
