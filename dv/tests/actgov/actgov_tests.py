"""vt_actgov counters, maxima, register read, ABO attribution, throttling and measured Max
against models written from the ACT governor paragraph of the specification."""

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
# Throttle and alert settings at reset
FLOOR = 0x0600
STEP = 2
ALERT_LAT = 2
ROW_ACT = 0
ROW_PRE = 1
ROW_RFMAB = 5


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
        dut.abo_active.value = 0
        dut.abo_max_clear.value = 0
        dut.alert_lat.value = ALERT_LAT
        dut.throttle_floor.value = FLOOR
        dut.throttle_step.value = STEP
        dut.throttle_en.value = 1
        dut.timing_safe.value = 0
        dut.qos_act_rate.value = (1 << (16 * PORTS)) - 1
        for name in ("row_valid", "row_cmd", "row_rank", "row_bg", "row_bank"):
            getattr(dut, name).value = 0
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


# ABO attribution, throttling and measured Max

MAX_W_TOP = 0xFF


class AboBench(Bench):
    """Adds alerts, row commands and the attribution, throttle and Max models."""

    def __init__(self, dut, epoch, seed, limit=None):
        super().__init__(dut, epoch, seed)
        self.active_until = [None] * SUBCH
        self.open_abo = [None] * SUBCH
        self.charged = [set() for _ in range(SUBCH)]
        self.cost = [0] * PORTS
        self.limit = limit or [0xFFFF] * PORTS
        self.rate = [0xFFFF] * PORTS
        self.hit = [False] * PORTS
        self.throttle_on = True
        self.rows = []
        self.windows = [None] * SUBCH
        self.max_rank = [[0] * RANKS for _ in range(SUBCH)]
        self.max_bank = [[0] * RANKS for _ in range(SUBCH)]

    def attribution(self, s):
        """Ports charged for an alert seen now on subchannel s."""
        self.model.roll(self.cycle // self.epoch)
        counts = [max(self.model.max[(s, p)], self.model.prev_max[(s, p)]) for p in range(PORTS)]
        top = max(counts)
        return {p for p in range(PORTS) if counts[p] and 2 * counts[p] >= top}

    def close_abo(self, s, cycles):
        for p in self.charged[s]:
            self.cost[p] = min(self.cost[p] + cycles, (1 << 32) - 1)

    def step_down(self, ports):
        for p in ports:
            if self.throttle_on:
                base = min(self.rate[p], self.limit[p])
                self.rate[p] = max(base >> STEP, FLOOR)
                self.hit[p] = True

    def epoch_end(self):
        for p in range(PORTS):
            if self.throttle_on and not self.hit[p]:
                self.rate[p] = min(max(self.rate[p], 1) << STEP, 0xFFFF)
            self.hit[p] = False

    def rate_in_force(self, p):
        return min(self.rate[p], self.limit[p]) if self.throttle_on else self.limit[p]

    async def abo_step(self, acts=None, rows=None, alerts=()):
        """One cycle with ACTs, row commands ({s: (cmd, bank)}) and alerts ((s, length)).

        An alert starts its abo_event in this cycle (the alert was seen in the previous
        one) and keeps abo_active set for `length` cycles from this one.
        """
        dut = self.dut
        rows = rows or {}
        event = 0
        for s, length in alerts:
            event |= 1 << s
            if self.open_abo[s] is not None:
                self.close_abo(s, self.cycle - self.open_abo[s])
            self.open_abo[s] = self.cycle
            self.active_until[s] = self.cycle + length
            self.charged[s] = self.attribution(s)
            self.step_down(self.charged[s])
            self.windows[s] = {"start": self.cycle - 1 - int(dut.alert_lat.value),
                               "open": set(range(RANKS)),
                               "rank": [0] * RANKS, "bank": {}}
        active = 0
        for s in range(SUBCH):
            if self.active_until[s] is not None and self.cycle < self.active_until[s]:
                active |= 1 << s
            elif self.open_abo[s] is not None:
                # The recovery counts from the cycle the alert was seen until the gate opens
                self.close_abo(s, self.cycle - self.open_abo[s] + 1)
                self.open_abo[s] = None
                self.active_until[s] = None
        dut.abo_event.value = event
        dut.abo_active.value = active

        valid = cmd = rank = bg = ba = 0
        for s, (c, b) in rows.items():
            valid |= 1 << s
            cmd |= c << (4 * s)
            rank |= (b >> 5) << s
            bg |= ((b >> 2) & 7) << (3 * s)
            ba |= (b & 3) << (2 * s)
            self.rows.append((self.cycle, s, c, b))
        dut.row_valid.value = valid
        dut.row_cmd.value = cmd
        dut.row_rank.value = rank
        dut.row_bg.value = bg
        dut.row_bank.value = ba
        self.count_rows()
        if self.cycle % self.epoch == self.epoch - 1:
            self.epoch_end()
        await self.step(acts)

    def count_rows(self):
        """Feed the Max model the row commands as far as every window is known."""
        for s in range(SUBCH):
            window = self.windows[s]
            if window is None:
                continue
            for cycle, sub, c, b in self.rows:
                if sub != s or cycle < window["start"] or cycle in window.setdefault("seen", set()):
                    continue
                window["seen"].add(cycle)
                r = b >> 5
                if r not in window["open"]:
                    continue
                if c == ROW_ACT:
                    window["rank"][r] = min(window["rank"][r] + 1, MAX_W_TOP)
                    window["bank"][b] = min(window["bank"].get(b, 0) + 1, MAX_W_TOP)
                elif c == ROW_RFMAB:
                    window["open"].discard(r)
                    peak = max([n for k, n in window["bank"].items() if k >> 5 == r] or [0])
                    self.max_rank[s][r] = max(self.max_rank[s][r], window["rank"][r])
                    self.max_bank[s][r] = max(self.max_bank[s][r], peak)

    def check_costs(self):
        got = int(self.dut.abo_cost.value)
        for p in range(PORTS):
            assert (got >> (32 * p)) & 0xFFFFFFFF == self.cost[p], ("cost", p, (got >> (32 * p)) & 0xFFFFFFFF,
                                                                  self.cost[p])

    def check_rates(self):
        got = int(self.dut.act_rate.value)
        for p in range(PORTS):
            value = (got >> (16 * p)) & 0xFFFF
            assert value == self.rate_in_force(p), ("rate", p, hex(value), hex(self.rate_in_force(p)))

    def check_max(self):
        rank_word = int(self.dut.abo_max_rank.value)
        bank_word = int(self.dut.abo_max_bank.value)
        for s in range(SUBCH):
            for r in range(RANKS):
                shift = 8 * (2 * s + r)
                assert (rank_word >> shift) & 0xFF == self.max_rank[s][r], ("max rank", s, r, rank_word)
                assert (bank_word >> shift) & 0xFF == self.max_bank[s][r], ("max bank", s, r, bank_word)

    async def quiet(self, n):
        for _ in range(n):
            await self.abo_step()


@cocotb.test()
async def attribution_over_epoch_boundaries(dut):
    """Alerts just after an epoch boundary go to the port that built the hot bank."""
    epoch = 400
    bench = AboBench(dut, epoch=epoch, seed=6)
    await bench.start()
    attacker = 0
    victims = [p for p in range(PORTS) if p != attacker]
    for round_index in range(6):
        # The attacker hammers one bank late in the epoch, the others spread thin
        while bench.cycle % epoch < epoch - 120:
            acts = {}
            for s in range(SUBCH):
                if bench.rng.random() < 0.3:
                    acts[s] = (bench.rng.choice(victims or [attacker]), bench.rng.randrange(BANKS))
            await bench.abo_step(acts)
        for _ in range(100):
            await bench.abo_step({s: (attacker, 7) for s in range(SUBCH)})
        await bench.quiet(epoch - bench.cycle % epoch + 1 + round_index)
        # Victims touch one bank a little in the new epoch before the alert
        for _ in range(6):
            await bench.abo_step({s: (victims[round_index % len(victims)] if victims else attacker, 3)
                                  for s in range(SUBCH)})
        await bench.quiet(8)
        subch = round_index % SUBCH
        charged = bench.attribution(subch)
        assert charged == {attacker}, charged
        await bench.abo_step(alerts=[(subch, 150 + 13 * round_index)])
        await bench.quiet(200)
        bench.check_costs()
    assert bench.cost[attacker] > 0
    assert all(bench.cost[p] == 0 for p in victims)


@cocotb.test()
async def attribution_half_of_highest(dut):
    """Every port at or above half of the highest count is charged; alerts inside a recovery split it."""
    bench = AboBench(dut, epoch=1 << 20, seed=7)
    await bench.start()
    for trial in range(12):
        subch = bench.rng.randrange(SUBCH)
        for _ in range(bench.rng.randint(20, 120)):
            acts = {}
            for s in range(SUBCH):
                if bench.rng.random() < 0.7:
                    acts[s] = (bench.rng.randrange(PORTS), bench.rng.randrange(4))
            await bench.abo_step(acts)
        await bench.quiet(8)
        if trial % 3 == 2:
            # A second alert while the first recovery still holds the gate
            await bench.abo_step(alerts=[(subch, 300)])
            await bench.quiet(bench.rng.randint(10, 60))
            await bench.abo_step(alerts=[(subch, 90)])
        elif trial % 3 == 1 and SUBCH > 1:
            await bench.abo_step(alerts=[(0, 70), (1, 120)])
        else:
            await bench.abo_step(alerts=[(subch, bench.rng.randint(40, 400))])
        await bench.quiet(420)
        bench.check_costs()
    assert sum(1 for c in bench.cost if c) > 1


@cocotb.test()
async def throttle_steps_down_and_up(dut):
    """Attributed ABOs step the rate down to the floor, quiet epochs step it back up."""
    epoch = 300
    limit = [0xFFFF] * PORTS
    limited = 0
    limit[limited] = 0x0400
    bench = AboBench(dut, epoch=epoch, seed=8, limit=limit)
    await bench.start()
    dut.qos_act_rate.value = sum(v << (16 * p) for p, v in enumerate(limit))
    attacker = 1 % PORTS
    for alert in range(5):
        await bench.quiet(20 - bench.cycle % epoch if bench.cycle % epoch < 20 else epoch - bench.cycle % epoch + 20)
        for _ in range(30):
            await bench.abo_step({0: (attacker, 9)})
        await bench.quiet(10)
        await bench.abo_step(alerts=[(0, 60)])
        await bench.quiet(100)
        bench.check_rates()
    assert bench.rate_in_force(attacker) == FLOOR
    # Quiet epochs raise the rate back to QOS_ACT_RATE
    for _ in range(12):
        await bench.quiet(epoch // 2)
        bench.check_rates()
    assert bench.rate_in_force(attacker) == 0xFFFF

    # A port limited below the floor never gets more than its QOS_ACT_RATE
    for _ in range(60):
        await bench.abo_step({0: (limited, 11)})
    await bench.quiet(10)
    await bench.abo_step(alerts=[(0, 60)])
    await bench.quiet(100)
    bench.check_rates()
    assert limited in bench.charged[0]
    assert bench.rate_in_force(limited) == 0x0400

    # EN clear: costs still charged, every rate at QOS_ACT_RATE; timing-safe mode likewise
    for setting in ("en", "safe"):
        if setting == "en":
            dut.throttle_en.value = 0
        else:
            dut.throttle_en.value = 1
            dut.timing_safe.value = 1
        bench.throttle_on = False
        bench.rate = [0xFFFF] * PORTS
        for _ in range(30):
            await bench.abo_step({0: (attacker, 9)})
        await bench.quiet(10)
        await bench.abo_step(alerts=[(0, 60)])
        await bench.quiet(100)
        bench.check_rates()
        bench.check_costs()
    dut.timing_safe.value = 0
    bench.throttle_on = True
    await bench.quiet(4)
    bench.check_rates()


@cocotb.test()
async def throttle_saturation(dut):
    """Steps that would pass the floor stop at it, steps up stop at QOS_ACT_RATE, big STEP values."""
    epoch = 200
    bench = AboBench(dut, epoch=epoch, seed=9)
    await bench.start()
    global STEP
    saved = STEP
    try:
        for step in (15, 4, 0):
            STEP = step
            dut.throttle_step.value = step
            for _ in range(3):
                await bench.quiet(20 - bench.cycle % epoch if bench.cycle % epoch < 20 else epoch - bench.cycle % epoch + 20)
                for _ in range(20):
                    await bench.abo_step({s: (0, 1) for s in range(SUBCH)})
                await bench.quiet(10)
                await bench.abo_step(alerts=[(s, 40) for s in range(SUBCH)])
                await bench.quiet(60)
                bench.check_rates()
            for _ in range(4):
                await bench.quiet(epoch)
                bench.check_rates()
    finally:
        STEP = saved


@cocotb.test()
async def throttle_climbs_from_zero(dut):
    """With FLOOR 0, ABOs take the rate to 0 and quiet epochs bring it back to QOS_ACT_RATE."""
    epoch = 300
    bench = AboBench(dut, epoch=epoch, seed=11)
    await bench.start()
    global STEP, FLOOR
    saved = STEP, FLOOR
    try:
        FLOOR = 0
        dut.throttle_floor.value = 0
        for step in (15, 4, 1):
            STEP = step
            dut.throttle_step.value = step
            # One alert about every 80 cycles, so every epoch holds one
            for _ in range(16 // step + 1):
                for _ in range(12):
                    await bench.abo_step({0: (0, 5)})
                await bench.quiet(10)
                await bench.abo_step(alerts=[(0, 40)])
                await bench.quiet(60)
                bench.check_rates()
            assert bench.rate[0] == 0, hex(bench.rate[0])
            for _ in range(16 // step + 2):
                await bench.quiet(epoch)
                bench.check_rates()
            assert bench.rate_in_force(0) == 0xFFFF
    finally:
        STEP, FLOOR = saved
        dut.throttle_floor.value = FLOOR
        dut.throttle_step.value = STEP


@cocotb.test()
async def max_with_acts_inside_the_input_latency(dut):
    """ACTs from the device's alert cycle to each rank's first RFM, those of the latency included."""
    bench = AboBench(dut, epoch=1 << 20, seed=10)
    await bench.start()
    for trial in range(16):
        lat = [0, 2, 7, 15][trial % 4]
        dut.alert_lat.value = lat
        await bench.quiet(20)
        subch = bench.rng.randrange(SUBCH)
        # ACT stream before and across the alert, at random banks, one row command a cycle
        burst = bench.rng.randint(lat + 3, lat + 12)
        alert_at = bench.cycle + burst - bench.rng.randint(0, 4)
        for i in range(burst):
            rows = {}
            for s in range(SUBCH):
                if bench.rng.random() < 0.8:
                    rows[s] = (ROW_ACT, bench.rng.randrange(4) + 32 * bench.rng.randrange(RANKS))
            alerts = [(subch, 200)] if bench.cycle == alert_at else []
            await bench.abo_step(rows=rows, alerts=alerts)
        while bench.open_abo[subch] is None:
            await bench.abo_step(alerts=[(subch, 200)] if bench.cycle >= alert_at else [])
        await bench.quiet(bench.rng.randint(2, 30))
        # First RFM of each rank, then a late ACT that must not count
        for r in range(RANKS):
            await bench.abo_step(rows={subch: (ROW_RFMAB, 32 * r)})
            await bench.quiet(3)
        await bench.abo_step(rows={subch: (ROW_ACT, 5)})
        await bench.quiet(220)
        bench.check_max()
        if trial == 9:
            dut.abo_max_clear.value = 1
            await bench.step()
            dut.abo_max_clear.value = 0
            bench.max_rank = [[0] * RANKS for _ in range(SUBCH)]
            bench.max_bank = [[0] * RANKS for _ in range(SUBCH)]
            await bench.quiet(2)
            bench.check_max()
    assert any(v for row in bench.max_rank for v in row)


@cocotb.test()
async def max_saturation(dut):
    """A window that never closes on time saturates both maxima at 255."""
    bench = AboBench(dut, epoch=1 << 20, seed=11)
    await bench.start()
    await bench.quiet(20)
    await bench.abo_step(alerts=[(0, 400)])
    for _ in range(300):
        await bench.abo_step(rows={0: (ROW_ACT, 1)})
    await bench.abo_step(rows={0: (ROW_RFMAB, 0)})
    await bench.quiet(30)
    bench.check_max()
    assert bench.max_rank[0][0] == 255 and bench.max_bank[0][0] == 255


@cocotb.test()
async def cost_saturation(dut):
    """A port's recovery cost stops at the top of its 32-bit register."""
    bench = AboBench(dut, epoch=1 << 20, seed=12)
    await bench.start()

    # Counting up to the top takes 2^32 recovery cycles, so we load the
    # attacker's cost just below it
    near_top = (1 << 32) - 100
    dut.u_actgov.abo_cost.value = near_top
    bench.cost[0] = near_top
    await bench.quiet(2)
    bench.check_costs()

    for _ in range(40):
        await bench.abo_step({s: (0, 5) for s in range(SUBCH)})
    await bench.quiet(8)
    assert bench.attribution(0) == {0}
    await bench.abo_step(alerts=[(0, 300)])
    await bench.quiet(320)
    bench.check_costs()
    assert bench.cost[0] == (1 << 32) - 1


@cocotb.test()
async def max_clear_near_the_first_rfm(dut):
    """ABO_MAX_CLEAR at each cycle from a rank's first RFM up to the update bound leaves either that
    window's figure or zero, and zero once the bound has passed."""
    bench = AboBench(dut, epoch=1 << 20, seed=13)
    await bench.start()
    update_bound = 18
    outcomes = set()
    for offset in range(update_bound + 2):
        await bench.quiet(20)
        await bench.abo_step(alerts=[(0, 150)])
        for _ in range(3 + offset % 5):
            await bench.abo_step(rows={0: (ROW_ACT, 1 + offset % 3)})

        # First RFM of rank 0 in cycle 0, of the other rank (no ACT in its window) in cycle 1
        for cycle in range(update_bound + 4):
            rows = None
            if cycle == 0:
                rows = {0: (ROW_RFMAB, 0)}
            elif cycle == 1 and RANKS > 1:
                rows = {0: (ROW_RFMAB, 32)}
            dut.abo_max_clear.value = int(cycle == offset)
            await bench.abo_step(rows=rows)
            if cycle == 0:
                window = bench.windows[0]
                figure = (window["rank"][0], max(n for b, n in window["bank"].items() if b >> 5 == 0))
        dut.abo_max_clear.value = 0
        await bench.quiet(180)

        got = (int(dut.abo_max_rank.value) & 0xFF, int(dut.abo_max_bank.value) & 0xFF)
        allowed = {(0, 0)} if offset > update_bound else {(0, 0), figure}
        assert got in allowed, (offset, got, figure)
        outcomes.add(got == figure)
    assert outcomes == {True, False}
