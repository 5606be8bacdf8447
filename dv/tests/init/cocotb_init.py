"""vt_init unit tests: register map, APB clock crossing, resets, init table and timing commit."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

from tests.init.regmap import BUILDS, RO, RW, TIMING, W1C, W1S, register_map, unmapped_offsets
from tests.init.regs_header import RegHeader

BUILD = os.environ.get("VT_INIT_BUILD", "large")
CFG = BUILDS[BUILD]
HDR = RegHeader()
CLK_NS = 2.5
PCLK_NS = 7.3
PHASES = 8
ACTGOV_LATENCY = 4
ROW_REFAB, ROW_REFSB, ROW_RFMAB, ROW_MRW = 3, 4, 5, 6
ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX = 7, 8, 9, 10
COL_MRR = 2
TBL_MRW, TBL_MRR, TBL_WAIT, TBL_END = 0, 1, 2, 3
INT_ECC_CE, INT_ECC_UE, INT_ABO, INT_ALERT_STUCK, INT_INIT_DONE, INT_COMMIT_DONE = (1 << b for b in range(6))


def timing_fields(value):
    """Split cfg.timing (packed, T_RCD in the top bits) into register order."""
    widths = [12] * 26 + [16] * 2
    total = sum(widths)
    fields = []
    offset = total
    for width in widths:
        offset -= width
        fields.append((value >> offset) & ((1 << width) - 1))
    return fields


def table_word0(cmd, rank_mask=0, ma=0, op=0):
    return cmd | rank_mask << 4 | ma << 8 | op << 16


class Bench:
    def __init__(self, dut, pclk_ns=PCLK_NS, seed=1):
        self.dut = dut
        self.pclk_ns = pclk_ns
        self.rng = random.Random(seed)
        self.cycle = 0
        self.issued = []
        self.mrr_returned = []
        self.claim_errors = []
        self.sched_delay_max = 4
        self.close_delay = None
        self.closed = [[1] * CFG["ranks"] for _ in range(CFG["subch"])]
        self.ecc_clear_pulses = [0] * CFG["subch"]
        self.abo_max_clear_pulses = 0
        self.timing_changes = []
        # Row commands of other owners to drive next cycle: (subchannel, command, rank)
        self.inject = []
        self.injected = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        cocotb.start_soon(Clock(dut.pclk, self.pclk_ns, unit="ns").start())
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "phy_ready",
                     "row_valid", "row_cmd", "row_rank", "col_valid", "col_cmd", "col_rank",
                     "mrr_valid", "mrr_data", "pd_state", "sr_state", "abo_active", "alert_stuck",
                     "ecc_ce_count", "ecc_ue_count", "ecc_ce_valid", "ecc_ce_addr", "ecc_ce_syndrome",
                     "ecc_ue_valid", "ecc_ue_addr", "ecc_ue_syndrome", "ecc_ce_irq", "ecc_ue_irq",
                     "qos_act_count", "qos_abo_cost", "actgov_count", "abo_max_rank", "abo_max_bank",
                     "abo_count", "abo_event", "alert_stuck_event", "scrub_addr", "scrub_passes"):
            getattr(dut, name).value = 0
        # The ACT governor's rates leave reset at 0xFFFF
        dut.throttle_rate.value = (1 << (16 * CFG["ports"])) - 1
        self.drive_closed()
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await Timer(10 * self.pclk_ns + 10 * CLK_NS, unit="ns")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.pclk)
        dut.presetn.value = 1
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.pclk, timeout_max=4000)
        self.apb.return_int = True
        cocotb.start_soon(self.count_cycles())
        cocotb.start_soon(self.watch_pulses())
        cocotb.start_soon(self.scheduler())
        cocotb.start_soon(self.governor())
        await FallingEdge(dut.pclk)

    def drive_closed(self):
        value = 0
        for k in range(CFG["subch"]):
            for r in range(CFG["ranks"]):
                value |= self.closed[k][r] << (k * CFG["ranks"] + r)
        self.dut.rank_closed.value = value

    async def count_cycles(self):
        last_timing = None
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            timing = int(self.dut.cfg_timing.value)
            if last_timing is not None and timing != last_timing:
                self.timing_changes.append((get_sim_time("ns"), timing))
            last_timing = timing

    async def watch_pulses(self):
        while True:
            await FallingEdge(self.dut.clk)
            clear = int(self.dut.ecc_clear.value)
            for k in range(CFG["subch"]):
                self.ecc_clear_pulses[k] += (clear >> k) & 1
            self.abo_max_clear_pulses += int(self.dut.abo_max_clear.value)

    def bit(self, signal, index):
        return (int(signal.value) >> index) & 1

    def field(self, signal, index, width):
        return (int(signal.value) >> (index * width)) & ((1 << width) - 1)

    async def scheduler(self):
        """Issue table requests after a random delay and model banks closing under a claim.

        One coroutine drives every subchannel, because the issue signals are
        packed vectors and a write replaces the whole vector.
        """
        dut = self.dut
        subch, ranks = CFG["subch"], CFG["ranks"]
        delay = [None] * subch
        claimed_since = [[None] * ranks for _ in range(subch)]
        released_since = [[None] * ranks for _ in range(subch)]
        close_target = [[0] * ranks for _ in range(subch)]
        while True:
            await FallingEdge(dut.clk)
            row_valid = row_cmd = row_rank = col_valid = col_cmd = col_rank = 0
            for k in range(subch):
                block = self.field(dut.tbl_block_act, k, ranks)
                close = self.field(dut.tbl_close, k, ranks)
                # Banks close some cycles after a claim and reopen after its release
                if self.close_delay is not None:
                    for r in range(ranks):
                        if (block >> r) & (close >> r) & 1:
                            released_since[k][r] = None
                            if claimed_since[k][r] is None:
                                claimed_since[k][r] = self.cycle
                                close_target[k][r] = self.rng.randint(0, self.close_delay)
                            if self.cycle - claimed_since[k][r] >= close_target[k][r]:
                                self.closed[k][r] = 1
                        else:
                            claimed_since[k][r] = None
                            if released_since[k][r] is None:
                                released_since[k][r] = self.cycle
                            if self.cycle - released_since[k][r] >= 3:
                                self.closed[k][r] = 0
                if not self.bit(dut.tbl_valid, k):
                    delay[k] = None
                    continue
                rank = self.bit(dut.tbl_rank, k)
                col = self.bit(dut.tbl_slot, k)
                if not ((block >> rank) & (close >> rank) & 1) or not self.closed[k][rank]:
                    self.claim_errors.append((self.cycle, k, rank))
                if delay[k] is None:
                    delay[k] = self.rng.randint(0, self.sched_delay_max)
                if delay[k]:
                    delay[k] -= 1
                    continue
                delay[k] = None
                entry = (self.cycle, k, "MRR" if col else "MRW", rank,
                         self.field(dut.tbl_ma, k, 8), 0 if col else self.field(dut.tbl_op, k, 8))
                self.issued.append(entry)
                if col:
                    assert self.field(dut.tbl_col_cmd, k, 2) == COL_MRR
                    col_valid |= 1 << k
                    col_cmd |= COL_MRR << 2 * k
                    col_rank |= rank << k
                    cocotb.start_soon(self.return_mrr(entry))
                else:
                    assert self.field(dut.tbl_row_cmd, k, 4) == ROW_MRW
                    row_valid |= 1 << k
                    row_cmd |= ROW_MRW << 4 * k
                    row_rank |= rank << k
            for k, cmd, rank in self.inject:
                if not (row_valid >> k) & 1:
                    row_valid |= 1 << k
                    row_cmd |= cmd << 4 * k
                    row_rank |= rank << k
                    self.injected.append((get_sim_time("ns"), k, cmd, rank))
            self.inject = []
            if self.close_delay is not None:
                self.drive_closed()
            dut.row_valid.value = row_valid
            dut.row_cmd.value = row_cmd
            dut.row_rank.value = row_rank
            dut.col_valid.value = col_valid
            dut.col_cmd.value = col_cmd
            dut.col_rank.value = col_rank

    async def return_mrr(self, entry):
        for _ in range(self.rng.randint(4, 10)):
            await FallingEdge(self.dut.clk)
        data = self.rng.getrandbits(8)
        self.mrr_returned.append((entry, data))
        self.dut.mrr_valid.value = 1
        self.dut.mrr_data.value = data
        await FallingEdge(self.dut.clk)
        self.dut.mrr_valid.value = 0

    @staticmethod
    def governor_answer(sel):
        return (sel * 0x9E3779B1) & 0xFFFFFFFF

    async def governor(self):
        """ACTGOV_COUNT answers ACTGOV_LATENCY cycles after ACTGOV_SEL changes; garbage before."""
        history = []
        while True:
            await RisingEdge(self.dut.clk)
            history.append(int(self.dut.actgov_sel.value))
            history = history[-(ACTGOV_LATENCY + 1):]
            stable = len(history) > ACTGOV_LATENCY and len(set(history)) == 1
            self.dut.actgov_count.value = self.governor_answer(history[-1]) if stable else 0xDEAD0000

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strb=-1, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def clk_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def pulse(self, name, value):
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value from the specification."""
    bench = Bench(dut)
    await bench.start()
    for reg in register_map(BUILD):
        value = await bench.read(reg.offset)
        assert value == reg.reset, f"{reg.name} at {reg.offset:#06x}: {value:#010x}, expected {reg.reset:#010x}"
    assert int(dut.dram_reset_n.value) == 0
    assert int(dut.cfg_traffic_en.value) == 0
    assert timing_fields(int(dut.cfg_timing.value)) == [reset for _, reset in TIMING]
    assert int(dut.cfg_capacity_mb.value) == CFG["capacity"]


