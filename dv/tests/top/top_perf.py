"""Data-bus utilization of row-hit read streams, per subchannel, against the 90% target."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, StreamTraffic, fill_lines, latency_report

TARGET = 0.90
REFRESH_COMMANDS = {3: "REFab", 4: "REFsb"}


class BusMonitor:
    """Counts column data commands and refresh time per subchannel from the slot outputs.

    A cycle counts as refresh time while every rank that carries the streams is
    within tRFC (tRFCsb for REFsb) of a refresh command. A refresh of one rank
    leaves the bus to the other, so it is not excluded.
    """

    def __init__(self, dut, env, ranks_used):
        self.dut = dut
        self.env = env
        count = env.subchannel_count
        self.ranks_used = ranks_used
        self.bursts = [0] * count
        self.refresh_cycles = [0] * count
        self.cycles = 0
        self.refresh_end = [[0] * ranks_used for _ in range(count)]
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        slots = self.env.slots
        while True:
            await FallingEdge(self.dut.clk)
            self.cycles += 1
            for k, slot in enumerate(slots):
                if int(slot.col_valid.value) and int(slot.col_cmd.value) in (0, 1):
                    self.bursts[k] += 1
                if int(slot.row_valid.value) and int(slot.row_cmd.value) in REFRESH_COMMANDS:
                    rank = int(slot.row_rank.value)
                    name = "T_RFC" if int(slot.row_cmd.value) == 3 else "T_RFCSB"
                    length = -(-self.env.timing_shadow[name] // 8)
                    if rank < self.ranks_used:
                        self.refresh_end[k][rank] = max(self.refresh_end[k][rank], self.cycles + length)
                if all(self.cycles < end for end in self.refresh_end[k]):
                    self.refresh_cycles[k] += 1

    def stop(self):
        self.task.cancel()

    def utilization(self, k):
        usable = self.cycles - self.refresh_cycles[k]
        return self.bursts[k] / usable if usable else 0.0


async def measure(dut, name, ctrl, ranks_used):
    bench = await Bench(dut, name).start(ctrl=ctrl)
    env = bench.env
    env.watchdog(600000)
    amap = bench.model.map
    build = bench.build

    # Each port streams through whole rows of its own bank, so every access is a row hit
    # after the first; ports share subchannels and, with two ranks, alternate between them
    # The byte buckets go to their maximum because the target is about the scheduler, and at
    # the reset rate two ports of the small build could at best just fill one subchannel
    for port in range(build.ports):
        await env.reg_write(f"QOS_BYTE_RATE({port})", 0xFFFF)

    generators = []
    span = 1 << amap.fields["bank"][0]
    for port in range(build.ports):
        rank = port % ranks_used
        base = amap.address(rank=rank, bank=(port // ranks_used) % 4, row=0x40 + port // 8)
        base -= base % span
        await fill_lines(bench.ports[port], [base + n * LINE_BYTES for n in range(64)],
                         f"{name}-fill-{port}")
        generators.append(StreamTraffic(bench.ports[port], f"{name}-port{port}", base, span,
                                        beats=64, depth=8))
    tasks = [cocotb.start_soon(g.run(count=10 ** 6)) for g in generators]
    await ClockCycles(dut.clk, 2000)

    monitor = BusMonitor(dut, env, ranks_used)
    await ClockCycles(dut.clk, 20000)
    monitor.stop()
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task

    rows = [f"{name}: subchannel  bursts  cycles  refresh  utilization"]
    for k in range(env.subchannel_count):
        rows.append(f"{name}: {k:>10} {monitor.bursts[k]:>7} {monitor.cycles:>7} "
                    f"{monitor.refresh_cycles[k]:>8} {100 * monitor.utilization(k):>10.1f}%")
    dut._log.info("\n".join(rows) + "\n" + latency_report(bench.model))
    await bench.finish()
    low = [k for k in range(env.subchannel_count) if monitor.utilization(k) < TARGET]
    assert not low, (f"data-bus utilization below {TARGET:.0%} on subchannels {low}: "
                     + ", ".join(f"{monitor.utilization(k):.1%}" for k in low))


@cocotb.test()
async def row_hit_streams_one_rank(dut):
    await measure(dut, "perf-one-rank", {"PAGE_POLICY": 0}, ranks_used=1)


@cocotb.test()
async def row_hit_streams_two_ranks(dut):
    bench_ranks = 2 if dut._name.endswith("large") else 1
    await measure(dut, "perf-two-ranks", {"PAGE_POLICY": 0}, ranks_used=bench_ranks)
