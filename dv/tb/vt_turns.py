"""Traffic and command logs for bank turns between ports."""

import logging

import cocotb

from .vt_probe import ColumnWatch, PortProbe, clock_cycle, line_key
from .vt_traffic import Traffic


class BankMisses(Traffic):
    """One whole-line read in flight at each bank, each read to the next line of that bank's list.

    Give every bank lines in different rows and each read misses the row the
    previous one opened.
    """

    def __init__(self, driver, name, banks, **kwargs):
        super().__init__(driver, name, depth=len(banks), **kwargs)
        self.banks = [list(lines) for lines in banks]

    async def _one_bank(self, index, count):
        lines = self.banks[index]
        visit = 0
        while not self.stopped and self.issued < count:
            self.issued += 1
            request = self.driver.issue_read(lines[visit % len(lines)], length=2, ident=index % self.ids)
            visit += 1
            await request.done.wait()

    async def run(self, count):
        tasks = [cocotb.start_soon(self._one_bank(index, count)) for index in range(len(self.banks))]
        for task in tasks:
            await task


class CommandLog:
    """AR and B handshakes of some ports, and every row and column command the devices execute.

    Commands are (cycle, kind, key), with the key of ColumnWatch: (subchannel,
    rank, bg, bank, row, col) for RD and WR, (subchannel, rank, bg, bank, addr)
    for row commands.
    """

    def __init__(self, env, ports):
        self.env = env
        self.commands = []
        self.reads = []
        self.writes = []
        self.probes = {}
        for port in ports:
            probe = PortProbe(env.dut, port)
            probe.listeners.append(self._handshake(port, probe))
            self.probes[port] = probe
        self.watch = ColumnWatch(env, lambda kind, cycle, key: self.commands.append((cycle, kind, key)),
                                 rows=True)

    def _handshake(self, port, probe):
        def seen(kind, cycle, value):
            if kind == "ar":
                self.reads.append((port, cycle, line_key(self.env, value)))
            elif kind == "b":
                address = probe.aw.popleft()
                self.writes.append((port, cycle, line_key(self.env, address)))

        return seen

    @property
    def cycle(self):
        return clock_cycle()

    def stop(self):
        self.watch.stop()
        for probe in self.probes.values():
            probe.stop()

    def of_kind(self, kinds):
        return [command for command in self.commands if command[1] in kinds]


def keep_log(dut, file_name="figures.log"):
    """Copy the case's log lines into a file of its run folder, which an expected failure does not show."""
    handler = logging.FileHandler(file_name, mode="w")
    handler.setFormatter(logging.Formatter("%(message)s"))
    dut._log.addHandler(handler)