@cocotb.test()
async def access_rules(dut):
    """RW fields keep only their bits and obey byte strobes, RO ignores writes, W1S reads zero."""
    bench = Bench(dut, seed=2)
    await bench.start()
    rng = bench.rng
    regs = register_map(BUILD)
    expected = {}
    for reg in regs:
        if reg.name in ("INIT_CTRL", "TIMING_COMMIT", "INT_STATUS", "STATUS") or reg.access == W1S:
            continue
        data = rng.getrandbits(32)
        await bench.write(reg.offset, data)
        if reg.access == RW:
            expected[reg.offset] = data & reg.mask
        else:
            expected[reg.offset] = reg.reset
    # The governor answers for the select just written
    expected[HDR.VT_ACTGOV_COUNT] = Bench.governor_answer(expected[HDR.VT_ACTGOV_SEL])
    for reg in regs:
        if reg.offset in expected:
            value = await bench.read(reg.offset)
            assert value == expected[reg.offset], f"{reg.name}: {value:#x}, expected {expected[reg.offset]:#x}"
    # Byte strobes
    for reg in rng.sample([r for r in regs if r.access == RW and r.mask and r.name not in ("INIT_CTRL", "TIMING_COMMIT")], 40):
        old = await bench.read(reg.offset)
        data = rng.getrandbits(32)
        strb = rng.randint(0, 15)
        await bench.write(reg.offset, data, strb=strb)
        byte_mask = sum(0xFF << 8 * b for b in range(4) if strb >> b & 1)
        want = (old & ~(byte_mask & reg.mask)) | (data & byte_mask & reg.mask)
        value = await bench.read(reg.offset)
        assert value == want, f"{reg.name} strobe {strb:#x}: {value:#x}, expected {want:#x}"
    # Timing writes land in the shadow only
    assert timing_fields(int(dut.cfg_timing.value)) == [reset for _, reset in TIMING]
    # INIT_CTRL.ZQ_EN is RW, START reads zero while idle
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_ZQ_EN)
    assert await bench.read(HDR.VT_INIT_CTRL) == HDR.VT_INIT_CTRL_ZQ_EN
    # W1S action bits
    for k in range(CFG["subch"]):
        before = bench.ecc_clear_pulses[k]
        await bench.write(HDR.value(f"VT_ECC_CLEAR({k})"), 1, strb=0xE)
        await bench.write(HDR.value(f"VT_ECC_CLEAR({k})"), 1)
        await bench.clk_cycles(4)
        assert bench.ecc_clear_pulses[k] == before + 1
        assert sum(bench.ecc_clear_pulses) == sum(range(1)) + k + 1
        assert await bench.read(HDR.value(f"VT_ECC_CLEAR({k})")) == 0
    await bench.write(HDR.VT_ABO_MAX_CLEAR, 0)
    await bench.write(HDR.VT_ABO_MAX_CLEAR, 1)
    await bench.clk_cycles(4)
    assert bench.abo_max_clear_pulses == 1
    assert await bench.read(HDR.VT_ABO_MAX_CLEAR) == 0
    # cfg follows CTRL and CAPACITY, the capacity clamped to the build
    await bench.write(HDR.VT_CTRL, HDR.VT_CTRL_TRAFFIC_EN)
    await bench.write(HDR.VT_CAPACITY, 0xFFFFF)
    await bench.clk_cycles(3)
    assert int(dut.cfg_traffic_en.value) == 1
    assert int(dut.cfg_capacity_mb.value) == CFG["capacity"]
    assert await bench.read(HDR.VT_STATUS) & HDR.VT_STATUS_TRAFFIC_ON
    await bench.write(HDR.VT_CAPACITY, 1000)
    await bench.clk_cycles(3)
    assert int(dut.cfg_capacity_mb.value) == 1000


