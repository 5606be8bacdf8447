"""Single-bit errors injected in the device model are corrected and logged, double-bit errors reported."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from tb.vt_cover import sample_scrub
from tb.vt_ddr5 import decode_line, log_address
from tb.vt_env import DmcEnv
from tb.vt_model import LINE_BYTES, Resp
from tb.vt_probe import ColumnWatch, line_key
from tb.vt_traffic import Bench, RandomTraffic, SameLineTraffic, fill_lines, named_seed


async def write_line(env, address, rng):
    data = bytes(rng.getrandbits(8) for _ in range(64))
    response = await env.axi[0].write(address, data)
    assert response.resp == AxiResp.OKAY
    await env.wait_line(address)
    await env.quiet()
    return data


def stored(env, address):
    subchannel, *line = env.locate(address)
    return subchannel, line, env.dev[subchannel].line(*line)


async def expect_log(env, kind, subchannel, count, address, syndrome):
    """Count, first-line address and syndrome of one ECC log class."""
    base = f"ECC_{kind}"
    assert await env.reg_read(f"{base}_COUNT({subchannel})") == count
    logged = await env.reg_read(f"{base}_ADDR({subchannel})")
    expected = env.regs["ECC_ADDR_VALID"] | log_address(*address)
    assert logged == expected, f"{base}_ADDR 0x{logged:08x}, expected 0x{expected:08x}"
    low = await env.reg_read(f"{base}_SYND_LO({subchannel})")
    high = await env.reg_read(f"{base}_SYND_HI({subchannel})")
    assert (high << 32 | low) == syndrome, f"{base} syndrome 0x{high << 32 | low:016x}, expected 0x{syndrome:016x}"


@cocotb.test()
async def single_and_double_bit_errors(dut):
    env = DmcEnv(dut)
    env.watchdog(300000)
    await env.start(seed=21)
    await env.init()
    regs = env.regs
    rng = random.Random(21)
    await env.reg_write("INT_ENABLE", regs["INT_ECC_CE"] | regs["INT_ECC_UE"])

    # Single data bit
    first = 0x40000
    data = await write_line(env, first, rng)
    subchannel, first_line, line = stored(env, first)
    env.inject_error(first, data_bits=[64 * 2 + 5])
    status, syndrome, corrected = decode_line(stored(env, first)[2].data, stored(env, first)[2].ecc)
    assert status == "corrected" and corrected == line.data
    response = await env.axi[0].read(first, 64)
    assert response.resp == AxiResp.OKAY
    assert response.data == data
    await expect_log(env, "CE", subchannel, 1, first_line, syndrome)
    assert await env.reg_read("INT_STATUS") & regs["INT_ECC_CE"]
    assert int(dut.irq.value) == 1

    # Check bit of another line: counted, first-line log kept
    second = first + 0x1000
    data_second = await write_line(env, second, rng)
    second_subchannel = env.locate(second)[0]
    env.inject_error(second, check_bits=[(7, 2)])
    response = await env.axi[0].read(second, 64)
    assert response.resp == AxiResp.OKAY and response.data == data_second
    if second_subchannel == subchannel:
        await expect_log(env, "CE", subchannel, 2, first_line, syndrome)
    else:
        await expect_log(env, "CE", second_subchannel, 1, stored(env, second)[1], 0x04 << 56)

    await env.reg_write("INT_STATUS", regs["INT_ECC_CE"])
    assert not await env.reg_read("INT_STATUS") & regs["INT_ECC_CE"]

    # Double bit in one codeword
    third = first + 0x20000
    await write_line(env, third, rng)
    third_subchannel, third_line, _ = stored(env, third)
    env.inject_error(third, data_bits=[64 * 4 + 9, 64 * 4 + 30])
    corrupted = stored(env, third)[2]
    status, third_syndrome, _ = decode_line(corrupted.data, corrupted.ecc)
    assert status == "uncorrectable"
    response = await env.axi[0].read(third, 64)
    assert response.resp == AxiResp.SLVERR, f"read of a double-bit error returned {response.resp}"
    await expect_log(env, "UE", third_subchannel, 1, third_line, third_syndrome)
    assert await env.reg_read("INT_STATUS") & regs["INT_ECC_UE"]

    # A partial write over the bad line is dropped
    response = await env.axi[0].write(third + 8, b"\x55" * 4, size=2)
    assert response.resp == AxiResp.SLVERR, f"partial write over a double-bit error returned {response.resp}"
    await env.quiet()
    assert stored(env, third)[2] is corrupted, "the dropped partial write reached the DRAM"

    # Clear
    for k in range(env.subchannel_count):
        await env.reg_write(f"ECC_CLEAR({k})", 1)
        for name in ("CE_COUNT", "UE_COUNT", "CE_ADDR", "UE_ADDR"):
            assert await env.reg_read(f"ECC_{name}({k})") == 0, f"ECC_{name}({k}) not cleared"

    await env.finish()


# Graded reads seen at the device, so that the log can be predicted: a RD of a
# line whose stored copy, or whose next return on the read path, carries an
# error counts in that class, and the first one of each class is logged.

class EccLedger:
    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        self.stored = {}
        self.flips = {}
        self.counts = {(k, kind): 0 for k in range(self.env.subchannel_count) for kind in ("CE", "UE")}
        self.first = {}
        self.written = Counter()
        self.scrub_keys = set()
        self.watch = ColumnWatch(self.env, self._command)

    def damage(self, line, data_bits=(), check_bits=()):
        """Flip bits of the stored line; returns its grade."""
        self.env.inject_error(line, data_bits=data_bits, check_bits=check_bits)
        key = line_key(self.env, line)
        stored = self.env.dev[key[0]].line(*key[1:])
        status, syndrome, _ = decode_line(stored.data, stored.ecc)
        self.stored[key] = (status, syndrome, stored)
        if status == "uncorrectable":
            self.bench.model.poison(line)
        return status

    def flip_read(self, line, data_bits=(), check_bits=()):
        """Flip bits of the next return of the line only."""
        key = line_key(self.env, line)
        stored = self.env.dev[key[0]].line(*key[1:])
        data = stored.data ^ sum(1 << bit for bit in data_bits)
        ecc = stored.ecc ^ sum(1 << (16 * codeword + bit) for codeword, bit in check_bits)
        status, syndrome, _ = decode_line(data, ecc)
        self.env.phy[key[0]].flip_next_read(stored, data_bits, check_bits)
        self.flips.setdefault(key, []).append((status, syndrome))
        return status

    def _command(self, kind, cycle, key):
        if kind == "WR":
            self.written[key] += 1
            self.stored.pop(key, None)
            return
        grade = None
        if self.flips.get(key):
            grade = self.flips[key].pop(0)
        elif key in self.stored:
            grade = self.stored[key][:2]
        if key in self.scrub_keys:
            sample_scrub(grade[0] if grade else "clean")
        if grade is None:
            return
        status, syndrome = grade
        kind = "CE" if status == "corrected" else "UE"
        self.counts[key[0], kind] += 1
        self.first.setdefault((key[0], kind), (key[1:], syndrome))

    async def check_log(self):
        env = self.env
        for k in range(env.subchannel_count):
            for kind in ("CE", "UE"):
                count = await env.reg_read(f"ECC_{kind}_COUNT({k})")
                assert count == self.counts[k, kind], (
                    f"ECC_{kind}_COUNT({k}) {count}, {self.counts[k, kind]} graded reads seen at the device")
                first = self.first.get((k, kind))
                if first is None:
                    continue
                await expect_log(env, kind, k, count, first[0], first[1])

    def stop(self):
        self.watch.stop()


async def fresh_log(env):
    for k in range(env.subchannel_count):
        await env.reg_write(f"ECC_CLEAR({k})", 1)
    await env.reg_write("INT_STATUS", env.regs["INT_ECC_CE"] | env.regs["INT_ECC_UE"])


def scattered_lines(bench, rng, count, rows):
    amap = bench.model.map
    found = set()
    while len(found) < count:
        found.add(amap.address(subchannel=rng.randrange(bench.build.subchannels),
                               rank=rng.randrange(bench.build.ranks), bank_group=rng.randrange(8),
                               bank=rng.randrange(4), row=rng.choice(rows), column=rng.randrange(64)))
    return sorted(found)


async def stored_lines(bench, lines, name):
    await fill_lines(bench.ports[0], lines, name)
    for line in lines:
        await bench.env.wait_line(line)
    await bench.env.quiet()


async def read_all(bench, rng, lines, times=1):
    for _ in range(times):
        for line in lines:
            bench.ports[rng.randrange(bench.build.ports)].issue_read(line, length=2, ident=rng.randrange(4))
    await bench.ports.drain()


# Fifth use case, ECC part: errors in memory and on the read path, under reads from every port

@cocotb.test()
async def errors_in_memory_and_on_read_path(dut):
    name = "ecc-use-case"
    bench = await Bench(dut, name).start()
    env = bench.env
    regs = env.regs
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    await env.reg_write("INT_ENABLE", regs["INT_ECC_CE"] | regs["INT_ECC_UE"])
    lines = scattered_lines(bench, rng, 48, rows=(0x150, 0x151))
    await stored_lines(bench, lines, f"{name}-fill")
    ledger = EccLedger(bench)

    # Single-bit errors: every read returns the corrected line
    for line in lines[:12]:
        if rng.random() < 0.7:
            ledger.damage(line, data_bits=[rng.randrange(512)])
        else:
            ledger.damage(line, check_bits=[(rng.randrange(8), rng.randrange(8))])
    for line in lines[12:24]:
        ledger.flip_read(line, data_bits=[rng.randrange(512)])
    await read_all(bench, rng, lines[:24], times=2)
    await ClockCycles(dut.clk, 32)
    await ledger.check_log()
    assert sum(ledger.counts[k, "CE"] for k in range(env.subchannel_count)) >= 36
    assert await env.reg_read("INT_STATUS") & regs["INT_ECC_CE"], "ECC_CE not raised"
    assert int(dut.irq.value) == 1, "irq low with ECC_CE raised and enabled"

    # Double-bit errors: SLVERR on the beats of that line, logged
    await fresh_log(env)
    ledger.counts = dict.fromkeys(ledger.counts, 0)
    ledger.first = {}
    for line in lines[24:30]:
        base = 64 * rng.randrange(8)
        ledger.damage(line, data_bits=[base + 3, base + 40])
    await read_all(bench, rng, lines[24:30])
    for line in lines[30:34]:
        ledger.flip_read(line, data_bits=[100, 101])
        bench.model.poison(line)
        await bench.ports[rng.randrange(bench.build.ports)].read(line, length=2)
        bench.model.poisoned.discard(line)
    await read_all(bench, rng, lines[30:34] + lines[34:])
    await ClockCycles(dut.clk, 32)
    await ledger.check_log()
    assert await env.reg_read("INT_STATUS") & regs["INT_ECC_UE"], "ECC_UE not raised"
    ledger.stop()
    await bench.finish()


# Patrol scrub over the first lines of every subchannel, with port traffic elsewhere

SCRUB_LINES = 48
SCRUB_INTERVAL = 16


def scrub_line(bench, number, subchannel):
    return (number * bench.build.subchannels + subchannel) * LINE_BYTES


async def wait_scrubbed(env, lines_per_subchannel, cycles):
    """Until every scrubber has entered its first `lines_per_subchannel` lines."""
    start = env.cycle
    for k in range(env.subchannel_count):
        target = lines_per_subchannel * env.subchannel_count + k
        while (await env.reg_read(f"SCRUB_ADDR({k})")) < target:
            assert env.cycle - start < cycles, f"scrubber {k} short of line {target} after {cycles} cycles"
            await ClockCycles(env.dut.clk, 64)


async def scrub_with_errors(dut, name, uncorrectable):
    bench = await Bench(dut, name).start()
    env = bench.env
    regs = env.regs
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    await env.reg_write("INT_ENABLE", regs["INT_ECC_CE"] | regs["INT_ECC_UE"])
    window = [scrub_line(bench, number, k) for number in range(SCRUB_LINES)
              for k in range(bench.build.subchannels)]
    await stored_lines(bench, window, f"{name}-fill")
    others = scattered_lines(bench, rng, 64, rows=(0x160, 0x161))
    await fill_lines(bench.ports[1], others, f"{name}-fill-others")

    ledger = EccLedger(bench)
    ledger.scrub_keys = {line_key(env, line) for line in window}
    damaged = rng.sample(window, 6)
    before = {}
    for line in damaged:
        base = 64 * rng.randrange(8)
        bits = [base + 5, base + 17] if uncorrectable else [base + rng.randrange(64)]
        ledger.damage(line, data_bits=bits)
        key = line_key(env, line)
        before[line] = env.dev[key[0]].line(*key[1:])
    originals = {line: decode_line(before[line].data, before[line].ecc)[2] for line in damaged}

    traffic = [RandomTraffic(bench.ports[port], f"{name}-port{port}", others, depth=8)
               for port in range(1, bench.build.ports)]
    tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in traffic]
    await env.reg_write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await env.reg_write("CTRL", env.ctrl | regs["CTRL_SCRUB_EN"])
    await wait_scrubbed(env, SCRUB_LINES + 4, 40 * SCRUB_INTERVAL * SCRUB_LINES)
    await env.reg_write("CTRL", env.ctrl & ~regs["CTRL_SCRUB_EN"])
    await ClockCycles(dut.clk, 400)
    for generator in traffic:
        generator.stop()
    for task in tasks:
        await task

    await ledger.check_log()
    kind = "UE" if uncorrectable else "CE"
    assert sum(ledger.counts[k, kind] for k in range(env.subchannel_count)) == len(damaged), (
        f"{len(damaged)} damaged lines, graded scrub reads {ledger.counts}")
    assert await env.reg_read("INT_STATUS") & regs[f"INT_ECC_{kind}"], f"ECC_{kind} not raised"
    for line in damaged:
        key = line_key(env, line)
        now = env.dev[key[0]].line(*key[1:])
        if uncorrectable:
            assert now is before[line] and not ledger.written[key], f"line 0x{line:x} written back after a double-bit error"
        else:
            assert ledger.written[key] == 1, f"line 0x{line:x} written {ledger.written[key]} times by the scrub"
            status, _, _ = decode_line(now.data, now.ecc)
            assert status == "clean" and now.data == originals[line], f"line 0x{line:x} not corrected in memory"
    assert sum(ledger.written[line_key(env, line)] for line in window if line not in damaged) == 0, (
        "the scrubber wrote back a clean line")
    ledger.stop()
    await bench.finish()


@cocotb.test()
async def patrol_scrub_double_bit_error(dut):
    await scrub_with_errors(dut, "ecc-scrub-double", uncorrectable=True)


@cocotb.test()
async def patrol_scrub_corrects_single_bit_error(dut):
    await scrub_with_errors(dut, "ecc-scrub-single", uncorrectable=False)


# Scrubs meet reads, full writes and partial writes of the same lines from
# several ports; the transaction model checks every byte

@cocotb.test()
async def scrub_under_same_line_traffic(dut):
    name = "ecc-scrub-same-line"
    bench = await Bench(dut, name).start()
    env = bench.env
    regs = env.regs
    env.watchdog(400000)
    rng = random.Random(named_seed(name))
    count = 16
    window = [scrub_line(bench, number, k) for number in range(count) for k in range(bench.build.subchannels)]
    await stored_lines(bench, window, f"{name}-fill")
    ledger = EccLedger(bench)
    for line in rng.sample(window, len(window) // 2):
        ledger.damage(line, data_bits=[rng.randrange(512)])

    traffic = [SameLineTraffic(bench.ports[index % bench.build.ports], f"{name}-{index}", line, depth=1)
               for index, line in enumerate(window)]
    tasks = [cocotb.start_soon(generator.run(count=10 ** 6)) for generator in traffic]
    await ClockCycles(dut.clk, 200)
    await env.reg_write("SCRUB_INTERVAL", 8)
    await env.reg_write("CTRL", env.ctrl | regs["CTRL_SCRUB_EN"])
    await wait_scrubbed(env, count + 2, 20000)
    await env.reg_write("CTRL", env.ctrl & ~regs["CTRL_SCRUB_EN"])
    await ClockCycles(dut.clk, 200)
    for generator in traffic:
        generator.stop()
    for task in tasks:
        await task
    await read_all(bench, rng, window)
    await ClockCycles(dut.clk, 32)
    await ledger.check_log()
    ledger.stop()
    await bench.finish()


# Partial writes over damaged lines: merged over corrected data, or dropped with SLVERR

@cocotb.test()
async def partial_write_over_damaged_lines(dut):
    name = "ecc-partial-over-damage"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(300000)
    rng = random.Random(named_seed(name))
    lines = scattered_lines(bench, rng, 16, rows=(0x170,))
    await stored_lines(bench, lines, f"{name}-fill")
    ledger = EccLedger(bench)
    driver = bench.ports[0]

    for line in lines[:8]:
        ledger.damage(line, data_bits=[rng.randrange(512)])
        strobes = [int(rng.random() < 0.5) for _ in range(LINE_BYTES)]
        await driver.write(line, rng.randbytes(LINE_BYTES), length=2, ident=1, strobes=strobes)
        key = line_key(env, line)
        for _ in range(200):
            if ledger.written[key]:
                break
            await ClockCycles(dut.clk, 8)
        assert ledger.written[key] == 1, f"merged write of 0x{line:x} not seen at the device"
        stored = await env.wait_line(line)
        assert decode_line(stored.data, stored.ecc)[0] == "clean", f"merge over 0x{line:x} left a damaged line"
    await read_all(bench, rng, lines[:8])

    for line in lines[8:]:
        base = 64 * rng.randrange(8)
        ledger.damage(line, data_bits=[base + 1, base + 62])
        key = line_key(env, line)
        stored = env.dev[key[0]].line(*key[1:])
        strobes = [int(rng.random() < 0.5) for _ in range(LINE_BYTES)]
        transaction = await driver.write(line, rng.randbytes(LINE_BYTES), length=2, ident=2, strobes=strobes)
        assert transaction.response == Resp.SLVERR
        await env.quiet()
        assert env.dev[key[0]].line(*key[1:]) is stored and not ledger.written[key], (
            f"partial write over the uncorrectable line 0x{line:x} reached the DRAM")
    await read_all(bench, rng, lines[8:])
    await ledger.check_log()
    ledger.stop()
    await bench.finish()
