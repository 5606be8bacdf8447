"""Patrol scrub progress while every port keeps both queues full."""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, RandomTraffic, SequentialTraffic, latency_report, named_seed

CAPACITY_MB = 1
SCRUB_INTERVAL = 2
WEIGHTS = {"large": (256, 128, 256, 384, 512, 128, 256, 512), "small": (384, 128)}
FIGURES = "scrub.txt"
WARMUP_CYCLES = 1000
BASELINE_CYCLES = 4000

# A port's share of the port bandwidth may move this much further from its
# weight's share when the scrubber runs
SHARE_SHIFT = 0.02


def offer_delay():
    """Cycles from one admission to the offer of the next line: never the cycle right after."""
    return max(SCRUB_INTERVAL, 2)


def wait_bound(wr_age_cap, write_latency):
    """Scrub bound: overdue after SCRUB_INTERVAL, then every older write-queue entry leaves."""
    return SCRUB_INTERVAL + wr_age_cap + 320 + write_latency


def pass_bound(wait, wr_age_cap, lines):
    """A whole pass: every line offered and admitted in turn, a stop at the limit of
    outstanding scrub reads after each at worst, then the last reads returned."""
    leave = wr_age_cap + 320
    return lines * (offer_delay() + wait + leave) + leave


class ScrubWatch:
    """SCRUB_ADDR of every subchannel polled back to back: the cycle each value was first seen."""

    def __init__(self, env, bound):
        self.env = env
        self.bound = bound
        self.seen = [[] for _ in range(env.subchannel_count)]
        self.wrapped = [None] * env.subchannel_count
        self.polled = [None] * env.subchannel_count
        self.poll_gap = 0

    async def poll(self, k):
        value = await self.env.reg_read(f"SCRUB_ADDR({k})")
        cycle = self.env.cycle
        if self.polled[k] is not None:
            self.poll_gap = max(self.poll_gap, cycle - self.polled[k])
        self.polled[k] = cycle
        history = self.seen[k]
        if history and value < history[-1][1] and self.wrapped[k] is None:
            self.wrapped[k] = cycle
        if not history or value != history[-1][1]:
            history.append((cycle, value))
        elif self.wrapped[k] is None:
            held = cycle - history[-1][0]
            assert held <= offer_delay() + self.bound, (
                f"subchannel {k}: SCRUB_ADDR held line {history[-1][1]} for {held} cycles, "
                f"offer after {offer_delay()} and wait bound {self.bound}")

    def waits(self, k, subchannels):
        """Per line, the hold of SCRUB_ADDR less the offer delay, from one step to the next.

        A step seen between two polls can lie anywhere in the poll gap, so
        each figure is within one gap of the true wait.
        """
        history = [entry for entry in self.seen[k]
                   if self.wrapped[k] is None or entry[0] < self.wrapped[k]]
        waits = []
        for (first, value), (second, following) in zip(history, history[1:]):
            lines = (following - value) // subchannels
            waits.append((value, (second - first) / max(lines, 1) - offer_delay()))
        return waits


