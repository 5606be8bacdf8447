"""Directed stimulus for code coverage that the other top-level tests leave open."""

import random

import cocotb

from tb.vt_traffic import Bench, RandomTraffic, fill_lines, named_seed

from top_review import spread_lines, start_all


# Adaptive page policy with ADAPT_IDLE below the closed policy's idle time,
# which the controller raises to that time

@cocotb.test()
async def adaptive_policy_shortest_idle(dut):
    name = "cover-adaptive-idle"
    bench = await Bench(dut, name).start(ctrl={"PAGE_POLICY": 2})
    env = bench.env
    env.watchdog(400000)
    await env.reg_write("ADAPT_IDLE", 1)
    rng = random.Random(named_seed(name))
    generators = []
    for port in range(bench.build.ports):
        lines = spread_lines(bench, rng, 48, rows=(0x310 + port, 0x320 + port))
        await fill_lines(bench.ports[port], lines, f"{name}-fill-{port}")
        generators.append(RandomTraffic(bench.ports[port], f"{name}-{port}", lines, depth=2))
    for task in start_all(generators, 150):
        await task
    await bench.finish()
