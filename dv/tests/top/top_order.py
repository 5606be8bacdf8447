"""Per-ID order, interleaving at line granularity and same-line traffic from several ports."""

import random

import cocotb

from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, SameLineTraffic, fill_lines, named_seed


def scattered_lines(bench, rng, count, port):
    """Lines over many banks and rows, so some reads hit open rows and others miss."""
    amap = bench.model.map
    lines = []
    for _ in range(count):
        lines.append(amap.address(
            subchannel=rng.randrange(bench.build.subchannels),
            rank=rng.randrange(bench.build.ranks),
            bank_group=rng.randrange(8),
            bank=rng.randrange(4),
            row=rng.choice((0x10 + port, 0x200 + port, 0x3000 + port)),
            column=rng.randrange(64)))
    return sorted(set(lines))


async def wait_all(tasks):
    for task in tasks:
        await task


@cocotb.test()
async def same_id_order(dut):
    bench = await Bench(dut, "order-same-id").start()
    bench.env.watchdog(600000)
    bench.env.set_backpressure(r=0.3, b=0.3, seed=named_seed("order-same-id-bp"))

    async def port_run(port):
        rng = random.Random(named_seed(f"order-same-id-{port}"))
        driver = bench.ports[port]
        lines = scattered_lines(bench, rng, 48, port)
        await fill_lines(driver, lines, f"order-same-id-fill-{port}")

        # One ID for everything, so every response must come back in issue order
        for _ in range(6):
            for line in rng.sample(lines, 16):
                driver.issue_read(line, length=2, ident=5)
            for line in rng.sample(lines, 8):
                driver.issue_write(line, rng.randbytes(LINE_BYTES), length=2, ident=5)
            await driver.drain()

    await wait_all([cocotb.start_soon(port_run(port)) for port in range(bench.build.ports)])
    await bench.finish()


@cocotb.test()
async def mixed_id_interleave(dut):
    bench = await Bench(dut, "order-mixed-id").start()
    bench.env.watchdog(600000)
    bench.env.set_backpressure(r=0.4, b=0.2, seed=named_seed("order-mixed-id-bp"))

    async def port_run(port):
        rng = random.Random(named_seed(f"order-mixed-id-{port}"))
        driver = bench.ports[port]
        base = 0x40000 * (port + 1)
        await fill_lines(driver, [base + n * LINE_BYTES for n in range(256)],
                         f"order-mixed-id-fill-{port}")

        # Multi-line bursts on eight IDs, so other IDs' lines can slot in between
        for _ in range(8):
            for _ in range(24):
                lines = rng.choice((1, 2, 4, 8))
                start = base + rng.randrange(256 - lines) * LINE_BYTES
                ident = rng.randrange(8)
                if rng.random() < 0.25:
                    driver.issue_write(start, rng.randbytes(lines * LINE_BYTES),
                                       length=2 * lines, ident=ident)
                else:
                    driver.issue_read(start, length=2 * lines, ident=ident)
            await driver.drain()

    await wait_all([cocotb.start_soon(port_run(port)) for port in range(bench.build.ports)])
    await bench.finish()


@cocotb.test()
async def same_line_from_every_port(dut):
    bench = await Bench(dut, "order-same-line").start()
    bench.env.watchdog(800000)
    bench.env.set_backpressure(r=0.2, b=0.2, seed=named_seed("order-same-line-bp"))
    amap = bench.model.map
    last_subchannel = bench.build.subchannels - 1
    lines = [amap.address(row=5, column=3),
             amap.address(subchannel=last_subchannel, bank_group=2, bank=1, row=9, column=0),
             amap.address(bank_group=7, bank=3, row=0x40, column=63)]
    await fill_lines(bench.ports[0], lines, "order-same-line-fill")

    # Full writes, partial writes and reads of the same lines from every port
    generators = []
    for line_number, line in enumerate(lines):
        for port in range(bench.build.ports):
            generators.append(SameLineTraffic(bench.ports[port],
                                              f"order-same-line-{line_number}-{port}", line,
                                              depth=4))
    await wait_all([cocotb.start_soon(g.run(count=60)) for g in generators])

    # Quiet reads afterwards must see one of the last writes
    for line in lines:
        for port in range(bench.build.ports):
            await bench.ports[port].read(line, length=2)
    await bench.finish()
