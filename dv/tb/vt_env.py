"""cocotb environment of vt_dmc_large and vt_dmc_small."""

import functools
import gc
import logging
import random
from asyncio import CancelledError

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster, AxiResp

from .vt_cover import Coverage
from .vt_ddr5 import TIMING_NAMES, TIMING_RESET, Ddr5Subchannel, decode_address, read_register_header
from .vt_phy import PhyModel

BUILDS = {
    "large": {"ports": 8, "subchannels": 2, "ranks": 2},
    "small": {"ports": 2, "subchannels": 1, "ranks": 1},
}
CLK_PERIOD_NS = 2.5
PCLK_PERIOD_NS = 7.3
WIDE_TIMINGS = ("T_REFI", "T_REFISB")
RFM_COUNTS = (1, 2, 4, 4)
PORT_REGION = 1 << 24
GC_YOUNG_THRESHOLD = 50000


class ApbAccessDropped(Exception):
    """A register access was in flight when the pclk domain was reset."""


def build_of(dut):
    """Build name ("large" or "small") of a top-level handle."""
    return "large" if "large" in dut._name else "small"


def only_on(build):
    """Mark a top-level case as meaningful on one build; test_top.py makes no item for the other."""

    def mark(function):
        @functools.wraps(function)
        async def case(dut, *args, **kwargs):
            assert build_of(dut) == build, f"{function.__name__} runs on the {build} build only"
            return await function(dut, *args, **kwargs)

        return case

    return mark


def read(handle):
    """int(handle.value) without building a LogicArray first; an X or Z bit raises all the same."""
    return int(handle._handle.get_signal_val_binstr(), 2)


def pause_pattern(seed, probability):
    """Endless random pause flags for a cocotbext-axi channel."""
    rng = random.Random(seed)
    while True:
        yield rng.random() < probability


class Slots:
    """Command-slot and data handles of one subchannel."""

    def __init__(self, dut, k):
        def signal(name):
            return getattr(dut, f"phy{k}_{name}")

        self.row_valid = signal("row_valid")
        self.row_cmd = signal("row_cmd")
        self.row_rank = signal("row_rank")
        self.row_bg = signal("row_bg")
        self.row_bank = signal("row_bank")
        self.row_addr = signal("row_addr")
        self.row_phase = signal("row_phase")
        self.col_valid = signal("col_valid")
        self.col_cmd = signal("col_cmd")
        self.col_rank = signal("col_rank")
        self.col_bg = signal("col_bg")
        self.col_bank = signal("col_bank")
        self.col_addr = signal("col_addr")
        self.col_phase = signal("col_phase")
        self.wr_valid = signal("wr_valid")
        self.wr_data = signal("wr_data")
        self.wr_ecc = signal("wr_ecc")
        self.rd_valid = signal("rd_valid")
        self.rd_data = signal("rd_data")
        self.rd_ecc = signal("rd_ecc")
        self.alert_n = signal("alert_n")

        self._row_fields = [handle._handle.get_signal_val_binstr for handle in (
            self.row_cmd, self.row_rank, self.row_bg, self.row_bank, self.row_addr, self.row_phase)]
        self._column_fields = [handle._handle.get_signal_val_binstr for handle in (
            self.col_cmd, self.col_rank, self.col_bg, self.col_bank, self.col_addr, self.col_phase)]

    def row(self):
        code, rank, bg, bank, addr, phase = self._row_fields
        return int(code(), 2), int(rank(), 2), int(bg(), 2), int(bank(), 2), int(addr(), 2), int(phase(), 2)

    def column(self):
        code, rank, bg, bank, addr, phase = self._column_fields
        return int(code(), 2), int(rank(), 2), int(bg(), 2), int(bank(), 2), int(addr(), 2), int(phase(), 2)


