"""Classification of the cover sampler on hand-written slot, refresh and AXI sequences, without a simulator."""

import logging
from types import SimpleNamespace

import pytest
from cocotb_coverage.coverage import coverage_db

from tb.vt_cover import COVERAGE_FILE, Coverage, alignment, export, length_bucket, merge, table
from tb.vt_ddr5 import REGS, ROW_COMMANDS, Ddr5Subchannel
from tb.vt_model import BurstType

ROW_CODES = {name: code for code, name in ROW_COMMANDS.items()}


class Channel:
    def __init__(self):
        self.bus = SimpleNamespace(drive=lambda obj: None)
        self.queue = SimpleNamespace(put_nowait=lambda obj: None)


def fake_master():
    read_if = SimpleNamespace(ar_channel=Channel(), r_channel=Channel())
    write_if = SimpleNamespace(aw_channel=Channel(), w_channel=Channel(), b_channel=Channel())
    return SimpleNamespace(read_if=read_if, write_if=write_if)


@pytest.fixture
def env(tmp_path, monkeypatch):
    monkeypatch.chdir(tmp_path)
    environment = SimpleNamespace(
        regs=REGS, port_count=2, subchannel_count=1, rank_count=1, build="small", hash_en=False,
        ctrl=REGS["CTRL_RESET"], log=logging.getLogger("test"), dut=None,
        dev=[Ddr5Subchannel(0, 1)], axi=[fake_master(), fake_master()],
    )
    environment.cover = Coverage(environment)
    return environment


def hits(point):
    return dict(coverage_db[point].detailed_coverage)


def delta(before, point):
    after = hits(point)
    return {key: after[key] - before.get(key, 0) for key in after if after[key] != before.get(key, 0)}


def test_buckets_and_alignment():
    assert [length_bucket(n) for n in (1, 2, 3, 4, 5, 16, 17, 64, 65, 256)] == [
        "1", "2", "3-4", "3-4", "5-8", "9-16", "17-64", "17-64", "65-256", "65-256"]
    assert alignment(0x40, 5) == "aligned"
    assert alignment(0x44, 2) == "narrow"
    assert alignment(0x41, 2) == "unaligned"
    assert alignment(0x41, 0) == "narrow"


def test_page_outcomes(env):
    cover = env.cover
    before = hits("top.page.outcome")

    def row(cycle, name, row_address=0, bank=1):
        cover.slots(0, cycle, (ROW_CODES[name], 0, 2, bank, row_address, 0), None, [])

    def column(cycle, bank=1):
        cover.slots(0, cycle, None, (0, 0, 2, bank, 5, 0), [])

    row(10, "ACT", 0x30)
    column(20)
    column(22)
    row(40, "PRE")
    row(50, "ACT", 0x31)
    column(60)
    row(80, "PRE")
    row(500, "ACT", 0x32)
    column(510)
    assert delta(before, "top.page.outcome") == {"miss_closed": 2, "hit": 1, "conflict": 1}


def test_refresh_timing(env):
    device = env.dev[0]
    device.postpone = 8
    command = SimpleNamespace(name="REFab")
    before = hits("top.refresh.timing")
    for debt in (-2, 0, 1, 3, 6.5, 7, 8):
        env.cover.refresh(device, command, debt)
    assert delta(before, "top.refresh.timing") == {"pulled_in": 2, "due": 1, "postponed": 2, "urgent": 2}

    device.refsb_mode = True
    before = hits("top.refresh.timing")
    for debt in (1, 3, 4):
        env.cover.refresh(device, SimpleNamespace(name="REFsb"), debt)
    assert delta(before, "top.refresh.timing") == {"due": 1, "postponed": 1, "urgent": 1}


def request(prefix, addr, length=2, size=5, burst=BurstType.INCR, ident=0):
    fields = {"addr": addr, "len": length - 1, "size": size, "burst": int(burst), "id": ident}
    return SimpleNamespace(**{prefix + name: value for name, value in fields.items()})


