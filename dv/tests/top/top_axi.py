"""AXI burst shapes, exclusive access and decode errors, read back through the transaction model."""

import random

import cocotb

from tb.vt_model import LINE_BYTES, BurstType, Resp, burst_beats
from tb.vt_traffic import Bench, fill_lines, named_seed, payload_size

REGION = 0x10000


def lines_of(address, length, size, burst):
    """Every line a burst touches."""
    return sorted({first - first % LINE_BYTES for first, _ in burst_beats(address, length, size, burst)})


async def write_then_read(driver, rng, address, length, size, burst, lock=False):
    """Write a burst, wait for B, read the same shape and every line it touched."""
    count = payload_size(address, length, size, burst)
    write = await driver.write(address, rng.randbytes(count), length=length, size=size,
                               burst=burst, ident=rng.randrange(16), lock=lock)
    assert write.response == Resp.OKAY, f"{write}: {write.response!r}"
    read = await driver.read(address, length=length, size=size, burst=burst,
                             ident=rng.randrange(16), lock=lock)
    assert all(r == Resp.OKAY for r in read.responses), f"{read}: {read.responses}"
    for line in lines_of(address, length, size, burst):
        await driver.read(line, length=2, ident=rng.randrange(16))


async def run_cases(bench, cases, name):
    """Spread burst cases over every port, each port in its own region."""
    rng = random.Random(named_seed(name))
    per_port = [[] for _ in range(bench.build.ports)]
    for index, case in enumerate(cases):
        per_port[index % len(per_port)].append(case)

    async def port_cases(port, items):
        driver = bench.ports[port]
        base = REGION * (port + 1)
        touched = set()
        for offset, length, size, burst in items:
            touched.update(lines_of(base + offset, length, size, burst))
        await fill_lines(driver, touched, f"{name}-fill-{port}")
        local = random.Random(rng.getrandbits(32))
        for offset, length, size, burst in items:
            await write_then_read(driver, local, base + offset, length, size, burst)

    tasks = [cocotb.start_soon(port_cases(port, items)) for port, items in enumerate(per_port)]
    for task in tasks:
        await task


@cocotb.test()
async def incr_every_size_and_alignment(dut):
    bench = await Bench(dut, "axi-incr-sizes").start()
    bench.env.watchdog(400000)
    cases = []
    for size in range(6):
        width = 1 << size
        for offset in sorted({0, 1, width - 1, width // 2, 7, 31, 33, 62, 63}):
            for length in (1, 2, 3, 5, 16):
                cases.append((0x100 + offset, length, size, BurstType.INCR))
    await run_cases(bench, cases, "axi-incr-sizes")
    await bench.finish()


@cocotb.test()
async def incr_long_and_across_4k(dut):
    bench = await Bench(dut, "axi-incr-long").start()
    bench.env.watchdog(600000)
    cases = [
        (0x0000, 256, 5, BurstType.INCR),
        (0x2000, 255, 5, BurstType.INCR),
        (0x4011, 129, 5, BurstType.INCR),
        (0x0F00, 16, 5, BurstType.INCR),
        (0x1FF3, 200, 2, BurstType.INCR),
        (0x6000, 256, 0, BurstType.INCR),
        (0x7FC0, 256, 3, BurstType.INCR),
        (0x8FE1, 64, 4, BurstType.INCR),
    ]
    await run_cases(bench, cases, "axi-incr-long")
    await bench.finish()


@cocotb.test()
async def wrap_bursts(dut):
    bench = await Bench(dut, "axi-wrap").start()
    bench.env.watchdog(400000)
    cases = []
    for size in range(6):
        width = 1 << size
        for length in (2, 4, 8, 16):
            span = width * length
            for start in sorted({0, 1, length // 2, length - 1}):
                cases.append((0x400 + start * width, length, size, BurstType.WRAP))
                cases.append((0x400 + span + start * width, length, size, BurstType.WRAP))
    await run_cases(bench, cases, "axi-wrap")
    await bench.finish()


@cocotb.test()
async def fixed_and_narrow_bursts(dut):
    bench = await Bench(dut, "axi-fixed").start()
    bench.env.watchdog(400000)
    cases = []
    for size in range(6):
        width = 1 << size
        for offset in sorted({0, 3, width - 1, 40}):
            for length in (1, 2, 7, 16):
                cases.append((0x200 + offset, length, size, BurstType.FIXED))
    for size in range(5):
        for offset in (1, 13, 30, 61):
            cases.append((0x300 + offset, 9, size, BurstType.INCR))
    await run_cases(bench, cases, "axi-fixed")
    await bench.finish()


@cocotb.test()
async def exclusive_access_gets_okay(dut):
    bench = await Bench(dut, "axi-exclusive").start()
    bench.env.watchdog(200000)
    rng = random.Random(named_seed("axi-exclusive"))
    for port in range(bench.build.ports):
        driver = bench.ports[port]
        address = REGION * (port + 1) + 0x800
        await fill_lines(driver, [address, address + LINE_BYTES], f"axi-exclusive-{port}")
        await write_then_read(driver, rng, address, 2, 5, BurstType.INCR, lock=True)
        await write_then_read(driver, rng, address + 0x44, 3, 2, BurstType.INCR, lock=True)
    await bench.finish()


def data_traffic(bench):
    """Lines read and written by every PHY model so far."""
    return [(phy.lines_read, phy.lines_written) for phy in bench.env.phy]


@cocotb.test()
async def decode_error_without_dram_access(dut):
    bench = await Bench(dut, "axi-decerr").start()
    bench.env.watchdog(400000)
    model = bench.model
    driver = bench.ports[0]
    capacity = model.build.capacity_mb << 20
    top_bit = model.map.fields["top"]

    # Out of range at the build capacity and on every must-be-zero bit
    outside = [capacity, capacity + 0x1240]
    outside += [1 << bit for bit in range(top_bit, 40)]
    before = data_traffic(bench)
    for address in outside:
        read = await driver.read(address, length=2)
        assert read.responses == [Resp.DECERR] * 2, f"{read}: {read.responses}"
        write = await driver.write(address, bytes(LINE_BYTES), length=2)
        assert write.response == Resp.DECERR, f"{write}: {write.response!r}"

    # A line with no strobe set touches no memory either
    write = await driver.write(0x5000, bytes(LINE_BYTES), length=2, strobes=[0] * LINE_BYTES)
    assert write.response == Resp.OKAY, f"{write}: {write.response!r}"
    assert data_traffic(bench) == before, "DRAM data moved for a DECERR or empty access"

    # Lower CAPACITY so a burst straddles it, then check the lines above were not written
    limit = 1 << 20
    base = limit - 2 * LINE_BYTES
    await fill_lines(driver, [base + n * LINE_BYTES for n in range(4)], "axi-decerr-fill")
    await bench.env.reg_write("CAPACITY", 1)
    model.capacity_mb = 1
    read = await driver.read(base, length=8)
    assert read.responses == [Resp.OKAY] * 4 + [Resp.DECERR] * 4, f"{read}: {read.responses}"
    write = await driver.write(base, bytes(range(256)), length=8)
    assert write.response == Resp.DECERR, f"{write}: {write.response!r}"
    await bench.env.reg_write("CAPACITY", model.build.capacity_mb)
    model.capacity_mb = model.build.capacity_mb
    await driver.read(base, length=8)

    await bench.finish()