@cocotb.test()
async def safe_registers(dut):
    """The timing-safe registers and slot table reset, keep only their fields and obey byte strobes."""
    bench = Bench(dut, seed=17)
    await bench.start()
    rng = bench.rng
    slot_mask = 0x7 | 0x3 << 4 | 0x7 << 8 | 1 << 12
    regs = {HDR.VT_SAFE_FRAME: (HDR.VT_SAFE_FRAME_RESET, 0x00FF00FF),
            HDR.VT_SAFE_LEAD: (HDR.VT_SAFE_LEAD_RESET, 0xFF),
            HDR.VT_SAFE_REF_WIN: (HDR.VT_SAFE_REF_WIN_RESET, 0xFFFFFFFF),
            HDR.VT_SAFE_RFM_WIN: (HDR.VT_SAFE_RFM_WIN_RESET, 0xFFFFFFFF)}
    slots = [HDR.value(f"VT_SAFE_SLOT({s})") for s in rng.sample(range(HDR.VT_SAFE_SLOTS), 6)]
    regs.update({offset: (0, slot_mask) for offset in slots})

    def data_for(offset):
        # A slot's owner and rank stay inside the build, so any mix of bytes is a slot in use
        if offset not in slots:
            return rng.getrandbits(32)
        fields = (rng.randrange(CFG["ports"]) | rng.randrange(4) << 4 | rng.randrange(8) << 8
                  | rng.randrange(CFG["ranks"]) << 12)
        return fields | (rng.getrandbits(32) & ~slot_mask)

    expected = {}
    for offset, (reset, mask) in regs.items():
        assert await bench.read(offset) == reset, f"{offset:#x} resets to {reset:#x}"
        data = data_for(offset)
        await bench.write(offset, data)
        expected[offset] = data & mask
    for offset, (_, mask) in regs.items():
        value = await bench.read(offset)
        assert value == expected[offset], f"{offset:#x}: {value:#x}, expected {expected[offset]:#x}"
        data = data_for(offset)
        strb = rng.randint(1, 14)
        await bench.write(offset, data, strb=strb)
        byte_mask = sum(0xFF << 8 * b for b in range(4) if strb >> b & 1)
        want = (expected[offset] & ~(byte_mask & mask)) | (data & byte_mask & mask)
        value = await bench.read(offset)
        assert value == want, f"{offset:#x} strobe {strb:#x}: {value:#x}, expected {want:#x}"


@cocotb.test()
async def unmapped_pslverr(dut):
    """Addresses outside the map return PSLVERR on read and write and change nothing."""
    bench = Bench(dut, seed=3)
    await bench.start()
    for offset in unmapped_offsets(BUILD):
        await bench.read(offset, error=True)
        await bench.write(offset, 0xFFFFFFFF, error=True)
    for reg in register_map(BUILD):
        if reg.access != W1S and reg.name not in ("INIT_CTRL", "TIMING_COMMIT"):
            assert await bench.read(reg.offset) == reg.reset, reg.name