class DmcEnv:
    """Clocks, resets, AXI and APB masters, and a device and PHY model per subchannel."""

    def __init__(self, dut, build=None):
        self.dut = dut
        self.build = build or build_of(dut)
        shape = BUILDS[self.build]
        self.port_count = shape["ports"]
        self.subchannel_count = shape["subchannels"]
        self.rank_count = shape["ranks"]
        self.log = logging.getLogger("cocotb.env")
        self.regs = read_register_header()
        self.cycle = 0
        self.rng = random.Random(1)

        self.dev = [Ddr5Subchannel(k, self.rank_count) for k in range(self.subchannel_count)]
        self.phy = [PhyModel(device) for device in self.dev]
        self.slots = [Slots(dut, k) for k in range(self.subchannel_count)]
        self._reset_register_view()

        for name in [f"s{n}_axi" for n in range(self.port_count)]:
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.axi = []
        for n in range(self.port_count):
            master = AxiMaster(AxiBus.from_prefix(dut, f"s{n}_axi"), dut.clk, dut.rst_n, reset_active_level=False)
            self.axi.append(master)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, None), dut.pclk)
        self.apb.return_int = True
        self._apb_tasks = set()
        self._commit_task = None
        self._reported = [0] * self.subchannel_count * 2
        self.cover = Coverage(self)

    def _reset_register_view(self):
        """Models and register copies back to the register reset values."""
        regs = self.regs
        self.ctrl = regs["CTRL_RESET"]
        self.hash_en = bool(self.ctrl & regs["CTRL_HASH_EN"])
        self.timing_shadow = dict(TIMING_RESET)
        for device, phy in zip(self.dev, self.phy):
            device.set_timing(TIMING_RESET)
            device.end_transition()
            device.postpone = regs["REF_CFG_RESET"] & 0xF
            device.pullin = (regs["REF_CFG_RESET"] >> 4) & 0xF
            phy.configure(regs["PHY_CFG_RESET"])
        self._note_ctrl(self.ctrl)

    # Registers

    def offset(self, reg):
        """Offset of a register given by offset, name ("CTRL") or call ("QOS_QUANTUM(3)")."""
        if isinstance(reg, int):
            return reg
        name = reg[3:] if reg.startswith("VT_") else reg
        if "(" in name:
            function, argument = name.rstrip(")").split("(")
            return self.regs[function](int(argument, 0))
        return self.regs[name]

    async def _apb_call(self, coroutine, what):
        task = cocotb.start_soon(coroutine)
        self._apb_tasks.add(task)
        try:
            return await task
        except CancelledError as error:
            raise ApbAccessDropped(f"{what} dropped by a pclk reset") from error
        finally:
            self._apb_tasks.discard(task)

    async def reg_read(self, reg):
        offset = self.offset(reg)
        return await self._apb_call(self.apb.read(offset), f"read of 0x{offset:04x}")

    async def reg_write(self, reg, value):
        offset = self.offset(reg)
        value &= 0xFFFFFFFF
        if offset == self.regs["TIMING_COMMIT"] and value & self.regs["TIMING_COMMIT_COMMIT"]:
            for device in self.dev:
                device.set_timing(self.timing_shadow, transition=True)
        await self._apb_call(self.apb.write(offset, value), f"write of 0x{offset:04x}")
        self._note_write(offset, value)

    def _note_write(self, offset, value):
        regs = self.regs
        if offset == regs["CTRL"]:
            self.cover.ctrl_written(self.ctrl, value)
            self._note_ctrl(value)
        elif offset == regs["PHY_CFG"]:
            for phy in self.phy:
                phy.configure(value)
        elif offset == regs["REF_CFG"]:
            for device in self.dev:
                device.postpone = value & 0xF
                device.pullin = (value >> 4) & 0xF
        elif offset == regs["TIMING_COMMIT"] and value & regs["TIMING_COMMIT_COMMIT"]:
            self._commit_task = cocotb.start_soon(self._finish_commit())
        else:
            for name in TIMING_NAMES:
                if offset == regs[name]:
                    self.timing_shadow[name] = value & (0xFFFF if name in WIDE_TIMINGS else 0xFFF)

    def _note_ctrl(self, value):
        regs = self.regs
        self.ctrl = value
        self.hash_en = bool(value & regs["CTRL_HASH_EN"])
        for device in self.dev:
            device.set_refsb_mode(bool(value & regs["CTRL_REFSB_MODE"]), self.cycle)
            device.rfm_per_alert = RFM_COUNTS[(value & regs["CTRL_RFM_COUNT_MASK"]) >> regs["CTRL_RFM_COUNT_SHIFT"]]

    async def _finish_commit(self):
        await self.wait_reg("TIMING_COMMIT", self.regs["TIMING_COMMIT_COMMIT"], 0, cycles=4000)
        for device in self.dev:
            device.end_transition()

    async def commit_timing(self, values=None):
        """Write timing values (name -> tCK or cycles), commit them and wait until applied."""
        for name, value in (values or {}).items():
            await self.reg_write(name, value)
        await self.reg_write("TIMING_COMMIT", self.regs["TIMING_COMMIT_COMMIT"])
        await self._commit_task

    async def wait_reg(self, reg, mask, value, cycles):
        """Poll a register until (read & mask) == value; fail after `cycles` clk cycles."""
        start = self.cycle
        while True:
            read = await self.reg_read(reg)
            if read & mask == value:
                return read
            if self.cycle - start > cycles:
                raise AssertionError(
                    f"{reg} reads 0x{read:08x}, waited {cycles} cycles for bits 0x{mask:x} to be 0x{value:x}"
                )

    # Clocks, resets and the slot monitor

    async def start(self, seed=None):
        """Start both clocks, drive the PHY inputs and apply both resets."""
        dut = self.dut
        self.rng = random.Random(seed)

        # The collector's passes rescan the models and request records that
        # live for the whole run. We freeze what the set-up built and collect
        # the young generation less often, which changes only the moment
        # cyclic garbage is freed.
        gc.freeze()
        gc.set_threshold(GC_YOUNG_THRESHOLD, 10, 10)

        # Power-on reset edge: the reset synchronizers assert asynchronously,
        # so both domains are in reset before the first clock edge
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await Timer(1, unit="ns")
        dut.phy_ready.value = 0
        for slots in self.slots:
            slots.rd_valid.value = 0
            slots.rd_data.value = 0
            slots.rd_ecc.value = 0
            slots.alert_n.value = 1
        self._driven = [[0, 1] for _ in self.slots]

        Clock(dut.clk, CLK_PERIOD_NS, unit="ns").start()
        await Timer(self.rng.randrange(1, 7000), unit="ps")
        Clock(dut.pclk, PCLK_PERIOD_NS, unit="ns").start()

        await ClockCycles(dut.clk, 8)
        cocotb.start_soon(self._monitor())
        await ClockCycles(dut.pclk, 4)
        await ClockCycles(dut.clk, 4)
        dut.presetn.value = 1
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 8)
        dut.phy_ready.value = 1
        await ClockCycles(dut.clk, 4)

    async def _monitor(self):
        """Sample the slots at every falling clk edge and drive the PHY inputs for that cycle."""
        dut = self.dut
        falling = FallingEdge(dut.clk)
        reset_value = dut.dram_reset_n._handle.get_signal_val_binstr
        cover = self.cover
        channels = []
        for k, slots in enumerate(self.slots):
            valid = [handle._handle.get_signal_val_binstr for handle in (slots.row_valid, slots.col_valid, slots.wr_valid)]
            channels.append((k, self.dev[k], self.phy[k], slots, *valid))
        in_reset = False
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            reset_n = int(reset_value(), 2)
            if not reset_n and not in_reset:
                for device, phy in zip(self.dev, self.phy):
                    device.reset()
                    phy.reset()
                cover.reset_banks()
            in_reset = not reset_n

            for k, device, phy, slots, row_value, column_value, write_value in channels:
                row_valid = int(row_value(), 2)
                column_valid = int(column_value(), 2)
                wr_valid = int(write_value(), 2)
                if in_reset:
                    device.idle_in_reset(cycle, row_valid, column_valid)
                    phy.sample(cycle, [], wr_valid)
                else:
                    row = slots.row() if row_valid else None
                    column = slots.column() if column_valid else None
                    events = device.step(cycle, row, column)
                    if events or row is not None or column is not None:
                        cover.slots(k, cycle, row, column, events)
                    if wr_valid:
                        phy.sample(cycle, events, 1, read(slots.wr_data), read(slots.wr_ecc))
                    else:
                        phy.sample(cycle, events, 0)
                self._drive(k, *phy.drive(cycle))
                if device.violations or phy.violations:
                    self._report(k)
            if cover.waiting:
                cover.poll_ready()

    def _drive(self, k, rd_valid, rd_data, rd_ecc, alert_n):
        slots = self.slots[k]
        driven = self._driven[k]
        if rd_valid:
            slots.rd_data.value = rd_data
            slots.rd_ecc.value = rd_ecc
        if driven[0] != rd_valid:
            slots.rd_valid.value = rd_valid
            driven[0] = rd_valid
        if driven[1] != alert_n:
            slots.alert_n.value = alert_n
            driven[1] = alert_n

    def _report(self, k):
        """Log each new violation as it happens; `check` fails the test on them."""
        for slot, found in ((2 * k, self.dev[k].violations), (2 * k + 1, self.phy[k].violations)):
            while self._reported[slot] < len(found):
                self.log.error("violation: %s", found[self._reported[slot]])
                self._reported[slot] += 1

    async def clk_reset(self, cycles=8):
        """Reset the clk domain alone; the AXI masters follow rst_n."""
        self.dut.rst_n.value = 0
        self.cover.drop_outstanding()
        await ClockCycles(self.dut.clk, max(cycles, 4))
        self.dut.rst_n.value = 1
        self._reset_register_view()
        await ClockCycles(self.dut.clk, 2)

    async def pclk_reset(self, cycles=4):
        """Reset the pclk domain alone; a register access in flight raises ApbAccessDropped."""
        self.dut.presetn.value = 0
        for task in list(self._apb_tasks):
            task.cancel()
        self.apb.clear()
        self.apb._restart()
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        await ClockCycles(self.dut.pclk, max(cycles, 4))
        self.dut.presetn.value = 1
        await ClockCycles(self.dut.pclk, 2)

    # Init sequence

    def init_table(self):
        """A short init table: a wait, MRWs with rank masks, an MRR and the end entry."""
        regs = self.regs
        all_ranks = (1 << self.rank_count) - 1
        last_rank = 1 << (self.rank_count - 1)
        entries = [
            (regs["TBL_CMD_WAIT"], 0, 0, 0, 32),
            (regs["TBL_CMD_MRW"], all_ranks, 0x0D, 0x5A, 4),
            (regs["TBL_CMD_MRW"], 1, 0x0E, 0x21, 4),
            (regs["TBL_CMD_MRW"], last_rank, 0x0F, 0x3C, 4),
            (regs["TBL_CMD_MRR"], 1, 0x0D, 0, 4),
            (regs["TBL_CMD_END"], 0, 0, 0, 0),
        ]
        return entries

    def expected_mode_registers(self, entries):
        """Mode registers each rank holds after the table's MRWs."""
        expected = [dict() for _ in range(self.rank_count)]
        for command, mask, ma, op, _ in entries:
            if command == self.regs["TBL_CMD_MRW"]:
                for rank in range(self.rank_count):
                    if mask >> rank & 1:
                        expected[rank][ma] = op
        return expected

    async def init(self, traffic=True, ctrl=None, timing=None):
        """Commit timing overrides, run the init table, check it and set CTRL.

        `ctrl` is None (the CTRL reset value), an int (the whole CTRL value) or a
        dict of CTRL field names and values laid over the reset value.
        TRAFFIC_EN is added when `traffic` is set.
        """
        regs = self.regs
        await self.wait_reg("STATUS", regs["STATUS_PHY_READY"], regs["STATUS_PHY_READY"], cycles=2000)
        if timing:
            await self.commit_timing(timing)

        entries = self.init_table()
        for index, (command, mask, ma, op, wait) in enumerate(entries):
            word = command | mask << regs["TBL_RANK_MASK_SHIFT"] | ma << regs["TBL_MA_SHIFT"] | op << regs["TBL_OP_SHIFT"]
            await self.reg_write(regs["INIT_TABLE"](index), word)
            await self.reg_write(regs["INIT_TABLE"](index) + 4, wait)
        await self.reg_write("INIT_CTRL", regs["INIT_CTRL_START"])
        await self.wait_reg("STATUS", regs["STATUS_INIT_DONE"], regs["STATUS_INIT_DONE"], cycles=20000)

        # The refresh timers start at INIT_DONE, which the poll sees a little
        # later, so the device's debt never runs ahead of the controller's
        for device in self.dev:
            device.start_refresh(self.cycle)

        expected = self.expected_mode_registers(entries)
        for device in self.dev:
            for rank in range(self.rank_count):
                seen = device.ranks[rank].mr
                assert seen == expected[rank], (
                    f"subchannel {device.index} rank {rank}: mode registers {seen}, init table wrote {expected[rank]}"
                )
        mrr = await self.reg_read("MRR_DATA")
        mrr_index = [entry[0] for entry in entries].index(regs["TBL_CMD_MRR"])
        assert mrr >> 31 & 1, f"MRR_DATA 0x{mrr:08x} not valid after init"
        assert mrr & 0xFF == expected[0][0x0D], f"MRR_DATA 0x{mrr:08x}, MR 0x0D holds 0x{expected[0][0x0D]:02x}"
        assert (mrr >> 8) & 0x1F == mrr_index, f"MRR_DATA 0x{mrr:08x} names entry {(mrr >> 8) & 0x1F}, not {mrr_index}"
        assert not (mrr >> 13) & 1 and not (mrr >> 15) & 1, f"MRR_DATA 0x{mrr:08x}: rank or table bit wrong"

        await self.reg_write("CTRL", self.ctrl_value(ctrl, traffic))

    def ctrl_value(self, ctrl=None, traffic=True):
        regs = self.regs
        if ctrl is None:
            value = regs["CTRL_RESET"]
        elif isinstance(ctrl, int):
            value = ctrl
        else:
            value = regs["CTRL_RESET"]
            for field, field_value in ctrl.items():
                shift_name = f"CTRL_{field}_SHIFT"
                if shift_name in regs:
                    mask = regs[f"CTRL_{field}_MASK"]
                    value = (value & ~mask) | ((field_value << regs[shift_name]) & mask)
                else:
                    bit = regs[f"CTRL_{field}"]
                    value = (value | bit) if field_value else (value & ~bit)
        if traffic:
            value |= regs["CTRL_TRAFFIC_EN"]
        return value

    # Traffic helpers

    def watchdog(self, cycles):
        """Fail the test as a hang unless it ends within `cycles` clk cycles."""

        async def guard():
            await ClockCycles(self.dut.clk, cycles)
            raise AssertionError(f"hang: the test did not finish within {cycles} clk cycles")

        return cocotb.start_soon(guard())

    def set_backpressure(self, r=0.0, b=0.0, seed=None):
        """Random R and B backpressure on every port; a probability of 0 removes it."""
        rng = random.Random(seed)
        for master in self.axi:
            r_seed = rng.getrandbits(32)
            b_seed = rng.getrandbits(32)
            for channel, probability, seed_bits in ((master.read_if.r_channel, r, r_seed),
                                                    (master.write_if.b_channel, b, b_seed)):
                channel.set_pause_generator(pause_pattern(seed_bits, probability) if probability else None)
                # Stopping the generator leaves the last pause state in place
                if not probability:
                    channel.pause = False

    async def traffic(self, port, operations, seed, base=None, span=1 << 20, narrow=True):
        """Random writes on one port, each read back and compared, in a region only it uses.

        Returns the number of bytes written.
        """
        rng = random.Random(seed)
        master = self.axi[port]
        base = port * PORT_REGION if base is None else base
        image = {}
        written = 0
        for _ in range(operations):
            if narrow and rng.random() < 0.4:
                size = rng.randrange(0, 5)
                length = rng.randrange(1, 3 * 64)
                address = base + rng.randrange(0, span - length)
            else:
                size = 5
                length = 64 * rng.randrange(1, 5)
                address = base + 64 * rng.randrange(0, span // 64 - 4)
            data = bytes(rng.getrandbits(8) for _ in range(length))
            response = await master.write(address, data, awid=rng.randrange(256), size=size)
            assert response.resp == AxiResp.OKAY, f"port {port}: write of 0x{address:x} got {response.resp}"
            for offset, byte in enumerate(data):
                image[address + offset] = byte
            written += length

            read_size = rng.randrange(0, 6) if narrow else 5
            response = await master.read(address, length, arid=rng.randrange(256), size=read_size)
            assert response.resp == AxiResp.OKAY, f"port {port}: read of 0x{address:x} got {response.resp}"
            expected = bytes(image.get(address + offset, 0) for offset in range(length))
            assert response.data == expected, (
                f"port {port}: read of {length} bytes at 0x{address:x} (size {read_size}) "
                f"returned {response.data.hex()}, expected {expected.hex()}"
            )
        return written

    def locate(self, address):
        """(subchannel, rank, bg, bank, row, col) of a byte address under the current CTRL.HASH_EN."""
        return decode_address(address, self.build, self.hash_en)

    async def wait_line(self, address, cycles=4000):
        """Wait until the device holds the line of `address` with its write data."""
        subchannel, *line = self.locate(address)
        for _ in range(cycles):
            stored = self.dev[subchannel].line(*line)
            if stored is not None and stored.data is not None:
                return stored
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"line 0x{address:x} not written to the device within {cycles} cycles")

    def inject_error(self, address, data_bits=(), check_bits=()):
        """Flip bits of the stored line holding `address`."""
        subchannel, *line = self.locate(address)
        self.dev[subchannel].inject_error(*line, data_bits=data_bits, check_bits=check_bits)

    def violations(self):
        found = []
        for device, phy in zip(self.dev, self.phy):
            found += device.violations + phy.violations
        return found

    def check(self):
        """Raise if a device or PHY model recorded a violation."""
        found = self.violations()
        if found:
            listed = "\n  ".join(repr(violation) for violation in found[:20])
            raise AssertionError(f"{len(found)} device/PHY violations, first ones:\n  {listed}")

    async def quiet(self, settle=64):
        """Wait until every AXI master is idle and no PHY transfer is outstanding."""
        for master in self.axi:
            await master.wait()
        while any(phy.busy() for phy in self.phy):
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, settle)

    async def finish(self, settle=200):
        await self.quiet(settle)
        self.check()
