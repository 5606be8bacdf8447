"""PHY model of one subchannel: write-data alignment, read return and ALERT_n delay."""

from collections import deque

from .vt_ddr5 import REGS, Violation, encode_line


def phy_fields(value):
    """(WRLAT, RDLAT, ALERT_LAT) of a PHY_CFG value."""
    return value & 0xF, (value >> 8) & 0x1F, (value >> 16) & 0xF


class PhyModel:
    """Carries data between the controller's slots and one `Ddr5Subchannel`.

    Each cycle `sample` takes the device's data events and the controller's
    write-data outputs, and `drive` gives the read data and ALERT_n inputs
    for that cycle.
    """

    def __init__(self, device, phy_cfg=None):
        self.device = device
        self.violations = []
        self.configure(REGS["PHY_CFG_RESET"] if phy_cfg is None else phy_cfg)
        self.reset()

    def configure(self, phy_cfg):
        self.wrlat, self.rdlat, self.alert_lat = phy_fields(phy_cfg)
        self.device.alert_latency = self.alert_lat

    def reset(self):
        self.writes = {}
        self.reads = deque()
        self.alert_history = {}
        self.lines_written = 0
        self.lines_read = 0
        self.read_flips = {}

    def busy(self):
        """True while a write's data or a read's return is outstanding."""
        return bool(self.writes or self.reads)

    def _violate(self, rule, cycle, command, detail=""):
        self.violations.append(Violation(8 * cycle, self.device.index, rule, None, command, detail))

    def sample(self, cycle, events, wr_valid, wr_data=0, wr_ecc=0):
        """Take cycle `cycle`: the device's events and the write-data outputs."""
        for kind, command, payload in events:
            if kind == "WR":
                self.writes[cycle + self.wrlat] = (command, payload)
            else:
                self.reads.append((cycle + self.rdlat, command, payload))
        self.alert_history[cycle + 1] = self.device.alert_n
        self.alert_history.pop(cycle - 32, None)

        expected = self.writes.pop(cycle, None)
        if expected is None:
            if wr_valid:
                self._violate("wr_valid_unexpected", cycle, None, f"wr_valid in cycle {cycle} with no WR {self.wrlat} cycles before")
            return
        command, line = expected
        if not wr_valid:
            self._violate("wr_data_missing", cycle, command, f"no wr_valid {self.wrlat} cycles after the WR")
            return
        line.data = wr_data
        line.ecc = wr_ecc
        self.lines_written += 1
        if wr_ecc != encode_line(wr_data):
            self._violate("wr_ecc", cycle, command, f"ECC lanes 0x{wr_ecc:032x}, expected 0x{encode_line(wr_data):032x}")

    def drive(self, cycle):
        """Return (rd_valid, rd_data, rd_ecc, alert_n) for cycle `cycle`."""
        alert_n = self.alert_history.get(cycle - self.alert_lat, 1)
        if not self.reads or self.reads[0][0] > cycle:
            return 0, None, None, alert_n
        due, command, payload = self.reads.popleft()
        if due < cycle:
            self._violate("rd_return_late", cycle, command, "two returns fell on one cycle")
        self.lines_read += 1
        if command.name == "MRR":
            return 1, payload & 0xFF, 0, alert_n
        if payload.data is None:
            self._violate("rd_before_write_data", cycle, command, "line read before its write data arrived")
            return 1, 0, 0, alert_n
        data, ecc = payload.data, payload.ecc
        _, flips = self.read_flips.pop(id(payload), (None, ()))
        for flip_data, flip_ecc in flips:
            data ^= flip_data
            ecc ^= flip_ecc
        return 1, data, ecc, alert_n

    def flip_next_read(self, line, data_bits=(), check_bits=()):
        """Flip bits of the next return of a stored line on the read path only; memory keeps it clean."""
        data = sum(1 << bit for bit in data_bits)
        ecc = sum(1 << (16 * codeword + bit) for codeword, bit in check_bits)
        # The entry holds the line itself, so its id cannot be reused while the flip waits
        self.read_flips.setdefault(id(line), (line, []))[1].append((data, ecc))