@cocotb.test()
async def status_inputs(dut):
    """RO registers show the unit status inputs in the specification's field layout."""
    bench = Bench(dut, seed=4)
    await bench.start()
    rng = bench.rng
    subch, ranks, ports = CFG["subch"], CFG["ranks"], CFG["ports"]
    values = {}
    for name, width in (("pd_state", subch * ranks), ("sr_state", subch * ranks), ("abo_active", subch),
                        ("alert_stuck", subch), ("ecc_ce_count", 32 * subch), ("ecc_ue_count", 32 * subch),
                        ("ecc_ce_valid", subch), ("ecc_ue_valid", subch), ("ecc_ce_addr", 28 * subch),
                        ("ecc_ue_addr", 28 * subch), ("ecc_ce_syndrome", 64 * subch),
                        ("ecc_ue_syndrome", 64 * subch), ("qos_act_count", 32 * ports),
                        ("qos_abo_cost", 32 * ports), ("abo_max_rank", 8 * subch * ranks),
                        ("abo_max_bank", 8 * subch * ranks), ("abo_count", 16 * subch),
                        ("throttle_rate", 16 * ports), ("scrub_addr", 32 * subch),
                        ("scrub_passes", 32 * subch)):
        values[name] = rng.getrandbits(width)
        getattr(dut, name).value = values[name]
    dut.phy_ready.value = 1

    def part(name, index, width):
        return (values[name] >> (index * width)) & ((1 << width) - 1)

    status = await bench.read(HDR.VT_STATUS)
    want = HDR.VT_STATUS_PHY_READY
    for k in range(subch):
        want |= part("abo_active", k, 1) << (HDR.VT_STATUS_ABO_ACTIVE_SHIFT + k)
        want |= part("alert_stuck", k, 1) << (HDR.VT_STATUS_ALERT_STUCK_SHIFT + k)
        for r in range(ranks):
            want |= part("pd_state", k * ranks + r, 1) << (HDR.VT_STATUS_PD_SHIFT + 2 * k + r)
            want |= part("sr_state", k * ranks + r, 1) << (HDR.VT_STATUS_SR_SHIFT + 2 * k + r)
    assert status == want, f"STATUS {status:#x}, expected {want:#x}"
    for k in range(subch):
        assert await bench.read(HDR.value(f"VT_ECC_CE_COUNT({k})")) == part("ecc_ce_count", k, 32)
        assert await bench.read(HDR.value(f"VT_ECC_UE_COUNT({k})")) == part("ecc_ue_count", k, 32)
        assert await bench.read(HDR.value(f"VT_ECC_CE_ADDR({k})")) == \
            part("ecc_ce_addr", k, 28) | part("ecc_ce_valid", k, 1) << 31
        assert await bench.read(HDR.value(f"VT_ECC_UE_ADDR({k})")) == \
            part("ecc_ue_addr", k, 28) | part("ecc_ue_valid", k, 1) << 31
        for name, reg in (("ecc_ce_syndrome", "CE"), ("ecc_ue_syndrome", "UE")):
            syndrome = part(name, k, 64)
            assert await bench.read(HDR.value(f"VT_ECC_{reg}_SYND_LO({k})")) == syndrome & 0xFFFFFFFF
            assert await bench.read(HDR.value(f"VT_ECC_{reg}_SYND_HI({k})")) == syndrome >> 32
        assert await bench.read(HDR.value(f"VT_SCRUB_ADDR({k})")) == part("scrub_addr", k, 32)
        assert await bench.read(HDR.value(f"VT_SCRUB_PASS({k})")) == part("scrub_passes", k, 32)
    for n in range(ports):
        assert await bench.read(HDR.value(f"VT_QOS_ACT_COUNT({n})")) == part("qos_act_count", n, 32)
        assert await bench.read(HDR.value(f"VT_QOS_ABO_COST({n})")) == part("qos_abo_cost", n, 32)
        assert await bench.read(HDR.value(f"VT_THROTTLE_RATE({n})")) == part("throttle_rate", n, 16)
    for name, reg in (("abo_max_rank", HDR.VT_ABO_MAX_RANK), ("abo_max_bank", HDR.VT_ABO_MAX_BANK)):
        want = 0
        for k in range(subch):
            for r in range(ranks):
                want |= part(name, k * ranks + r, 8) << (8 * (2 * k + r))
        assert await bench.read(reg) == want
    want = 0
    for k in range(subch):
        want |= part("abo_count", k, 16) << (16 * k)
    assert await bench.read(HDR.VT_ABO_COUNT) == want


@cocotb.test()
async def actgov_select(dut):
    """A read of ACTGOV_COUNT right after ACTGOV_SEL sees the governor's answer for the new select."""
    bench = Bench(dut, seed=5)
    await bench.start()
    for sel in [0x3FF, 0x155, 0x2AA, 1, 0] + [bench.rng.getrandbits(10) for _ in range(10)]:
        await bench.write(HDR.VT_ACTGOV_SEL, sel)
        assert await bench.read(HDR.VT_ACTGOV_COUNT) == Bench.governor_answer(sel)
        assert await bench.read(HDR.VT_ACTGOV_SEL) == sel


@cocotb.test()
async def interrupts(dut):
    """Event inputs set INT_STATUS bits, W1C clears them, irq follows INT_STATUS & INT_ENABLE."""
    bench = Bench(dut, seed=6)
    await bench.start()
    for k in range(CFG["subch"]):
        for name, bit in (("ecc_ce_irq", INT_ECC_CE), ("ecc_ue_irq", INT_ECC_UE),
                          ("abo_event", INT_ABO), ("alert_stuck_event", INT_ALERT_STUCK)):
            await bench.pulse(name, 1 << k)
            await bench.clk_cycles(3)
            assert await bench.read(HDR.VT_INT_STATUS) == bit
            assert int(dut.irq.value) == 0
            await bench.write(HDR.VT_INT_ENABLE, bit)
            await bench.clk_cycles(3)
            assert int(dut.irq.value) == 1
            await bench.write(HDR.VT_INT_STATUS, 0x3F & ~bit)
            await bench.write(HDR.VT_INT_STATUS, bit, strb=0xE)
            assert await bench.read(HDR.VT_INT_STATUS) == bit
            await bench.write(HDR.VT_INT_STATUS, bit)
            assert await bench.read(HDR.VT_INT_STATUS) == 0
            await bench.clk_cycles(3)
            assert int(dut.irq.value) == 0
            await bench.write(HDR.VT_INT_ENABLE, 0)


async def load_table(bench, base, entries):
    for n, (word0, wait) in enumerate(entries):
        await bench.write(base + 8 * n, word0)
        await bench.write(base + 8 * n + 4, wait)


def expected_commands(entries):
    """Per command entry: its set of (subch, cmd, rank, ma, op) and the wait after it."""
    plan = []
    pending_wait = 0
    for word0, wait in entries:
        cmd = word0 & 3
        if cmd == TBL_END:
            break
        if cmd == TBL_WAIT:
            pending_wait += wait
            if plan:
                plan[-1][2] += wait
            continue
        mask = (word0 >> 4) & 3
        ma, op = (word0 >> 8) & 0xFF, (word0 >> 16) & 0xFF
        targets = set()
        for k in range(CFG["subch"]):
            for r in range(CFG["ranks"]):
                if mask >> r & 1:
                    targets.add((k, "MRW" if cmd == TBL_MRW else "MRR", r, ma, op if cmd == TBL_MRW else 0))
        if targets:
            plan.append([targets, pending_wait, wait])
        elif plan:
            plan[-1][2] += wait
        pending_wait = 0
    return plan


def check_sequence(bench, plan, issued, slack):
    """Commands come entry by entry, each entry's set complete, with at least its wait before the next."""
    position = 0
    last_time = None
    last_wait = 0
    for targets, _, wait in plan:
        got = issued[position:position + len(targets)]
        assert {entry[1:] for entry in got} == targets, f"commands {got}, expected {targets}"
        if last_time is not None:
            gap = got[0][0] - last_time
            assert last_wait < gap <= last_wait + slack, f"gap {gap} cycles, wait {last_wait}"
        last_time = got[-1][0]
        last_wait = wait
        position += len(targets)
    assert position == len(issued), f"extra commands {issued[position:]}"


