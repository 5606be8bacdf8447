"""WRAP writes that come back to their first line, seen at the device."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from tb.vt_ddr5 import decode_line
from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES, BurstType, Resp
from tb.vt_probe import ColumnWatch, clock_cycle, line_key
from tb.vt_traffic import Bench, fill_lines, named_seed

REGION = 0x20000


class LineCommands:
    """Every RD and WR of the watched lines, with its cycle."""

    def __init__(self, env, lines):
        self.env = env
        self.keys = {line_key(env, line): line for line in lines}
        self.seen = []
        self.watch = ColumnWatch(env, self._command)

    def _command(self, kind, cycle, key):
        if key in self.keys:
            self.seen.append((cycle, kind, self.keys[key]))

    def of(self, line, kind, since=0):
        return [cycle for cycle, seen_kind, seen_line in self.seen
                if seen_line == line and seen_kind == kind and cycle >= since]

    def stop(self):
        self.watch.stop()


# B of a full write comes at admission, and its WR may follow as late as the
# specification's bound from B to WR (1,344 cycles)
WR_AFTER_B = 1500


async def wrap_from_upper_half(bench, rng, commands):
    """A WRAP write of 4 x 32 bytes from 0x60: line 1 upper half, line 0, line 1 lower half."""
    start = clock_cycle()
    transaction = await bench.ports[0].write(REGION + 0x60, rng.randbytes(4 * 32), length=4, size=5,
                                             burst=BurstType.WRAP, ident=1)
    for _ in range(WR_AFTER_B):
        if commands.of(REGION + LINE_BYTES, "WR", start):
            break
        await RisingEdge(bench.env.dut.clk)
    await bench.env.quiet(32)
    return transaction, start


@cocotb.test()
@only_on("small")
async def wrap_write_merges_revisited_line(dut):
    name = "wrap-merge"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(40000)
    rng = random.Random(named_seed(name))
    line_zero, line_one = REGION, REGION + LINE_BYTES
    await fill_lines(bench.ports[0], [line_zero, line_one], f"{name}-fill")
    await env.wait_line(line_one)
    commands = LineCommands(env, [line_zero, line_one])

    # Clean line 1
    clean, clean_start = await wrap_from_upper_half(bench, rng, commands)
    clean_writes = commands.of(line_one, "WR", clean_start)
    clean_reads = commands.of(line_one, "RD", clean_start)
    dut._log.info("%s: WRAP write at cycle %d over a clean line 1, B %s, line 1 WRs at %s and RDs at %s",
                  name, clean_start, clean.response.name, clean_writes, clean_reads)

    # Line 1 holds a double-bit error, which a full line overwrites
    env.inject_error(line_one, data_bits=[64 * 3 + 2, 64 * 3 + 40])
    bench.model.poison(line_one)
    damaged_start = clock_cycle()
    damaged, _ = await wrap_from_upper_half(bench, rng, commands)
    damaged_writes = commands.of(line_one, "WR", damaged_start)
    damaged_reads = commands.of(line_one, "RD", damaged_start)
    stored = await env.wait_line(line_one)
    status = decode_line(stored.data, stored.ecc)[0]

    await bench.ports[0].read(line_zero, length=4)
    commands.stop()
    await bench.finish()

    dut._log.info("%s: WRAP write at cycle %d over a damaged line 1, B %s, line 1 WRs at %s and RDs at %s, "
                  "stored line %s", name, damaged_start, damaged.response.name, damaged_writes, damaged_reads,
                  status)
    assert clean.response == Resp.OKAY, f"WRAP write over a clean line 1 got {clean.response.name}"
    assert len(clean_writes) == 1 and not clean_reads, (
        f"WRAP write from 0x60: line 1 took WRs at {clean_writes} and RDs at {clean_reads}, "
        "expected one full-line WR and no read-modify-write")
    assert damaged.response == Resp.OKAY, (
        f"WRAP write over an uncorrectable line 1 got B {damaged.response.name}, expected OKAY")
    assert len(damaged_writes) == 1 and not damaged_reads, (
        f"WRAP write over an uncorrectable line 1: WRs at {damaged_writes}, RDs at {damaged_reads}")
    assert status == "clean", f"line 1 is {status} after a full-line WRAP write"