def random_misses(bench, name, rng):
    """Full-line reads and writes at random lines below the capacity, up to the
    AXI limits of every port, so both queues stay full."""
    lines = [LINE_BYTES * number for number in range((CAPACITY_MB << 20) // LINE_BYTES)]
    return [RandomTraffic(bench.ports[port], f"{name}-port{port}", rng.sample(lines, 2048),
                          write_fraction=1 / 3, partial_fraction=0.0, narrow_fraction=0.0, depth=48, ids=8)
            for port in range(bench.build.ports)]


def row_hit_streams(bench, name, rng):
    """Each port walks its own part of the capacity line by line, one write in four.

    The reads are row hits and leave the read queue about as fast as they
    come, so some port has a read eligible for admission in almost every
    cycle while the writes keep the write queue full.
    """
    region = (CAPACITY_MB << 20) // bench.build.ports
    return [SequentialTraffic(bench.ports[port], f"{name}-port{port}", port * region, region // LINE_BYTES,
                              write_fraction=0.25, depth=48, ids=8)
            for port in range(bench.build.ports)]


@cocotb.test()
@only_on("large")
async def scrub_progress_under_full_queues(dut):
    await scrub_progress(dut, "scrub-full-queues", random_misses)


@cocotb.test()
@only_on("small")
async def scrub_progress_under_row_hit_streams(dut):
    await scrub_progress(dut, "scrub-row-hits", row_hit_streams)


async def scrub_progress(dut, name, load):
    bench = await Bench(dut, name).start()
    env = bench.env
    build = bench.build
    rng = random.Random(named_seed(name))
    regs = env.regs
    weights = WEIGHTS[bench.build_name]
    wr_age_cap = (await env.reg_read("WR_AGE_CAP")) & 0xFFFF
    write_latency = (await env.reg_read("PHY_CFG")) & 0xF
    lines_per_subchannel = (CAPACITY_MB << 20) // LINE_BYTES // build.subchannels
    bound = wait_bound(wr_age_cap, write_latency)
    whole_pass = pass_bound(bound, wr_age_cap, lines_per_subchannel)
    env.watchdog(WARMUP_CYCLES + BASELINE_CYCLES + whole_pass + 20000)

    await env.reg_write("CAPACITY", CAPACITY_MB)
    bench.model.capacity_mb = CAPACITY_MB
    for port, weight in enumerate(weights):
        await env.reg_write(f"QOS_QUANTUM({port})", weight)
        await env.reg_write(f"QOS_BYTE_RATE({port})", 0xFFFF)

    generators = load(bench, name, rng)
    tasks = [cocotb.start_soon(generator.run(count=10 ** 7)) for generator in generators]
    await ClockCycles(dut.clk, WARMUP_CYCLES)

    def port_bytes():
        return [stats.read_bytes + stats.write_bytes for stats in bench.model.stats]

    before = port_bytes()
    await ClockCycles(dut.clk, BASELINE_CYCLES)
    baseline = [after - start for after, start in zip(port_bytes(), before)]

    await env.reg_write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await env.reg_write("CTRL", env.ctrl | regs["CTRL_SCRUB_EN"])
    started = env.cycle
    before = port_bytes()
    watch = ScrubWatch(env, bound)
    while None in watch.wrapped:
        for k in range(build.subchannels):
            if watch.wrapped[k] is None:
                await watch.poll(k)
        assert env.cycle - started <= whole_pass, f"no whole pass within {whole_pass} cycles"
    elapsed = env.cycle - started
    scrubbed = [after - start for after, start in zip(port_bytes(), before)]
    passes = [await env.reg_read(f"SCRUB_PASS({k})") for k in range(build.subchannels)]
    await env.reg_write("CTRL", env.ctrl & ~regs["CTRL_SCRUB_EN"])
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task

    rows = ["port  weight  weight share  baseline B/cycle  share  scrubbed B/cycle  share"]
    for port, weight in enumerate(weights):
        rows.append(f"{port:>4} {weight:>7} {weight / sum(weights):>13.1%} {baseline[port] / BASELINE_CYCLES:>16.2f} "
                    f"{baseline[port] / sum(baseline):>6.1%} {scrubbed[port] / elapsed:>17.2f} "
                    f"{scrubbed[port] / sum(scrubbed):>6.1%}")
    figures = []
    for k in range(build.subchannels):
        waits = watch.waits(k, build.subchannels)
        worst = max(waits, key=lambda item: item[1], default=(None, 0))
        mean = sum(wait for _, wait in waits) / max(len(waits), 1)
        finished = watch.wrapped[k] - started
        figures.append(f"subchannel {k}: pass in {finished} cycles (bound {whole_pass}), {finished / lines_per_subchannel:.1f} "
                       f"cycles per line, worst wait {worst[1]:.0f} cycles at SCRUB_ADDR {worst[0]}, mean of the "
                       f"steps {mean:.1f} (bound {bound}, polls up to {watch.poll_gap} cycles apart)")
    report = [f"{name}: {lines_per_subchannel} lines per subchannel at SCRUB_INTERVAL {SCRUB_INTERVAL}",
              *figures, *rows, latency_report(bench.model)]
    Path(FIGURES).write_text("".join(f"{line}\n" for line in report))
    dut._log.info("%s", "\n".join(report))
    await bench.finish()
    assert all(count >= 1 for count in passes), f"SCRUB_PASS {passes} after the pass"
    # With full queues the reserve rule, not the quantum, decides which port
    # gets a freed entry, so the shares are compared with the weights as they
    # were with the scrubber off
    weight_share = [weight / sum(weights) for weight in weights]
    before_share = [value / sum(baseline) for value in baseline]
    after_share = [value / sum(scrubbed) for value in scrubbed]
    moved = [port for port in range(build.ports) if abs(after_share[port] - weight_share[port])
             > abs(before_share[port] - weight_share[port]) + SHARE_SHIFT]
    assert not moved, (f"ports {moved} moved more than {SHARE_SHIFT:.0%} further from their weight's share "
                       f"when the scrubber ran")