INIT_TABLE = [
    (table_word0(TBL_MRW, 0b11, 0x0D, 0x5A), 20),
    (table_word0(TBL_WAIT), 30),
    (table_word0(TBL_MRR, 0b01, 0x2E), 5),
    (table_word0(TBL_MRW, 0b10, 0x10, 0x33), 0),
    (table_word0(TBL_MRR, 0b11, 0x04), 3),
    (table_word0(TBL_MRW, 0b00, 0x44, 0x55), 7),
    (table_word0(TBL_END), 0),
    (table_word0(TBL_MRW, 0b11, 0x77, 0x77), 0),
]


@cocotb.test()
async def init_sequence(dut):
    """The init table runs in order with its waits and rank masks, and dram_reset_n is released."""
    bench = Bench(dut, seed=7)
    await bench.start()
    await load_table(bench, HDR.value("VT_INIT_TABLE(0)"), INIT_TABLE)
    await bench.write(HDR.VT_INT_ENABLE, INT_INIT_DONE)
    # START without PHY_READY does nothing
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_START)
    await bench.clk_cycles(20)
    assert int(dut.dram_reset_n.value) == 0
    assert await bench.read(HDR.VT_INIT_CTRL) == 0
    assert await bench.read(HDR.VT_STATUS) == 0
    assert not bench.issued
    dut.phy_ready.value = 1
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_START)
    status = await bench.read(HDR.VT_STATUS)
    assert status & HDR.VT_STATUS_DRAM_RESET_N and status & HDR.VT_STATUS_PHY_READY
    assert int(dut.dram_reset_n.value) == 1
    for _ in range(200):
        status = await bench.read(HDR.VT_STATUS)
        if status & HDR.VT_STATUS_INIT_DONE:
            break
        assert status & HDR.VT_STATUS_INIT_BUSY
        if not await bench.read(HDR.VT_INIT_CTRL) & HDR.VT_INIT_CTRL_START:
            status = await bench.read(HDR.VT_STATUS)
            assert status & HDR.VT_STATUS_INIT_DONE, "START reads 0 before INIT_DONE"
            break
    assert status & HDR.VT_STATUS_INIT_DONE and not status & HDR.VT_STATUS_INIT_BUSY
    assert await bench.read(HDR.VT_INIT_CTRL) == 0
    assert await bench.read(HDR.VT_INT_STATUS) == INT_INIT_DONE
    assert int(dut.irq.value) == 1
    assert not bench.claim_errors, f"requests without a closed, claimed rank: {bench.claim_errors[:4]}"
    assert int(dut.tbl_block_act.value) == 0 and int(dut.tbl_close.value) == 0
    plan = expected_commands(INIT_TABLE)
    check_sequence(bench, plan, bench.issued, slack=30)
    # MRR_DATA holds the latest MRR
    (cycle, k, _, rank, _, _), data = bench.mrr_returned[-1]
    entry = 4
    want = 1 << 31 | k << 14 | rank << 13 | entry << 8 | data
    assert await bench.read(HDR.VT_MRR_DATA) == want
    assert int(dut.dram_reset_n.value) == 1


@cocotb.test()
async def zq_periodic(dut):
    """With ZQ_EN the ZQ table runs every ZQ_INTERVAL cycles after init, its ranks claimed."""
    bench = Bench(dut, seed=8)
    await bench.start()
    interval = 300
    zq = [(table_word0(TBL_MRW, 0b11, 0x05, 0x01), 10), (table_word0(TBL_MRR, 0b01, 0x06), 2),
          (table_word0(TBL_END), 0)]
    await load_table(bench, HDR.value("VT_INIT_TABLE(0)"), [(table_word0(TBL_END), 0)])
    await load_table(bench, HDR.value("VT_ZQ_TABLE(0)"), zq)
    await bench.write(HDR.VT_ZQ_INTERVAL, interval)
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_ZQ_EN)
    await bench.clk_cycles(interval * 2)
    assert not bench.issued, "ZQ ran before init"
    dut.phy_ready.value = 1
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_START | HDR.VT_INIT_CTRL_ZQ_EN)
    await bench.clk_cycles(interval * 4 + 50)
    plan = expected_commands(zq)
    per_run = sum(len(t) for t, _, _ in plan)
    runs = len(bench.issued) // per_run
    assert runs >= 3, f"{runs} ZQ runs"
    starts = []
    for run in range(runs):
        check_sequence(bench, plan, bench.issued[run * per_run:(run + 1) * per_run], slack=30)
        starts.append(bench.issued[run * per_run][0])
    for a, b in zip(starts, starts[1:]):
        assert interval - bench.sched_delay_max <= b - a <= interval + 40, f"ZQ runs {b - a} cycles apart"
    assert not bench.claim_errors
    (_, k, _, rank, _, _), data = bench.mrr_returned[-1]
    value = await bench.read(HDR.VT_MRR_DATA)
    assert value in (1 << 31 | 1 << 15 | k << 14 | rank << 13 | 1 << 8 | data,
                     1 << 31 | 1 << 15 | 1 << 8 | (value & 0xFF))


