"""Random traffic from every port on fixed seeds, with random R and B backpressure."""

import random

import cocotb

from tb.vt_traffic import Bench, RandomTraffic, fill_lines, latency_report, named_seed


def working_set(bench, rng, port, shared):
    """The port's own lines plus lines shared by every port, spread over banks and rows."""
    amap = bench.model.map
    own = set()
    while len(own) < 96:
        own.add(amap.address(
            subchannel=rng.randrange(bench.build.subchannels),
            rank=rng.randrange(bench.build.ranks),
            bank_group=rng.randrange(8),
            bank=rng.randrange(4),
            row=rng.randrange(8) * 0x101 + port,
            column=rng.randrange(64)))
    return sorted(own) + shared


async def random_run(dut, name, requests, backpressure):
    bench = await Bench(dut, name).start()
    bench.env.watchdog(400 * requests + 200000)
    rng = random.Random(named_seed(name))
    amap = bench.model.map
    shared = sorted({amap.address(bank_group=rng.randrange(8), bank=rng.randrange(4),
                                  row=0x7F0 + rng.randrange(4), column=rng.randrange(64))
                     for _ in range(24)})

    sets = [working_set(bench, rng, port, shared) for port in range(bench.build.ports)]
    fills = [cocotb.start_soon(fill_lines(bench.ports[port], lines, f"{name}-fill-{port}"))
             for port, lines in enumerate(sets)]
    for task in fills:
        await task

    bench.env.set_backpressure(r=backpressure, b=backpressure, seed=named_seed(name + "-bp"))
    generators = [RandomTraffic(bench.ports[port], f"{name}-port{port}", lines,
                                write_fraction=0.45, depth=12, ids=8)
                  for port, lines in enumerate(sets)]
    tasks = [cocotb.start_soon(g.run(count=requests)) for g in generators]
    for task in tasks:
        await task

    dut._log.info("%s after %d cycles\n%s", name, bench.cycles(), latency_report(bench.model))
    await bench.finish()


@cocotb.test()
async def random_short(dut):
    await random_run(dut, "random-short", requests=300, backpressure=0.3)


@cocotb.test()
async def random_long(dut):
    await random_run(dut, "random-long", requests=3000, backpressure=0.5)


@cocotb.test()
async def random_no_backpressure(dut):
    await random_run(dut, "random-full-speed", requests=600, backpressure=0.0)
