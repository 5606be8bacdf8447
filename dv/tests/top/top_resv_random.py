"""Latency-class bank reservations under shared-line traffic on drawn seeds, checked by the progress assertion."""

import random

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from tb.vt_cases import seeded
from tb.vt_env import CLK_PERIOD_NS, only_on
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, RandomTraffic, latency_report, named_seed
from top_resv_progress import SharedLineTraffic, random_valid

BANK_COUNT = 6
ROW_COUNT = 3
ROW_SPAN = 0x800
COLUMNS = 8
LINE_COUNT = 48
REQUESTS = 300
DEPTH = 32
ANSWER_CYCLES = 40000

# Hash, power-down, self-refresh, LAT_EN and LAT_PORT 2, with one RFM per alert
PARTIAL_CTRL = 0x22C3
PARTIAL_WATERMARK = (12, 2)


def shared_lines(bench, rng):
    """48 lines drawn from eight columns of three rows in each of six banks, over every subchannel and rank."""
    build = bench.build
    banks = set()
    while len(banks) < BANK_COUNT:
        banks.add((rng.randrange(build.subchannels), rng.randrange(build.ranks), rng.randrange(8), rng.randrange(4)))
    rows = rng.sample(range(ROW_SPAN), ROW_COUNT)
    amap = bench.model.map
    pool = [amap.address(subchannel=subchannel, rank=rank, bank_group=group, bank=bank, row=row, column=column)
            for subchannel, rank, group, bank in sorted(banks) for row in rows for column in range(COLUMNS)]
    return sorted(rng.sample(pool, LINE_COUNT)), sorted(banks), rows


async def run_all(bench, name, latency_port, generators):
    """Run every port's generator; fail naming the open requests if they are not all answered in time."""
    env = bench.env
    tasks = [cocotb.start_soon(generator.run(REQUESTS)) for generator in generators]
    try:
        for task in tasks:
            await with_timeout(task, ANSWER_CYCLES * CLK_PERIOD_NS, "ns")
    except SimTimeoutError:
        pending = bench.model.outstanding()
        listing = "\n  ".join(f"{request} (issued at cycle {request.issue_cycle})" for request in pending[:8])
        raise AssertionError(f"{name}: LAT_PORT {latency_port}, {len(pending)} requests unanswered at cycle "
                             f"{env.cycle}:\n  {listing}") from None
    env.set_backpressure()
    await bench.finish()

    # No target covers this load, so the latency-class figures are only logged
    bench.dut._log.info("%s: LAT_PORT %d, %d requests per port answered by cycle %d\n%s", name, latency_port,
                        REQUESTS, env.cycle, latency_report(bench.model))


async def shared_lines_run(dut, name):
    rng = random.Random(named_seed(name))
    bench = Bench(dut, name)
    latency_port = rng.randrange(bench.build.ports)
    await bench.start(ctrl={"LAT_EN": 1, "LAT_PORT": latency_port})
    bench.env.watchdog(2 * ANSWER_CYCLES)

    lines, banks, rows = shared_lines(bench, rng)
    dut._log.info("%s: LAT_PORT %d, banks (subchannel, rank, bank group, bank) %s, rows %s", name, latency_port,
                  banks, [hex(row) for row in rows])
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))
    random_valid(bench.env, rng.getrandbits(32))
    generators = [SharedLineTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=DEPTH)
                  for port in range(bench.build.ports)]
    await run_all(bench, name, latency_port, generators)


async def partial_writes_run(dut, name):
    """The shared lines with narrow bursts and partial writes, at the settings of PARTIAL_CTRL.

    The small build has two ports, so its latency-class port is port 0 there.
    """
    rng = random.Random(named_seed(name))
    bench = Bench(dut, name)
    env = bench.env
    ctrl = env.ctrl_value(PARTIAL_CTRL)
    latency_port = ((ctrl & env.regs["CTRL_LAT_PORT_MASK"]) >> env.regs["CTRL_LAT_PORT_SHIFT"]) % bench.build.ports
    ctrl = (ctrl & ~env.regs["CTRL_LAT_PORT_MASK"]) | latency_port << env.regs["CTRL_LAT_PORT_SHIFT"]
    await bench.start(ctrl=ctrl)
    high, low = PARTIAL_WATERMARK
    await env.reg_write("WATERMARK", high << env.regs["WATERMARK_HIGH_SHIFT"] | low << env.regs["WATERMARK_LOW_SHIFT"])
    env.watchdog(2 * ANSWER_CYCLES)

    lines, banks, rows = shared_lines(bench, rng)
    dut._log.info("%s: CTRL 0x%x, banks (subchannel, rank, bank group, bank) %s, rows %s", name, env.ctrl, banks,
                  [hex(row) for row in rows])
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))
    random_valid(env, rng.getrandbits(32))
    generators = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines, write_fraction=0.45,
                                partial_fraction=0.5, depth=DEPTH)
                  for port in range(bench.build.ports)]
    await run_all(bench, name, latency_port, generators)


@seeded("resv_random_seeds.txt")
async def shared_lines_seed(dut, seed):
    await shared_lines_run(dut, f"resv-shared-seed{seed}")


@seeded("resv_random_seeds.txt")
async def partial_writes_seed(dut, seed):
    await partial_writes_run(dut, f"resv-partial-seed{seed}")