@cocotb.test()
async def timing_commit(dut):
    """A commit applies the shadow set within the specification's bound while banks close."""
    bench = Bench(dut, seed=9)
    await bench.start()
    live = [reset for _, reset in TIMING]
    for trial in range(4):
        bench.closed = [[0] * CFG["ranks"] for _ in range(CFG["subch"])]
        t_ras, t_wrp, t_rp, t_rfc = live[2], live[5], live[1], live[17]
        bench.close_delay = [0, (t_ras + t_wrp) // PHASES, 5, 12][trial]
        await bench.clk_cycles(5)
        shadow = list(live)
        for index in bench.rng.sample(range(len(TIMING)), 8):
            name = TIMING[index][0]
            width = 16 if name in ("T_REFI", "T_REFISB") else 12
            shadow[index] = bench.rng.randint(1, (1 << width) - 1)
            if name in ("T_RP", "T_RFC", "T_RAS", "T_WRP"):
                shadow[index] = bench.rng.randint(8, 600)
            await bench.write(HDR.value("VT_" + name), shadow[index])
        assert timing_fields(int(dut.cfg_timing.value)) == live
        for index, (name, _) in enumerate(TIMING):
            assert await bench.read(HDR.value("VT_" + name)) == shadow[index]
        bench.timing_changes.clear()
        await FallingEdge(dut.pclk)
        start = get_sim_time("ns")
        await bench.write(HDR.VT_TIMING_COMMIT, HDR.VT_TIMING_COMMIT_COMMIT)
        bound_ns = ((t_ras + t_wrp + t_rp + t_rfc) / PHASES + 64) * CLK_NS
        while not bench.timing_changes and get_sim_time("ns") - start < 2 * bound_ns:
            assert int(dut.tbl_block_act.value) != 0 or get_sim_time("ns") - start < 20 * PCLK_NS
            await RisingEdge(dut.clk)
        assert bench.timing_changes, "commit never applied"
        applied_at, value = bench.timing_changes[0]
        assert applied_at - start <= bound_ns, f"commit took {applied_at - start} ns, bound {bound_ns} ns"
        assert timing_fields(value) == shadow
        assert all(all(row) for row in bench.closed), "applied before every rank closed"
        await bench.clk_cycles(2)
        assert int(dut.tbl_block_act.value) == 0
        assert await bench.read(HDR.VT_TIMING_COMMIT) == 0
        assert await bench.read(HDR.VT_STATUS) & HDR.VT_STATUS_COMMIT_BUSY == 0
        assert await bench.read(HDR.VT_INT_STATUS) & INT_COMMIT_DONE
        await bench.write(HDR.VT_INT_STATUS, INT_COMMIT_DONE)
        live = shadow
    bench.close_delay = None


async def start_commit(bench, dut, name, new):
    """Write one timing field and commit it, returning once the commit claims the ranks."""
    await bench.write(HDR.value("VT_" + name), new)
    bench.timing_changes.clear()
    bench.injected.clear()
    await bench.write(HDR.VT_TIMING_COMMIT, HDR.VT_TIMING_COMMIT_COMMIT)
    while int(dut.tbl_block_act.value) == 0:
        await RisingEdge(dut.clk)


async def check_held_by_command(bench, dut, trial, live, name, new):
    """The injected command holds the new set back for the larger of the old and new value of name."""
    for _ in range(4000):
        if bench.timing_changes:
            break
        await RisingEdge(dut.clk)
    assert bench.timing_changes, f"trial {trial}: commit never applied"
    issued_at = bench.injected[0][0]
    need = max(live[name], new)
    applied_at = bench.timing_changes[0][0]
    assert applied_at - issued_at >= need / PHASES * CLK_NS, \
        f"trial {trial}: applied {applied_at - issued_at} ns after the command, {name} is {need} tCK"
    assert timing_fields(bench.timing_changes[0][1])[[n for n, _ in TIMING].index(name)] == new
    await bench.clk_cycles(2)
    assert await bench.read(HDR.VT_TIMING_COMMIT) == 0
    live[name] = new


@cocotb.test()
async def commit_waits_for_rank_commands(dut):
    """A REFab or RFMab that starts during the settle wait delays the new set until it has run
    out under the larger of the old and new value."""
    bench = Bench(dut, seed=14)
    await bench.start()
    live = {name: reset for name, reset in TIMING}
    for trial, (cmd, name, late) in enumerate(((ROW_REFAB, "T_RFC", 60), (ROW_RFMAB, "T_RFM", 40),
                                               (ROW_REFAB, "T_RFC", 5))):
        new = live[name] + 48 if trial != 1 else live[name] - 200
        await start_commit(bench, dut, name, new)
        await bench.clk_cycles(late)
        assert not bench.timing_changes, f"trial {trial}: applied {late} cycles into the commit"
        bench.inject.append((trial % CFG["subch"], cmd, CFG["ranks"] - 1))
        await check_held_by_command(bench, dut, trial, live, name, new)


@cocotb.test()
async def commit_waits_for_power_commands(dut):
    """A REFsb, PDE, PDX, SRE or SRX issued as the commit claims the ranks holds the new set back
    for its own time under the larger of the old and new value."""
    bench = Bench(dut, seed=16)
    await bench.start()
    live = {name: reset for name, reset in TIMING}
    trials = ((ROW_REFSB, "T_RFCSB"), (ROW_PDE, "T_PD"), (ROW_PDX, "T_XP"), (ROW_SRE, "T_CSR"),
              (ROW_SRX, "T_XS"))
    for trial, (cmd, name) in enumerate(trials):
        # Longer than T_RP + T_RFC, so the command and not the settle wait decides
        new = 1200 + 8 * trial
        await start_commit(bench, dut, name, new)
        bench.inject.append((trial % CFG["subch"], cmd, trial % CFG["ranks"]))
        await check_held_by_command(bench, dut, trial, live, name, new)


@cocotb.test()
async def commit_holds_table_requests(dut):
    """A ZQ run that falls due during a commit issues nothing until the set is applied."""
    bench = Bench(dut, seed=15)
    await bench.start()
    await load_table(bench, HDR.value("VT_INIT_TABLE(0)"), [(table_word0(TBL_END), 0)])
    await load_table(bench, HDR.value("VT_ZQ_TABLE(0)"),
                     [(table_word0(TBL_MRW, 0b11, 0x05, 0x01), 4), (table_word0(TBL_END), 0)])
    await bench.write(HDR.VT_ZQ_INTERVAL, 200)
    # A long live T_RFC keeps the commit open for several ZQ intervals
    await bench.write(HDR.VT_T_RFC, 4000)
    await bench.write(HDR.VT_TIMING_COMMIT, HDR.VT_TIMING_COMMIT_COMMIT)
    while await bench.read(HDR.VT_TIMING_COMMIT):
        pass
    dut.phy_ready.value = 1
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_START | HDR.VT_INIT_CTRL_ZQ_EN)
    while not int(dut.init_done.value):
        await RisingEdge(dut.clk)
    await bench.write(HDR.VT_T_RCD, 60)
    bench.timing_changes.clear()
    await bench.write(HDR.VT_TIMING_COMMIT, HDR.VT_TIMING_COMMIT_COMMIT)
    while int(dut.u_init.commit_busy.value) == 0:
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    start = len(bench.issued)
    while not bench.timing_changes:
        assert int(dut.tbl_valid.value) == 0, "table request during a commit"
        await RisingEdge(dut.clk)
        assert bench.cycle < 100000
    assert len(bench.issued) == start, bench.issued[start:]
    assert not bench.claim_errors
    await bench.clk_cycles(400)
    assert len(bench.issued) > start, "ZQ run lost after the commit"