def test_hazards_between_ports(env):
    cover = env.cover
    line = 0x1000
    before = hits("top.hazard.between_ports")

    cover._aw(0, request("aw", line))
    cover._w(0, SimpleNamespace(wstrb=(1 << 32) - 1))
    cover._w(0, SimpleNamespace(wstrb=(1 << 32) - 1))
    assert delta(before, "top.hazard.between_ports") == {}

    cover._aw(1, request("aw", line))
    cover._w(1, SimpleNamespace(wstrb=0xFF))
    cover._w(1, SimpleNamespace(wstrb=0))
    assert delta(before, "top.hazard.between_ports") == {"WAW": 1, "partial_next_to_full": 1}

    cover._ar(1, request("ar", line))
    assert delta(before, "top.hazard.between_ports") == {"WAW": 1, "partial_next_to_full": 1, "RAW": 1}

    # B of port 0 retires its write; port 1's own write does not count
    cover._b(0, SimpleNamespace(bid=0, bresp=0))
    cover._ar(1, request("ar", line))
    assert delta(before, "top.hazard.between_ports") == {"WAW": 1, "partial_next_to_full": 1, "RAW": 1}

    cover._aw(0, request("aw", line))
    cover._w(0, SimpleNamespace(wstrb=(1 << 32) - 1))
    cover._w(0, SimpleNamespace(wstrb=(1 << 32) - 1))
    assert delta(before, "top.hazard.between_ports")["WAR"] == 1



def test_abo_points(env):
    cover = env.cover
    device = env.dev[0]
    device.alert_latency = 2
    device.rfm_per_alert = 1
    codes = {name: code for code, name in ROW_COMMANDS.items()}
    before = {point: hits(point) for point in ("top.abo.acts_to_first_rfm", "top.abo.stuck_repeat",
                                               "top.abo.writes_after_release",
                                               "top.abo.hazard_while_gated")}

    # Alert held past its RFM, three ACTs before the first RFM, a RAW while gated
    device.force_alert(hold=400)
    device.step(10)
    device.step(11, (codes["ACT"], 0, 1, 0, 5, 0))
    device.step(13, (codes["ACT"], 0, 2, 0, 5, 0))
    device.step(15, (codes["ACT"], 0, 3, 0, 5, 0))
    device.step(40, (codes["PREab"], 0, 0, 0, 0, 0))
    device.step(60, (codes["RFMab"], 0, 0, 0, 0, 0))
    cover._aw(0, request("aw", 0x3000))
    cover._w(0, SimpleNamespace(wstrb=(1 << 32) - 1))
    cover._w(0, SimpleNamespace(wstrb=(1 << 32) - 1))
    cover._ar(1, request("ar", 0x3000))
    device.step(400, (codes["RFMab"], 0, 0, 0, 0, 0))
    device.step(461)
    assert device.alert_n == 1

    # Two WRs and then an RD after the release
    for cycle, command in ((700, 1), (702, 1), (704, 0)):
        cover.slots(0, cycle, None, (command, 0, 0, 0, 0, 0), [])
    assert delta(before["top.abo.acts_to_first_rfm"], "top.abo.acts_to_first_rfm") == {"3-4": 1}
    assert delta(before["top.abo.stuck_repeat"], "top.abo.stuck_repeat") == {True: 1}
    assert delta(before["top.abo.hazard_while_gated"], "top.abo.hazard_while_gated") == {"RAW": 1}
    assert delta(before["top.abo.writes_after_release"], "top.abo.writes_after_release") == {"some": 1}

def test_read_interleave_and_responses(env):
    cover = env.cover
    switches = hits("top.axi.read.id_switch")
    responses = hits("top.axi.read.response")
    for ident in (1, 2):
        cover._ar(0, request("ar", 0x2000 + 0x100 * ident, length=4, ident=ident))
    beats = [(1, 0, 0), (2, 3, 0), (2, 3, 0), (1, 0, 0), (1, 2, 0), (2, 0, 1), (1, 0, 1)]
    for ident, response, _ in beats[:2]:
        cover._r(0, SimpleNamespace(rid=ident, rresp=response, rlast=0))
    for ident, response, last in beats[2:]:
        cover._r(0, SimpleNamespace(rid=ident, rresp=response, rlast=last))
    assert delta(switches, "top.axi.read.id_switch") == {"mid_burst": 3, "after_last": 1}
    assert delta(responses, "top.axi.read.response") == {"OKAY": 4, "DECERR": 2, "SLVERR": 1}
    assert cover.read_count[0] == 0


def test_merge_table(tmp_path):
    first = tmp_path / "a" / COVERAGE_FILE
    second = tmp_path / "b" / COVERAGE_FILE
    first.parent.mkdir()
    second.parent.mkdir()
    export(first)
    export(second)
    points = merge([first, second])
    rows, groups = table(points)
    single = {name: (hit, total) for name, hit, total in table(merge([first]))[0]}
    for name, hit, total in rows:
        assert (hit, total) == single[name]
    assert sum(total for _, _, total in rows) == sum(total for _, _, total in groups)
    assert ("top.slot.row.command_rank_phase", 176) in [(name, total) for name, _, total in rows]
