"""Request latency of one AXI port, from AR or AW handshake to response, and histogram comparison."""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge

from .vt_env import read


class LatencyMonitor:
    """Watches the AR, R, AW and B handshakes of one port and records each request's latency in cycles.

    A read's latency runs from its AR handshake to its first and to its last R
    beat, a write's from its AW handshake to its B. Handshakes are sampled at
    the falling edge, where VALID and READY hold the values the next rising
    edge takes. Responses of one ID come in request order, so each response
    belongs to the oldest open request of its ID.
    """

    def __init__(self, dut, port, name=None):
        self.clk = dut.clk
        prefix = f"s{port}_axi"
        self.signals = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "arvalid", "arready", "arid", "rvalid", "rready", "rid", "rlast",
            "awvalid", "awready", "awid", "bvalid", "bready", "bid")}
        self.port = port
        self.name = name or f"port {port}"
        self.reads = defaultdict(deque)
        self.writes = defaultdict(deque)
        self.first_beat = []
        self.last_beat = []
        self.write_latencies = []
        self.cycle = 0
        self.recording = False
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._watch())
        return self

    def stop(self):
        if self._task is not None and not self._task.done():
            self._task.cancel()

    def outstanding(self):
        return sum(len(queue) for table in (self.reads, self.writes) for queue in table.values())

    async def _watch(self):
        signal = self.signals
        while True:
            await FallingEdge(self.clk)
            self.cycle += 1
            if read(signal["arvalid"]) and read(signal["arready"]):
                self.reads[read(signal["arid"])].append([self.cycle, self.recording, None])
            if read(signal["rvalid"]) and read(signal["rready"]):
                self._read_beat(read(signal["rid"]), read(signal["rlast"]))
            if read(signal["awvalid"]) and read(signal["awready"]):
                self.writes[read(signal["awid"])].append((self.cycle, self.recording))
            if read(signal["bvalid"]) and read(signal["bready"]):
                ident = read(signal["bid"])
                assert self.writes[ident], f"{self.name}: B of id {ident:#x} with no write open"
                start, recorded = self.writes[ident].popleft()
                if recorded:
                    self.write_latencies.append(self.cycle - start)

    def _read_beat(self, ident, last):
        assert self.reads[ident], f"{self.name}: R beat of id {ident:#x} with no read open"
        read = self.reads[ident][0]
        if read[2] is None:
            read[2] = self.cycle
        if not last:
            return
        start, recorded, first = self.reads[ident].popleft()
        if recorded:
            self.first_beat.append(first - start)
            self.last_beat.append(self.cycle - start)


class LatencyHistogram:
    """Latencies in bins of `bin_width` cycles, as shares of the total."""

    def __init__(self, latencies, bin_width):
        self.bin_width = bin_width
        self.count = len(latencies)
        self.bins = defaultdict(int)
        for latency in latencies:
            self.bins[latency // bin_width] += 1
        self.minimum = min(latencies, default=0)
        self.maximum = max(latencies, default=0)

    def share(self, index):
        return self.bins.get(index, 0) / self.count if self.count else 0.0


def compare(first, second):
    """Largest difference of one bin's share between two histograms, in percentage points, and its bin."""
    assert first.bin_width == second.bin_width
    indices = set(first.bins) | set(second.bins)
    worst = (0.0, None)
    for index in sorted(indices):
        difference = 100.0 * abs(first.share(index) - second.share(index))
        if difference > worst[0]:
            worst = (difference, index)
    return worst


def report(histograms, names):
    """Text table of several histograms side by side, one row per bin in use."""
    width = histograms[0].bin_width
    indices = sorted(set().union(*(histogram.bins for histogram in histograms)))
    column = max(14, *(len(name) + 2 for name in names))
    header = "cycles      " + "".join(f"{name:>{column}}" for name in names)
    rows = [header]
    for index in indices:
        label = f"{index * width}-{(index + 1) * width - 1}"
        cells = "".join(f"{100.0 * h.share(index):>{column - 1}.2f}%" for h in histograms)
        rows.append(f"{label:<12}{cells}")
    rows.append("count       " + "".join(f"{h.count:>{column}}" for h in histograms))
    return "\n".join(rows)
