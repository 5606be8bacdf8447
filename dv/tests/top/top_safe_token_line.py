"""Timing-safe mode with a port that has no ACT token on a line it shares with another port."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.vt_model import LINE_BYTES
from tb.vt_probe import PortProbe
from tb.vt_traffic import named_seed
from top_safe import (READ, SLOT_LEN, STATE_ENTERING, STATE_ON, WRITE, SafeBench, check_table, preload_zero,
                      slot_word)
from top_safe_entry import EXAMPLE_TABLE

SERVED = 0
HELD = 1

# The example table, then a read slot of port 1 on bank group 0 and a read
# and a write slot of port 0 on bank group 1. Bank groups 0 and 1 then have
# read slots of both ports, and bank group 1 write slots of both, so a shared
# line can be served in either port's slots. Slot 16 stays idle, because a
# read there would come 5 cycles after the write slot of bank group 7 against
# ceil(T_WTR_S / 8) = 9, and 5 cycles before bank group 0 returns in slot 0
# against 35.
TABLE = (EXAMPLE_TABLE + [(HELD, READ, 0, 0), (SERVED, READ, 1, 0)] + [None] * 6
         + [(SERVED, WRITE, 1, 0)] + [None] * 5)

FRONT_END = 6
INSERT = 1
# The specification gives no figure from a RD to its R beats. We allow RDLAT
# and this many cycles for the ECC check and the return path.
RETURN_SLACK = 16
# A waiting port's bit reaches the entry it waits on one cycle per chain link
LINK = 1
# A handshake seen on the environment's cycle count may be one cycle late
SAMPLE = 1
# Cycles from tau 0 to the first request, room for the set-up in between
SETTLE = 200


class Windows:
    """The maintenance windows of the registers, in tau, and the frame time they leave to the slots."""

    def __init__(self, ref_offset, ref_length, rfm_offset, rfm_length, interval, cadence):
        self.kinds = ((ref_offset, ref_length, interval), (rfm_offset, rfm_length, cadence))

    def open_at(self, tau):
        """End of the window open in cycle `tau`, or None."""
        for offset, length, period in self.kinds:
            if tau >= offset and (tau - offset) % period < length:
                return tau - (tau - offset) % period + length
        return None

    def next_opening(self, tau):
        openings = []
        for offset, _, period in self.kinds:
            count = 0 if tau < offset else (tau - offset) // period + 1
            openings.append(offset + count * period)
        return min(openings)

    def advance(self, tau, frame_time):
        """First tau by which the frame has run `frame_time` cycles from `tau`. No slot starts while
        a window is open, and a slot that falls due in one starts when it closes, so the frame
        stands still for at most the length of every window."""
        while True:
            end = self.open_at(tau)
            if end is not None:
                tau = end
                continue
            if frame_time == 0:
                return tau
            step = min(frame_time, self.next_opening(tau) - tau)
            tau += step
            frame_time -= step


class TokenBench(SafeBench):
    """The table above at the reset values of every other register, port 1's ACT bucket emptied before entry."""

    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.table = list(TABLE)
        self.windows = None
        self.tau_zero = None
        self.frame = None
        self.column = None

    async def bring_up(self, mode):
        env = self.env
        for device in env.dev:
            device.alert_threshold = self.threshold
        await self.init()
        self.timing = dict(env.dev[0].timing)
        self.configured = False
        self.on_cycle = None
        await env.reg_write(f"QOS_ACT_RATE({HELD})", 0)
        await env.reg_write(f"QOS_ACT_BURST({HELD})", 0)
        if mode:
            await self.enter()
        self.log_lap("bring-up")

    async def configure(self):
        env = self.env
        timing = self.timing
        regs = env.regs
        self.column, close = check_table(self.table, timing, self.build.ranks)
        self.frame = SLOT_LEN * len(self.table)

        # Window rules of the specification at the reset values
        lead = regs["SAFE_LEAD_RESET"]
        ref_offset, ref_length = regs["SAFE_REF_WIN_RESET"] & 0xFFFF, regs["SAFE_REF_WIN_RESET"] >> 16
        rfm_offset, rfm_length = regs["SAFE_RFM_WIN_RESET"] & 0xFFFF, regs["SAFE_RFM_WIN_RESET"] >> 16
        rfms = env.dev[0].rfm_per_alert
        interval = timing["T_REFI"]
        self.cadence = regs["CADENCE_RESET"]
        assert lead >= close + 1 + -(-timing["T_RP"] // 8)
        assert ref_length >= lead + 16 + -(-timing["T_RFC"] // 8)
        assert rfm_length >= lead + 16 + rfms * -(-timing["T_RFM"] // 8) + 2 * self.build.ranks
        assert self.cadence % interval == 0 and ref_offset + ref_length <= interval
        self.windows = Windows(ref_offset, ref_length, rfm_offset, rfm_length, interval, self.cadence)

        await env.reg_write("SAFE_FRAME", SLOT_LEN | len(self.table) << 16)
        for slot, entry in enumerate(self.table):
            await env.reg_write(regs["SAFE_SLOT"](slot), slot_word(entry))
        self.configured = True

    async def enter(self, bound=None):
        """Set CTRL.TIMING_SAFE and poll until on. Tau 0 lies after the start of the last poll that
        read entering and no later than the end of the one that read on."""
        env = self.env
        if not self.configured:
            await self.configure()
        bound = bound or self.entry_bound()
        await env.reg_write("CTRL", env.ctrl | env.regs["CTRL_TIMING_SAFE"])
        start = after = env.cycle
        while True:
            polled = env.cycle
            state = await self.state()
            if state == STATE_ON:
                break
            assert state == STATE_ENTERING, f"SAFE_STATUS.STATE {state} while entering"
            assert env.cycle - start <= bound + 64, f"entry not done after {env.cycle - start} cycles, bound {bound}"
            after = polled
        self.on_cycle = env.cycle
        self.tau_zero = range(after + 1, env.cycle + 1)
        entry = (await env.reg_read("SAFE_ENTRY")) & 0xFFFFFF
        assert entry <= bound, f"SAFE_ENTRY {entry} cycles, bound {bound}"
        assert not await self.config_error(), "CONFIG_ERR set after entry"
        return entry

    def advance(self, cycle, frame_time):
        """Latest cycle by which the frame has run `frame_time` cycles from `cycle`, over every
        tau 0 the polls allow. Subchannel 0 runs its frame on tau."""
        return max(zero + self.windows.advance(cycle - zero, frame_time) for zero in self.tau_zero)

    def slot_wait(self, eligible, frames=1):
        """Cycle after the column command of an entry that takes part in a slot from cycle
        `eligible` and needs the `frames`-th occurrence of its slot: it must be queued three cycles
        before the slot, which comes within one frame of frame time, and its column command
        follows C cycles after the slot starts."""
        return self.advance(eligible + 3, frames * self.frame) + self.column + 1

    def read_inserted(self, ar):
        """Latest insert of a read whose AR was seen in cycle `ar`: the front end, the port's turn
        and its other direction, and the insert."""
        return ar + SAMPLE + FRONT_END + 2 * self.build.ports + INSERT

    def write_answered(self, last_beat):
        """Latest B of a full write whose last W beat was seen in cycle `last_beat`: the front end,
        the port's turn and its other direction, and the cycle of the B response."""
        return last_beat + SAMPLE + FRONT_END + 2 * self.build.ports + 1

    @staticmethod
    def write_inserted(request):
        """Latest insert of a full write, which is answered with B at its grant and inserted in the next cycle."""
        return request.answered + SAMPLE + INSERT

    async def read_return(self):
        return ((await self.env.reg_read("PHY_CFG")) >> 8) & 0x1F

    async def act_count(self, port):
        return await self.env.reg_read(f"QOS_ACT_COUNT({port})")

    async def check_mode(self, what):
        state = await self.state()
        error = await self.config_error()
        assert state == STATE_ON and not error, f"{what}: SAFE_STATUS.STATE {state}, CONFIG_ERR 0x{error:x}"


class Handshakes:
    """Cycles of the AR and last W beat handshakes of a port on the environment's count."""

    def __init__(self, bench, port):
        self.bench = bench
        self.seen = {"ar": [], "w": []}
        self.probe = PortProbe(bench.dut, port)
        self.probe.listeners.append(self._seen)

    def _seen(self, kind, cycle, value):
        if kind in self.seen:
            self.seen[kind].append(self.bench.env.cycle)

    async def nth(self, kind, count):
        """Cycle of the `count`-th handshake of a kind since the probe started, once it is seen."""
        while len(self.seen[kind]) < count:
            await RisingEdge(self.bench.dut.clk)
        return self.seen[kind][count - 1]

    def stop(self):
        self.probe.stop()


async def at(bench, cycle):
    assert bench.env.cycle <= cycle, f"the set-up ran to cycle {bench.env.cycle}, past the stimulus at {cycle}"
    while bench.env.cycle < cycle:
        await RisingEdge(bench.dut.clk)


def lines(bench, seed_name):
    """Lines on subchannel 0, each at a bank or row of its own: X, one of port 0 and one of port 1
    in bank group 0, and X1 and two of port 1 in bank group 1."""
    rng = random.Random(named_seed(seed_name))
    amap = bench.model.map
    banks = rng.sample(range(4), 3)
    rows = rng.sample(range(0x100, 0x4000), 6)
    found = {
        "x": amap.address(bank_group=0, bank=banks[0], row=rows[0], column=rng.randrange(64)),
        "own": amap.address(bank_group=0, bank=banks[1], row=rows[1], column=rng.randrange(64)),
        "held": amap.address(bank_group=0, bank=banks[2], row=rows[2], column=rng.randrange(64)),
        "x1": amap.address(bank_group=1, bank=banks[0], row=rows[3], column=rng.randrange(64)),
        "held1": amap.address(bank_group=1, bank=banks[1], row=rows[4], column=rng.randrange(64)),
        "held_write1": amap.address(bank_group=1, bank=banks[2], row=rows[5], column=rng.randrange(64)),
    }
    preload_zero(bench, found.values())
    return found


async def wait_all(bench, requests, until):
    while bench.env.cycle <= until and not all(request.done.is_set() for request in requests):
        await ClockCycles(bench.dut.clk, 8)


def late(requests, until):
    return [label for label, request in requests.items() if request.answered is None or request.answered > until]


async def answered_at_admission(bench, handshakes, count, request, what):
    """Wait for the B of a full write, the `count`-th write seen by `handshakes`, and check it comes at admission."""
    last_beat = await handshakes.nth("w", count)
    bound = bench.write_answered(last_beat)
    await wait_all(bench, [request], bound)
    assert not late({"write": request}, bound), f"{what}: no B within {bound - last_beat} cycles of the last W beat"


def described(requests, start):
    return ", ".join(f"{label} {'unanswered' if request.answered is None else request.answered - start}"
                     for label, request in requests.items())


async def refill(bench, held, since):
    """Give port 1 its tokens back and wait for its requests. Each held request needs its own
    slot, one frame after another at the busiest table entry."""
    env = bench.env
    await env.reg_write(f"QOS_ACT_RATE({HELD})", env.regs["QOS_ACT_RATE_RESET"])
    await env.reg_write(f"QOS_ACT_BURST({HELD})", env.regs["QOS_ACT_BURST_RESET"])
    # In force in admission two cycles after the write, which is before the access completes
    restored = env.cycle
    frames = max(1, len([request for request in held.values() if not request.done.is_set()]))
    bound = bench.slot_wait(restored, frames) - 1 + await bench.read_return() + RETURN_SLACK
    await wait_all(bench, list(held.values()), bound)
    assert not late(held, bound), (f"port {HELD}'s requests not answered within {bound - restored} cycles of its "
                                   f"tokens coming back: {described(held, since)} cycles after the first request")


async def check_no_held_acts(bench, acts, prefix=""):
    """No ACT debited to the held port since its ACT count read `acts`."""
    held_acts = await bench.act_count(HELD) - acts
    assert held_acts == 0, f"{prefix}{held_acts} ACTs debited to port {HELD}, whose bucket is empty"


async def shared_read_then_write(bench, name, extra_held):
    """Port 1 reads X, port 0 writes X 200 cycles later, and 100 cycles after that port 0 reads X
    and a line of its own in bank group 0. With `extra_held` port 1 also reads a line of its own
    in bank group 0 before X, and reads and writes lines of its own in bank group 1."""
    served, held = bench.ports[SERVED], bench.ports[HELD]
    rng = random.Random(named_seed("safe-token-line-data"))
    line = lines(bench, "safe-token-lines")
    acts = await bench.act_count(HELD)

    start = bench.on_cycle + SETTLE
    handshakes = Handshakes(bench, SERVED)
    requests = {}
    own_held = {}
    if extra_held:
        await at(bench, start - 50)
        own_held["port 1 read of its own line in bank group 0"] = held.issue_read(line["held"], ident=1)
    await at(bench, start)
    shared = held.issue_read(line["x"], ident=0)
    if extra_held:
        own_held["port 1 read in bank group 1"] = held.issue_read(line["held1"], ident=2)
        own_held["port 1 write in bank group 1"] = held.issue_write(line["held_write1"], rng.randbytes(LINE_BYTES),
                                                                    length=2, ident=3)
    await at(bench, start + 200)
    requests["write of X"] = served.issue_write(line["x"], rng.randbytes(LINE_BYTES), length=2, ident=0)
    await at(bench, start + 300)
    requests["read of X"] = served.issue_read(line["x"], ident=1)
    requests["read of its own line"] = served.issue_read(line["own"], ident=2)

    # Port 1's read of X can go once port 0's write waits on it, then the
    # write in port 0's write slot, then the read of X in port 0's read slot.
    # Port 0's own read can take one of those read slots first.
    await answered_at_admission(bench, handshakes, 1, requests["write of X"], f"{name}: port {SERVED}'s write of X")
    shared_read = bench.slot_wait(bench.write_inserted(requests["write of X"]) + LINK)
    write = bench.slot_wait(shared_read)
    read = bench.slot_wait(max(write, bench.read_inserted(await handshakes.nth("ar", 2))), frames=2)
    handshakes.stop()
    returned = await bench.read_return() + RETURN_SLACK
    bound = read - 1 + returned
    await wait_all(bench, list(requests.values()), bound)
    await bench.check_mode(f"{name}: after port {SERVED}'s requests")
    assert not late(requests, bound), (
        f"{name}: port {SERVED}'s requests behind port {HELD}'s read of X not all answered within "
        f"{bound - start} cycles of that read while port {HELD} has no ACT token: "
        f"{described(requests, start)} cycles after it; port {HELD}'s read of X "
        f"{'answered' if shared.done.is_set() else 'unanswered'}")

    await check_no_held_acts(bench, acts, f"{name}: ")
    early = [label for label, request in own_held.items() if request.kind == "read" and request.done.is_set()]
    assert not early, f"{name}: {early} answered while port {HELD} has no ACT token"

    answers = {label: request.answered - bench.on_cycle for label, request in requests.items()}
    await refill(bench, {"read of X": shared, **own_held}, start)
    return answers


@cocotb.test()
async def held_read_ahead_of_shared_write(dut):
    """The base case, then again from reset with port 1 also sending requests of its own lines;
    port 0's answers must come in the same cycles after tau 0."""
    name = "safe-token-line"
    bench = TokenBench(dut, name)
    env = bench.env
    env.watchdog(200_000)
    await bench.start()
    first_on = bench.on_cycle - bench.marker
    alone = await shared_read_then_write(bench, name, extra_held=False)
    await bench.ports.drain()
    bench.model.check_idle()
    env.check()

    await bench.restart()
    assert bench.on_cycle - bench.marker == first_on, (
        f"the second entry read on {bench.on_cycle - bench.marker} cycles after reset, the first {first_on}")
    busy = await shared_read_then_write(bench, f"{name}-busy", extra_held=True)
    dut._log.info("%s: port %d's answers after tau 0 with port %d on X only %s, with its own lines too %s", name,
                  SERVED, HELD, alone, busy)
    assert alone == busy, (f"port {SERVED}'s answers move with port {HELD}'s requests to lines of its own: "
                           f"{alone} against {busy} cycles after on")
    await bench.finish()


@cocotb.test()
async def chain_of_three_on_shared_line(dut):
    """Port 1 reads X, and port 0 writes and reads X right behind it, with nothing else queued."""
    name = "safe-token-chain"
    bench = TokenBench(dut, name)
    env = bench.env
    env.watchdog(100_000)
    await bench.start()
    served, held = bench.ports[SERVED], bench.ports[HELD]
    rng = random.Random(named_seed(name))
    line = lines(bench, name)
    acts = await bench.act_count(HELD)

    start = bench.on_cycle + SETTLE
    await at(bench, start)
    shared = held.issue_read(line["x"], ident=0)
    await at(bench, start + 2 * bench.build.ports)
    handshakes = Handshakes(bench, SERVED)
    write = served.issue_write(line["x"], rng.randbytes(LINE_BYTES), length=2, ident=0)
    sent = env.cycle
    await answered_at_admission(bench, handshakes, 1, write, f"port {SERVED}'s write of X")
    read = served.issue_read(line["x"], ident=1)

    # Port 1's read, port 0's write and port 0's read, each in a slot of its own
    shared_read = bench.slot_wait(bench.write_inserted(write) + LINK)
    written = bench.slot_wait(shared_read)
    last = bench.slot_wait(max(written, bench.read_inserted(await handshakes.nth("ar", 1))))
    handshakes.stop()
    bound = last - 1 + await bench.read_return() + RETURN_SLACK
    await wait_all(bench, [read], bound)
    await bench.check_mode(name)
    assert not late({"read": read}, bound), (
        f"port {SERVED}'s read of X behind its write of X and port {HELD}'s read of X while port {HELD} has no ACT "
        f"token: {described({'write': write, 'read': read}, sent)} cycles after the write was sent, bound "
        f"{bound - sent}")
    await check_no_held_acts(bench, acts)
    await refill(bench, {"read of X": shared}, start)
    await bench.finish()


@cocotb.test()
async def held_write_ahead_of_shared_read(dut):
    """Port 1 writes X in bank group 1, its own write slot there, and port 0 then reads X in its read slot."""
    name = "safe-token-write"
    bench = TokenBench(dut, name)
    env = bench.env
    env.watchdog(100_000)
    await bench.start()
    served, held = bench.ports[SERVED], bench.ports[HELD]
    rng = random.Random(named_seed(name))
    line = lines(bench, name)
    acts = await bench.act_count(HELD)

    start = bench.on_cycle + SETTLE
    await at(bench, start)
    held_handshakes = Handshakes(bench, HELD)
    write = held.issue_write(line["x1"], rng.randbytes(LINE_BYTES), length=2, ident=0)
    await answered_at_admission(bench, held_handshakes, 1, write, f"port {HELD}'s write of X")
    held_handshakes.stop()
    await at(bench, start + 200)
    handshakes = Handshakes(bench, SERVED)
    read = served.issue_read(line["x1"], ident=0)
    sent = env.cycle

    # Port 1's write in a write slot of bank group 1, then port 0's read in its read slot
    written = bench.slot_wait(bench.read_inserted(await handshakes.nth("ar", 1)) + LINK)
    handshakes.stop()
    bound = bench.slot_wait(written) - 1 + await bench.read_return() + RETURN_SLACK
    await wait_all(bench, [read], bound)
    await bench.check_mode(name)
    assert not late({"read": read}, bound), (
        f"port {SERVED}'s read of X behind port {HELD}'s write of it, answered with B at cycle {write.answered}, "
        f"unanswered {env.cycle - sent} cycles after it was sent while port {HELD} has no ACT token "
        f"(bound {bound - sent})")
    await check_no_held_acts(bench, acts)
    await refill(bench, {}, start)
    await bench.finish()