@cocotb.test()
async def commit_busy_reads(dut):
    """TIMING_COMMIT and STATUS.COMMIT_BUSY read 1 while banks stay open, and ACTs stay blocked."""
    bench = Bench(dut, seed=10)
    await bench.start()
    bench.closed = [[0] * CFG["ranks"] for _ in range(CFG["subch"])]
    bench.drive_closed()
    await bench.write(HDR.VT_T_RCD, 40)
    await bench.write(HDR.VT_TIMING_COMMIT, 1)
    for _ in range(5):
        assert await bench.read(HDR.VT_TIMING_COMMIT) == 1
        assert await bench.read(HDR.VT_STATUS) & HDR.VT_STATUS_COMMIT_BUSY
    all_ranks = (1 << CFG["ranks"]) - 1
    for k in range(CFG["subch"]):
        assert bench.field(dut.tbl_block_act, k, CFG["ranks"]) == all_ranks
        assert bench.field(dut.tbl_close, k, CFG["ranks"]) == all_ranks
    assert timing_fields(int(dut.cfg_timing.value))[0] == 52
    bench.closed = [[1] * CFG["ranks"] for _ in range(CFG["subch"])]
    bench.drive_closed()
    for _ in range(50):
        if await bench.read(HDR.VT_TIMING_COMMIT) == 0:
            break
    assert timing_fields(int(dut.cfg_timing.value))[0] == 40


