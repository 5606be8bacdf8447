"""Read latency of one AXI port, from AR handshake to last R beat, and histogram comparison."""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge


class ReadLatencyMonitor:
    """Watches the AR and R handshakes of one port and records each read's latency in cycles.

    AR and R are sampled at the falling edge, where VALID and READY hold the
    values the next rising edge takes. Reads of one ID return in order, so
    each last beat closes the oldest open read of its ID.
    """

    def __init__(self, dut, port, name=None):
        self.clk = dut.clk
        prefix = f"s{port}_axi"
        self.arvalid = getattr(dut, f"{prefix}_arvalid")
        self.arready = getattr(dut, f"{prefix}_arready")
        self.arid = getattr(dut, f"{prefix}_arid")
        self.rvalid = getattr(dut, f"{prefix}_rvalid")
        self.rready = getattr(dut, f"{prefix}_rready")
        self.rid = getattr(dut, f"{prefix}_rid")
        self.rlast = getattr(dut, f"{prefix}_rlast")
        self.port = port
        self.name = name or f"port {port}"
        self.open = defaultdict(deque)
        self.latencies = []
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
        return sum(len(queue) for queue in self.open.values())

    async def _watch(self):
        while True:
            await FallingEdge(self.clk)
            self.cycle += 1
            if int(self.arvalid.value) and int(self.arready.value):
                self.open[int(self.arid.value)].append((self.cycle, self.recording))
            if int(self.rvalid.value) and int(self.rready.value) and int(self.rlast.value):
                ident = int(self.rid.value)
                assert self.open[ident], f"{self.name}: last R beat of id {ident:#x} with no read open"
                start, recorded = self.open[ident].popleft()
                if recorded:
                    self.latencies.append(self.cycle - start)


class LatencyHistogram:
    """Read latencies in bins of `bin_width` cycles, as shares of the total."""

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
    header = "cycles      " + "".join(f"{name:>14}" for name in names)
    rows = [header]
    for index in indices:
        label = f"{index * width}-{(index + 1) * width - 1}"
        cells = "".join(f"{100.0 * h.share(index):>13.2f}%" for h in histograms)
        rows.append(f"{label:<12}{cells}")
    rows.append("reads       " + "".join(f"{h.count:>14}" for h in histograms))
    return "\n".join(rows)
