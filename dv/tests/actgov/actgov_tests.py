"""vt_actgov counters, maxima and register read against a counting model."""

import os
import random
from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

PORTS = int(os.environ.get("TB_NUM_PORTS", "8"))
SUBCH = int(os.environ.get("TB_NUM_SUBCH", "2"))
RANKS = int(os.environ.get("TB_NUM_RANKS", "2"))
BANKS = RANKS * 32
COUNT_MAX = 0xFFFF
# Register read latency from a change of sel
READ_LATENCY = 2
# An ACT presented in cycle t is counted in the epoch that holds cycle t + 2
EPOCH_OFFSET = 2


class Model:
    """Counts per epoch, as ACTGOV_COUNT and the governor's maxima define them."""

    def __init__(self, epoch):
        self.epoch = epoch
        self.counts = defaultdict(int)
        self.max = defaultdict(int)
        self.prev_max = defaultdict(int)
        self.current = 0

    def roll(self, epoch_index):
        while self.current < epoch_index:
            self.prev_max = self.max
            self.max = defaultdict(int)
            self.counts = defaultdict(int)
            self.current += 1

    def act(self, cycle, s, port, bank):
        self.roll((cycle + EPOCH_OFFSET) // self.epoch)
        key = (s, port, bank)
        self.counts[key] = min(self.counts[key] + 1, COUNT_MAX)
        self.max[(s, port)] = max(self.max[(s, port)], self.counts[key])


class Bench:
    def __init__(self, dut, epoch, seed):
        self.dut = dut
        self.epoch = epoch
        self.rng = random.Random(seed)
        self.model = Model(epoch)
        self.cycle = 0
        self.sel = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.epoch_cyc.value = self.epoch
        dut.act_valid.value = 0
        dut.act_port.value = 0
        dut.act_rank.value = 0
        dut.act_bg.value = 0
        dut.act_bank.value = 0
        dut.sel.value = 0
        dut.abo_event.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def step(self, acts=None, sel=None):
        """Present `acts` ({subch: (port, bank)}) and `sel` in this cycle, then advance."""
        dut = self.dut
        acts = acts or {}
        valid = port = rank = bg = ba = 0
        for s, (p, b) in acts.items():
            valid |= 1 << s
            port |= p << (3 * s)
            rank |= (b >> 5) << s
            bg |= ((b >> 2) & 7) << (3 * s)
            ba |= (b & 3) << (2 * s)
            self.model.act(self.cycle, s, p, b)
        dut.act_valid.value = valid
        dut.act_port.value = port
        dut.act_rank.value = rank
        dut.act_bg.value = bg
        dut.act_bank.value = ba
        if sel is not None:
            self.sel = sel
            dut.sel.value = sel
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def idle(self, n):
        for _ in range(n):
            await self.step()

    def epoch_of(self, cycle):
        return (cycle + EPOCH_OFFSET) // self.epoch

    def check_maxima(self, prev_too=True):
        hot = int(self.dut.hot_max.value)
        prev = int(self.dut.hot_max_prev.value)
        self.model.roll(self.epoch_of(self.cycle))
        for s in range(SUBCH):
            for p in range(PORTS):
                shift = 16 * (s * PORTS + p)
                got = (hot >> shift) & 0xFFFF
                assert got == self.model.max[(s, p)], (s, p, got, self.model.max[(s, p)])
                if prev_too:
                    got = (prev >> shift) & 0xFFFF
                    assert got == self.model.prev_max[(s, p)], ("prev", s, p, got,
                                                                self.model.prev_max[(s, p)])


def sel_value(s, port, bank):
    return port | (s << 3) | (bank << 4)


async def read_sweep(bench, keys):
    """Change sel every cycle and check each result READ_LATENCY cycles later."""
    for i in range(len(keys) + READ_LATENCY - 1):
        if i < len(keys):
            await bench.step(sel=sel_value(*keys[i]))
        else:
            await bench.step()
        shown = i + 1 - READ_LATENCY
        if shown < 0:
            continue
        got = int(bench.dut.count.value)
        s, p, b = keys[shown]
        exp = (bench.model.max[(s, p)] << 16) | bench.model.counts[(s, p, b)]
        assert got == exp, (keys[shown], hex(got), hex(exp))


@cocotb.test()
async def counters_and_register_read(dut):
    """Random ACTs with same-counter runs, then a register sweep with sel moving every cycle."""
    bench = Bench(dut, epoch=1 << 20, seed=1)
    await bench.start()
    hot = [(s, bench.rng.randrange(PORTS), bench.rng.randrange(BANKS)) for s in range(SUBCH)]
    for _ in range(3000):
        acts = {}
        for s in range(SUBCH):
            r = bench.rng.random()
            if r < 0.3:
                acts[s] = hot[s][1:]
            elif r < 0.8:
                acts[s] = (bench.rng.randrange(PORTS), bench.rng.randrange(4) * 8)
        await bench.step(acts)
    await bench.idle(6)
    bench.check_maxima(prev_too=False)
    keys = list(bench.model.counts.keys())
    bench.rng.shuffle(keys)
    keys = keys[:200] + [(0, 0, b) for b in range(4)]
    await read_sweep(bench, keys)


@cocotb.test()
async def back_to_back_same_counter(dut):
    """Runs of ACTs to one counter, and A B A B patterns, on every subchannel."""
    bench = Bench(dut, epoch=1 << 20, seed=2)
    await bench.start()
    for run in range(40):
        a = (bench.rng.randrange(PORTS), bench.rng.randrange(BANKS))
        b = (bench.rng.randrange(PORTS), bench.rng.randrange(BANKS))
        for i in range(bench.rng.randint(1, 12)):
            pick = a if (run % 2 == 0 or i % 2 == 0) else b
            await bench.step({s: pick for s in range(SUBCH)})
        await bench.idle(bench.rng.randint(0, 2))
    await bench.idle(6)
    bench.check_maxima(prev_too=False)
    await read_sweep(bench, list(bench.model.counts.keys()))


@cocotb.test()
async def epochs_and_previous_maximum(dut):
    """Short epochs with ACTs on every cycle around the boundaries."""
    epoch = 97
    bench = Bench(dut, epoch=epoch, seed=3)
    await bench.start()
    favourite = [(bench.rng.randrange(PORTS), bench.rng.randrange(BANKS)) for _ in range(SUBCH)]
    for _ in range(epoch * 12):
        acts = {}
        for s in range(SUBCH):
            if bench.rng.random() < 0.5:
                acts[s] = favourite[s]
            else:
                acts[s] = (bench.rng.randrange(PORTS), bench.rng.randrange(8))
        await bench.step(acts)
        # Check away from the boundary, once the pipeline has drained into the maxima
        if (bench.cycle + EPOCH_OFFSET) % epoch == epoch // 2:
            saved = bench.model
            await bench.idle(5)
            bench.check_maxima()
            assert saved is bench.model
    await bench.idle(6)
    bench.check_maxima()
    assert any(v > 0 for v in bench.model.prev_max.values())


@cocotb.test()
async def saturation(dut):
    """A counter stops at 0xFFFF."""
    bench = Bench(dut, epoch=1 << 20, seed=4)
    await bench.start()
    for _ in range(COUNT_MAX + 20):
        await bench.step({0: (1 % PORTS, 5)})
    await bench.idle(6)
    bench.check_maxima(prev_too=False)
    await read_sweep(bench, [(0, 1 % PORTS, 5)])


def abo_counts(dut):
    value = int(dut.abo_count.value)
    return [(value >> (16 * s)) & COUNT_MAX for s in range(SUBCH)]


async def abo_pulses(dut, masks, expect):
    """Pulse abo_event with each mask in turn, a low cycle after each, and count in `expect`."""
    for mask in masks:
        dut.abo_event.value = mask
        await FallingEdge(dut.clk)
        dut.abo_event.value = 0
        await FallingEdge(dut.clk)
        for s in range(SUBCH):
            if mask >> s & 1:
                expect[s] = min(expect[s] + 1, COUNT_MAX)


async def check_abo(dut, expect, label):
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert abo_counts(dut) == expect, (label, [hex(c) for c in abo_counts(dut)], [hex(c) for c in expect])


@cocotb.test()
async def abo_count_per_subchannel(dut):
    """ABO events counted per subchannel, then each count driven to saturation."""
    bench = Bench(dut, epoch=1 << 20, seed=5)
    await bench.start()
    everyone = (1 << SUBCH) - 1
    expect = [0] * SUBCH
    await check_abo(dut, expect, "after reset")

    # Single events, then random mixes with ACT traffic alongside
    for s in range(SUBCH):
        await abo_pulses(dut, [1 << s], expect)
        await check_abo(dut, expect, f"one event on subchannel {s}")
    for burst in range(20):
        masks = [bench.rng.randrange(1 << SUBCH) for _ in range(bench.rng.randint(1, 40))]
        await abo_pulses(dut, masks, expect)
        await check_abo(dut, expect, f"burst {burst}")
    for _ in range(50):
        acts = {s: (bench.rng.randrange(PORTS), bench.rng.randrange(BANKS)) for s in range(SUBCH)}
        await bench.step(acts)
    await check_abo(dut, expect, "after ACT traffic")

    # Back-to-back events, one every cycle
    for cycles in (1, 2, 7):
        dut.abo_event.value = everyone
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.abo_event.value = 0
        expect = [min(c + cycles, COUNT_MAX) for c in expect]
        await check_abo(dut, expect, f"{cycles} cycles of events")

    # Subchannel 0 stops three short of all ones while the others saturate
    await abo_pulses(dut, [everyone] * (COUNT_MAX - 3 - expect[0]), expect)
    if SUBCH > 1:
        await abo_pulses(dut, [everyone & ~1] * (COUNT_MAX + 5 - min(expect[1:])), expect)
    await check_abo(dut, expect, "just below saturation")
    assert expect[0] == COUNT_MAX - 3
    await abo_pulses(dut, [everyone] * 10, expect)
    await check_abo(dut, expect, "saturated")
    assert expect == [COUNT_MAX] * SUBCH