async def manual_write_start(bench, addr, data):
    """Setup and access phase of a write without waiting for PREADY."""
    dut = bench.dut
    await FallingEdge(dut.pclk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.paddr.value = addr
    dut.pwrite.value = 1
    dut.pwdata.value = data
    dut.pstrb.value = 0xF
    await FallingEdge(dut.pclk)
    dut.penable.value = 1


def apb_idle(dut):
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0


@cocotb.test()
async def pclk_reset_mid_access(dut):
    """A pclk reset drops the access in flight; the write lands whole or not at all, and later accesses are clean."""
    for pclk_ns in (PCLK_NS, 1.7):
        bench = Bench(dut, pclk_ns=pclk_ns, seed=11)
        await bench.start()
        reg = HDR.value("VT_QOS_BYTE_BURST(1)")
        current = 4096
        for trial in range(24):
            new = bench.rng.getrandbits(16)
            await manual_write_start(bench, reg, new)
            completed = False
            for _ in range(trial % 12):
                await FallingEdge(dut.pclk)
                if int(dut.pready.value):
                    completed = True
                    break
            if completed:
                await FallingEdge(dut.pclk)
                apb_idle(dut)
                current = new
                continue
            await RisingEdge(dut.pclk)
            dut.presetn.value = 0
            apb_idle(dut)
            # PREADY in the cycle the reset is applied means the access completed first
            await FallingEdge(dut.pclk)
            if int(dut.pready.value):
                current = new
            for _ in range(3 + trial % 3):
                await FallingEdge(dut.pclk)
                assert int(dut.pready.value) == 0 and int(dut.pslverr.value) == 0
            await RisingEdge(dut.pclk)
            dut.presetn.value = 1
            assert await bench.read(HDR.VT_ID) == 0x56540100
            value = await bench.read(reg)
            assert value in (current, new), f"trial {trial}: {value:#x} is neither {current:#x} nor {new:#x}"
            current = value
            other = bench.rng.getrandbits(12)
            await bench.write(HDR.VT_T_RTP, other)
            assert await bench.read(HDR.VT_T_RTP) == other
            assert await bench.read(reg) == current
        # Let the clocks of this round stop before the next one starts
        await Timer(1, unit="ns")


@cocotb.test()
async def clk_reset_mid_access(dut):
    """During a clk-domain reset an access is held with PREADY low and completes on the reset values."""
    bench = Bench(dut, seed=12)
    await bench.start()
    reg = HDR.VT_CAPACITY
    # An access that starts during the reset
    await bench.write(HDR.VT_CTRL, 0x1FF)
    await FallingEdge(dut.pclk)
    await FallingEdge(dut.pclk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    read_task = cocotb.start_soon(bench.read(HDR.VT_CTRL))
    for _ in range(40):
        await RisingEdge(dut.clk)
        assert int(dut.pready.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    assert await read_task == 0x00010002
    # A reset in the middle of a write: the write completes after the reset or before it
    for trial in range(20):
        new = 1 + bench.rng.getrandbits(19)
        await manual_write_start(bench, reg, new)
        delay = trial % 10
        done_before = False
        for _ in range(delay):
            await RisingEdge(dut.clk)
            if int(dut.pready.value):
                done_before = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(6):
            await RisingEdge(dut.clk)
            done_before |= bool(int(dut.pready.value))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        done_after = False
        if not done_before:
            for _ in range(200):
                await FallingEdge(dut.pclk)
                if int(dut.pready.value):
                    done_after = True
                    break
            assert done_after, "access hung after the clk reset"
        await RisingEdge(dut.pclk)
        apb_idle(dut)
        value = await bench.read(reg)
        if done_after:
            assert value == new, f"trial {trial}: write finished after reset but reads {value:#x}"
        else:
            assert value in (new, CFG["capacity"]), f"trial {trial}: {value:#x}"
        assert await bench.read(HDR.VT_ID) == 0x56540100


@cocotb.test()
async def first_cycle_after_reset(dut):
    """An access in the first pclk cycle after either reset completes normally."""
    bench = Bench(dut, seed=13)
    await bench.start()
    await bench.write(HDR.VT_SR_IDLE, 77)
    # pclk reset alone
    await FallingEdge(dut.pclk)
    dut.presetn.value = 0
    for _ in range(4):
        await FallingEdge(dut.pclk)
    dut.presetn.value = 1
    assert await bench.read(HDR.VT_SR_IDLE) == 77
    # clk reset alone, access in the first cycles after it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert int(dut.cfg_traffic_en.value) == 0
    assert await bench.read(HDR.VT_SR_IDLE) == 8192
    await bench.write(HDR.VT_SR_IDLE, 99)
    assert await bench.read(HDR.VT_SR_IDLE) == 99


@cocotb.test()
async def init_ctrl_byte_strobes(dut):
    """INIT_CTRL.ZQ_EN changes only with the strobe of its byte; START stays idle throughout."""
    bench = Bench(dut, seed=14)
    await bench.start()
    zq_en = HDR.VT_INIT_CTRL_ZQ_EN
    byte = zq_en.bit_length() // 8
    others = 0xF & ~(1 << byte)

    await bench.write(HDR.VT_INIT_CTRL, zq_en, strb=others)
    assert await bench.read(HDR.VT_INIT_CTRL) == 0
    await bench.write(HDR.VT_INIT_CTRL, zq_en, strb=1 << byte)
    assert await bench.read(HDR.VT_INIT_CTRL) == zq_en
    await bench.write(HDR.VT_INIT_CTRL, 0, strb=others)
    assert await bench.read(HDR.VT_INIT_CTRL) == zq_en
    await bench.write(HDR.VT_INIT_CTRL, 0, strb=1 << byte)
    assert await bench.read(HDR.VT_INIT_CTRL) == 0
    assert not bench.issued


@cocotb.test()
async def init_table_without_end(dut):
    """A table with no end entry runs through its last entry, waits included, and then finishes."""
    bench = Bench(dut, seed=15)
    await bench.start()
    entries = HDR.VT_INIT_TABLE_ENTRIES
    table = []
    for n in range(entries):
        if n % 4 == 1 and n != entries - 1:
            table.append((table_word0(TBL_WAIT), 2 + n % 3))
        else:
            table.append((table_word0(TBL_MRW, 0b01 + n % 3, 0x20 + n, n), 4 + n % 5))
    await load_table(bench, HDR.value("VT_INIT_TABLE(0)"), table)
    dut.phy_ready.value = 1
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_START)
    for _ in range(300):
        status = await bench.read(HDR.VT_STATUS)
        if status & HDR.VT_STATUS_INIT_DONE:
            break
    assert status & HDR.VT_STATUS_INIT_DONE and not status & HDR.VT_STATUS_INIT_BUSY
    assert not bench.claim_errors
    check_sequence(bench, expected_commands(table), bench.issued, slack=30)


@cocotb.test()
async def zq_wakes_resting_ranks_first(dut):
    """A ZQ run claims the ranks of its mask that rest in power-down or self-refresh, which wakes
    them, claims a busy rank only once none of them rests, and sends no command to a resting rank."""
    bench = Bench(dut, seed=9)
    await bench.start()
    subch, ranks = CFG["subch"], CFG["ranks"]
    interval = 400
    wake_cycles = 40
    targets = [(k, r) for k in range(subch) for r in range(ranks)]
    busy = {(0, 0)} if len(targets) > 1 else set()
    resting = {t: ("sr" if n % 2 else "pd") for n, t in enumerate(targets) if t not in busy}
    asleep = set(resting)
    changed = {}
    errors = []

    def drive_resting():
        pd = sr = 0
        for k, r in asleep:
            if resting[(k, r)] == "pd":
                pd |= 1 << (k * ranks + r)
            else:
                sr |= 1 << (k * ranks + r)
        dut.pd_state.value = pd
        dut.sr_state.value = sr

    async def resting_ranks():
        """A claimed rank wakes after wake_cycles, and rests again 10 cycles after its claim ends."""
        while True:
            await FallingEdge(dut.clk)
            block = int(dut.tbl_block_act.value)
            for t in targets:
                claimed = (block >> (t[0] * ranks + t[1])) & 1
                if t in busy and claimed and asleep:
                    errors.append((bench.cycle, "busy rank claimed", sorted(asleep)))
                if t not in resting:
                    continue
                if changed.get(t, (None, None))[0] != claimed:
                    changed[t] = (claimed, bench.cycle)
                since = bench.cycle - changed[t][1]
                if claimed and t in asleep and since >= wake_cycles:
                    asleep.discard(t)
                elif not claimed and t not in asleep and since >= 10:
                    asleep.add(t)
            for k in range(subch):
                if bench.bit(dut.tbl_valid, k) and (k, bench.bit(dut.tbl_rank, k)) in asleep:
                    errors.append((bench.cycle, "request to a resting rank", k))
            drive_resting()

    drive_resting()
    cocotb.start_soon(resting_ranks())
    zq = [(table_word0(TBL_MRW, 0b11, 0x0B, 0x01), 0), (table_word0(TBL_END), 0)]
    await load_table(bench, HDR.value("VT_INIT_TABLE(0)"), [(table_word0(TBL_END), 0)])
    await load_table(bench, HDR.value("VT_ZQ_TABLE(0)"), zq)
    await bench.write(HDR.VT_ZQ_INTERVAL, interval)
    dut.phy_ready.value = 1
    await bench.write(HDR.VT_INIT_CTRL, HDR.VT_INIT_CTRL_START | HDR.VT_INIT_CTRL_ZQ_EN)
    await bench.clk_cycles(interval * 2 + 150)
    assert not errors, errors[:4]
    assert not bench.claim_errors, bench.claim_errors[:4]
    runs = len(bench.issued) // len(targets)
    assert runs >= 2, f"{len(bench.issued)} MRWs in two ZQ intervals: {bench.issued}"
    for run in range(runs):
        got = bench.issued[run * len(targets):(run + 1) * len(targets)]
        assert {(k, r) for _, k, _, r, _, _ in got} == set(targets), got
