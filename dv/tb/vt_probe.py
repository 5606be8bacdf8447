"""Probes on the AXI ports and the device models for latency and wait measurements."""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

from .vt_ddr5 import ROW_COMMANDS
from .vt_env import CLK_PERIOD_NS, read
from .vt_model import LINE_BYTES


def clock_cycle():
    """clk cycles since time zero; probes and device hooks share this time base."""
    return int(get_sim_time("ps") // int(CLK_PERIOD_NS * 1000))


class PortProbe:
    """Cycle of every AR, W-last, B and R-last handshake of one port.

    Handshakes are sampled at the falling edge, where both sides hold what the
    next rising edge takes.
    """

    NAMES = ("arvalid", "arready", "arid", "araddr", "awvalid", "awready", "awaddr",
             "wvalid", "wready", "wlast", "bvalid", "bready", "bid",
             "rvalid", "rready", "rid", "rlast")

    def __init__(self, dut, port):
        self.dut = dut
        prefix = f"s{port}_axi_"
        self.signals = {name: getattr(dut, prefix + name) for name in self.NAMES}
        self.cycle = clock_cycle()
        self.reads = defaultdict(deque)
        self.read_latencies = []
        self.read_log = []
        self.worst_read = (0, None)
        self.aw = deque()
        self.w_last = deque()
        self.b = []
        self.listeners = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        signal = self.signals
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle = clock_cycle()
            if read(signal["arvalid"]) and read(signal["arready"]):
                self.reads[read(signal["arid"])].append((self.cycle, read(signal["araddr"])))
                self._tell("ar", read(signal["araddr"]))
            if read(signal["awvalid"]) and read(signal["awready"]):
                self.aw.append(read(signal["awaddr"]))
            if read(signal["wvalid"]) and read(signal["wready"]) and read(signal["wlast"]):
                self.w_last.append(self.cycle)
                self._tell("w", None)
            if read(signal["bvalid"]) and read(signal["bready"]):
                self.b.append(self.cycle)
                self._tell("b", read(signal["bid"]))
            if read(signal["rvalid"]) and read(signal["rready"]) and read(signal["rlast"]):
                start, address = self.reads[read(signal["rid"])].popleft()
                latency = self.cycle - start
                self.read_latencies.append(latency)
                self.read_log.append((start, self.cycle, address))
                if latency > self.worst_read[0]:
                    self.worst_read = (latency, address)
                self._tell("r", address)

    def _tell(self, kind, value):
        for listener in self.listeners:
            listener(kind, self.cycle, value)

    def stop(self):
        self.task.cancel()


class ColumnWatch:
    """Calls `listener(kind, cycle, key)` for every RD and WR the device models execute.

    The key is (subchannel, rank, bg, bank, row, col), as `DmcEnv.locate` gives
    it for an address. The row is the bank's open row, which a RD or WR leaves
    open in its own cycle. With `rows` the listener also gets every row
    command, keyed (subchannel, rank, bg, bank, addr).
    """

    def __init__(self, env, listener, rows=False):
        self.listener = listener
        self.rows = rows
        self.steps = []
        for device in env.dev:
            self.steps.append((device, device.step))
            device.step = self._wrap(device, device.step)

    def _wrap(self, device, step):
        def watched(cycle, row=None, column=None):
            events = step(cycle, row, column)
            if self.rows and row is not None:
                name = ROW_COMMANDS.get(row[0])
                self.listener(name, clock_cycle(), (device.index,) + tuple(row[1:5]))
            for kind, command, _ in events:
                if kind in ("RD", "WR"):
                    open_row = device.ranks[command.rank].open_row[command.bank_id]
                    key = (device.index, command.rank, command.bg, command.bank, open_row, command.addr & 63)
                    self.listener(kind, clock_cycle(), key)
            return events

        return watched

    def stop(self):
        for device, step in self.steps:
            device.step = step


def line_key(env, address):
    """Device key of the line that holds `address`."""
    return env.locate(address - address % LINE_BYTES)
