"""DDR5 device and PHY models on hand-written command sequences, without a simulator."""

import random

import pytest

from tb.vt_ddr5 import (
    COLUMN_COMMANDS,
    HSIAO_COLUMNS,
    REGS,
    ROW_COMMANDS,
    TIMING_NAMES,
    Ddr5Subchannel,
    decode_address,
    decode_line,
    encode_line,
    log_address,
)
from tb.vt_phy import PhyModel

ROW_CODES = {name: code for code, name in ROW_COMMANDS.items()}
COLUMN_CODES = {name: code for code, name in COLUMN_COMMANDS.items()}
TESTED = 40


def device(ranks=2, **timing):
    """A device whose every timing value is 4 tCK unless given."""
    values = {name: 4 for name in TIMING_NAMES}
    values["T_REFI"] = 100000
    values["T_REFISB"] = 100000
    values.update(timing)
    return Ddr5Subchannel(0, ranks, values)


def run(dev, commands):
    """Feed (time, name, rank, bg, bank, addr) commands in time order; return data events."""
    by_cycle = {}
    for time, name, rank, bg, bank, addr in commands:
        slots = by_cycle.setdefault(time // 8, [None, None])
        fields = (rank, bg, bank, addr, time % 8)
        if name in ROW_CODES:
            assert slots[0] is None, "two row commands in one cycle"
            slots[0] = (ROW_CODES[name],) + fields
        else:
            assert slots[1] is None, "two column commands in one cycle"
            slots[1] = (COLUMN_CODES[name],) + fields
    events = []
    last = max(by_cycle) if by_cycle else 0
    for cycle in range(min(by_cycle, default=0), last + 1):
        row, column = by_cycle.get(cycle, (None, None))
        events += dev.step(cycle, row, column)
    return events


def rules(dev):
    return sorted({violation.rule for violation in dev.violations})


def act(time, bg=0, bank=0, row=5, rank=0):
    return (time, "ACT", rank, bg, bank, row)


def cmd(time, name, bg=0, bank=0, addr=0, rank=0):
    return (time, name, rank, bg, bank, addr)


# Each case: the tested register, its rule name, the commands before the
# first command, the first command, commands between, and the second command.
# Times of the first and second are filled in from the register value.
TIMING_CASES = [
    ("T_RCD", "tRCD", [], lambda t: act(t), [], lambda t: cmd(t, "RD", addr=1)),
    ("T_RCD", "tRCD", [], lambda t: act(t), [], lambda t: cmd(t, "WR", addr=1)),
    ("T_RP", "tRP", [act(40)], lambda t: cmd(t, "PRE"), [], lambda t: act(t)),
    ("T_RP", "tRP", [act(40)], lambda t: cmd(t, "PREab"), [], lambda t: act(t, bg=1, bank=1)),
    ("T_RP", "tRP", [act(40)], lambda t: cmd(t, "PRE"), [], lambda t: cmd(t, "REFab")),
    ("T_RP", "tRP", [act(40, bank=2)], lambda t: cmd(t, "PRE", bank=2), [], lambda t: cmd(t, "REFsb", bank=2)),
    ("T_RP", "tRP", [act(40, bg=3, bank=2)], lambda t: cmd(t, "PRE", bg=3, bank=2), [], lambda t: cmd(t, "REFsb", bank=2)),
    ("T_RP", "tRP", [act(40)], lambda t: cmd(t, "PREab"), [], lambda t: cmd(t, "RFMab")),
    ("T_RP", "tRP", [act(40, bg=7)], lambda t: cmd(t, "PRE", bg=7), [], lambda t: cmd(t, "RFMab")),
    ("T_RP", "tRP", [act(40, bg=7)], lambda t: cmd(t, "PRE", bg=7), [], lambda t: cmd(t, "MRW", addr=0x0101)),
    ("T_RP", "tRP", [act(40, bg=7)], lambda t: cmd(t, "PRE", bg=7), [], lambda t: cmd(t, "SRE")),
    ("T_RP", "tRP", [act(40, bg=7)], lambda t: cmd(t, "PREab"), [], lambda t: cmd(t, "PDE")),
    ("T_RAS", "tRAS", [], lambda t: act(t), [], lambda t: cmd(t, "PRE")),
    ("T_RAS", "tRAS", [], lambda t: act(t, bg=3), [], lambda t: cmd(t, "PREab")),
    ("T_RC", "tRC", [], lambda t: act(t), [(lambda t: cmd(t + 8, "PRE"))], lambda t: act(t)),
    ("T_RTP", "tRTP", [act(40)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "PRE")),
    ("T_RTP", "tRTP", [act(40)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "PREab")),
    ("T_WRP", "tWRP", [act(40)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "PRE")),
    ("T_WRP", "tWRP", [act(40)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "PREab")),
    ("T_RRD_S", "tRRD_S", [], lambda t: act(t), [], lambda t: act(t, bg=1)),
    ("T_RRD_L", "tRRD_L", [], lambda t: act(t), [], lambda t: act(t, bank=1)),
    (
        "T_FAW", "tFAW", [], lambda t: act(t),
        [lambda t: act(t + 8, bg=1), lambda t: act(t + 16, bg=2), lambda t: act(t + 24, bg=3)],
        lambda t: act(t, bg=4),
    ),
    ("T_CCD_S_RD", "tCCD_S_RD", [act(20), act(30, bg=1)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "RD", bg=1)),
    ("T_CCD_L_RD", "tCCD_L_RD", [act(20), act(30, bank=1)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "RD", bank=1)),
    ("T_CCD_S_WR", "tCCD_S_WR", [act(20), act(30, bg=1)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "WR", bg=1)),
    ("T_CCD_L_WR", "tCCD_L_WR", [act(20), act(30, bank=1)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "WR", bank=1)),
    ("T_WTR_S", "tWTR_S", [act(20), act(30, bg=1)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "RD", bg=1)),
    ("T_WTR_L", "tWTR_L", [act(20), act(30, bank=1)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "RD", bank=1)),
    ("T_CCD_S_RD", "tCCD_S_RD", [act(20)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "MRR", addr=0x0D)),
    ("T_CCD_S_RD", "tCCD_S_RD", [act(20)], lambda t: cmd(t, "MRR", addr=0x0D), [], lambda t: cmd(t, "RD")),
    ("T_WTR_S", "tWTR_S", [act(20)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "MRR", addr=0x0D)),
    ("T_RTW", "tRTW", [act(20)], lambda t: cmd(t, "MRR", addr=0x0D), [], lambda t: cmd(t, "WR")),
    ("T_RTW", "tRTW", [act(20), act(30, rank=1)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "WR", rank=1)),
    ("T_RTW", "tRTW", [act(20), act(30, bg=5)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "WR", bg=5)),
    ("T_RANK", "tRANK", [act(20), act(30, rank=1)], lambda t: cmd(t, "RD"), [], lambda t: cmd(t, "RD", rank=1)),
    ("T_RANK", "tRANK", [act(20), act(30, rank=1)], lambda t: cmd(t, "WR"), [], lambda t: cmd(t, "MRR", rank=1)),
    ("T_RFC", "tRFC", [], lambda t: cmd(t, "REFab"), [], lambda t: act(t)),
    ("T_RFC", "tRFC", [], lambda t: cmd(t, "REFab"), [], lambda t: cmd(t, "PDE")),
    ("T_RFCSB", "tRFCSB", [], lambda t: cmd(t, "REFsb", bank=1), [], lambda t: act(t, bg=3, bank=1)),
    ("T_RFCSB", "tRFCSB", [], lambda t: cmd(t, "REFsb", bank=1), [], lambda t: cmd(t, "REFsb", bank=2)),
    ("T_RFM", "tRFM", [], lambda t: cmd(t, "RFMab"), [], lambda t: act(t)),
    ("T_RFM", "tRFM", [], lambda t: cmd(t, "RFMab"), [], lambda t: cmd(t, "RFMab")),
    ("T_XP", "tXP", [cmd(60, "PDE")], lambda t: cmd(t, "PDX"), [], lambda t: act(t)),
    ("T_XS", "tXS", [cmd(60, "SRE")], lambda t: cmd(t, "SRX"), [], lambda t: act(t)),
    ("T_MRW", "tMRW", [], lambda t: cmd(t, "MRW", addr=0x0D5A), [], lambda t: cmd(t, "MRW", addr=0x0E01)),
    ("T_MRW", "tMRW", [], lambda t: cmd(t, "MRW", addr=0x0D5A), [], lambda t: cmd(t, "MRR", addr=0x0D)),
    ("T_MRD", "tMRD", [], lambda t: cmd(t, "MRW", addr=0x0D5A), [], lambda t: act(t)),
    ("T_PD", "tPD", [], lambda t: cmd(t, "PDE"), [], lambda t: cmd(t, "PDX")),
    ("T_CSR", "tCSR", [], lambda t: cmd(t, "SRE"), [], lambda t: cmd(t, "SRX")),
]


@pytest.mark.parametrize("early", [True, False], ids=["early", "on_time"])
@pytest.mark.parametrize(
    "register,rule,before,first,between,second",
    TIMING_CASES,
    ids=[f"{case[1]}_{case[5](0)[1]}_after_{case[3](0)[1]}" for case in TIMING_CASES],
)
def test_timing_rule(register, rule, before, first, between, second, early):
    dev = device(**{register: TESTED})
    start = 100
    gap = TESTED - 1 if early else TESTED
    commands = before + [first(start)] + [step(start) for step in between] + [second(start + gap)]
    run(dev, commands)
    if early:
        assert rules(dev) == [rule], dev.violations
        assert dev.violations[0].second.time == start + gap
    else:
        assert dev.violations == []


def test_transition_takes_the_smaller_value():
    dev = device(T_RCD=40)
    dev.set_timing({"T_RCD": 20}, transition=True)
    run(dev, [act(100), cmd(120, "RD")])
    assert dev.violations == []
    dev.end_transition()
    dev.set_timing({"T_RCD": 40})
    run(dev, [act(300, bank=1), cmd(320, "RD", bank=1)])
    assert rules(dev) == ["tRCD"]


# Command bus

def test_ca_overlap_within_a_cycle():
    dev = device()
    run(dev, [act(40, bg=1), act(83), cmd(84, "RD", bg=1)])
    assert rules(dev) == ["ca_overlap"]


def test_ca_accepts_adjacent_commands():
    dev = device()
    run(dev, [act(40, bg=1), act(83), cmd(85, "RD", bg=1)])
    assert dev.violations == []


def test_ca_overlap_across_cycle_boundary():
    dev = device()
    run(dev, [act(40, bg=1), cmd(87, "RD", bg=1), act(88)])
    assert rules(dev) == ["ca_overlap"]
    dev = device()
    run(dev, [act(40, bg=1), cmd(87, "RD", bg=1), act(89)])
    assert dev.violations == []


def test_one_tck_command_at_phase_seven_leaves_phase_zero_free():
    dev = device()
    run(dev, [act(40), cmd(87, "PRE", bg=2), cmd(88, "RD")])
    assert dev.violations == []


def test_same_cycle_pair():
    dev = device(T_RTP=1)
    run(dev, [act(40), cmd(80, "RD"), cmd(84, "PRE")])
    assert "same_cycle_pair" in rules(dev)
    dev = device()
    run(dev, [act(40), act(50, bank=3), cmd(80, "PRE", bank=3), cmd(84, "RD")])
    assert dev.violations == []


def test_same_cycle_refresh_and_column():
    dev = device()
    run(dev, [act(40, bg=2, bank=1), cmd(80, "REFsb", bank=1), cmd(84, "RD", bg=2, bank=1)])
    assert "same_cycle_pair" in rules(dev)


# Bank and rank state

@pytest.mark.parametrize(
    "commands,rule",
    [
        ([act(40), act(100)], "act_to_open_bank"),
        ([cmd(40, "RD")], "column_to_closed_bank"),
        ([cmd(40, "WR")], "column_to_closed_bank"),
        ([act(40), cmd(100, "REFab")], "bank_open"),
        ([act(40), cmd(100, "RFMab")], "bank_open"),
        ([act(40), cmd(100, "SRE")], "bank_open"),
        ([act(40), cmd(100, "MRW", addr=0x0101)], "bank_open"),
        ([act(40, bg=6, bank=2), cmd(100, "REFsb", bank=2)], "bank_open"),
        ([cmd(40, "PDE"), act(100)], "power_down"),
        ([cmd(40, "PDE"), cmd(100, "PDE")], "power_down"),
        ([cmd(40, "SRE"), cmd(100, "PDX")], "self_refresh"),
        ([cmd(40, "SRE"), cmd(100, "MRR")], "self_refresh"),
        ([cmd(40, "PDX")], "pdx_not_in_power_down"),
        ([cmd(40, "SRX")], "srx_not_in_self_refresh"),
        ([act(40, rank=1)], "rank_range"),
    ],
)
def test_state_rules(commands, rule):
    dev = device(ranks=1) if rule == "rank_range" else device()
    run(dev, commands)
    assert rule in rules(dev), dev.violations


def test_legal_bank_sequences():
    dev = device()
    run(dev, [
        act(40, bg=6, bank=2), cmd(60, "REFsb", bank=1), cmd(80, "RD", bg=6, bank=2),
        cmd(100, "PRE", bg=6, bank=2), cmd(120, "REFab"), cmd(140, "PDE"), cmd(160, "PDX"),
        cmd(180, "SRE"), cmd(200, "SRX"), act(220, rank=1), cmd(240, "RD", rank=1),
    ])
    assert dev.violations == []


def test_commands_during_reset():
    dev = device()
    dev.idle_in_reset(10, 0, 0)
    assert dev.violations == []
    dev.idle_in_reset(11, 1, 0)
    assert rules(dev) == ["command_in_reset"]


def test_unknown_codes():
    dev = device()
    dev.step(10, (11, 0, 0, 0, 0, 0), (3, 0, 0, 0, 0, 4))
    assert [violation.rule for violation in dev.violations] == ["bad_command", "bad_command"]


# PRAC alert and ABO

def hammer(dev, start, count, row_a=10, row_b=11, spacing=80):
    """ACT/PRE two rows of bank 0 in turn, one pair every `spacing` tCK."""
    commands = []
    for i in range(count):
        time = start + i * spacing
        commands += [act(time, row=row_a if i % 2 == 0 else row_b), cmd(time + 40, "PRE")]
    return commands


def alert_device(rfms=2):
    dev = device(T_RFM=200)
    dev.alert_threshold = 4
    dev.rfm_per_alert = rfms
    dev.alert_latency = 2
    return dev


def test_alert_at_threshold_and_release_after_rfms():
    dev = alert_device()
    run(dev, hammer(dev, 40, 6))
    assert dev.alert_n == 1
    run(dev, hammer(dev, 40 + 6 * 80, 1))
    assert dev.alert_n == 0
    alert = dev.alerts[0]
    last_pre = 40 + 6 * 80 + 40
    assert alert.cycle == last_pre // 8 + 1

    first_rfm = 8 * alert.cycle + 100
    run(dev, [cmd(first_rfm, "RFMab"), cmd(first_rfm + 8, "RFMab", rank=1), cmd(first_rfm + 200, "RFMab")])
    assert dev.alert_n == 0
    run(dev, [cmd(first_rfm + 208, "RFMab", rank=1)])
    assert dev.alert_n == 1
    assert alert.release == first_rfm + 208 + 200
    assert dev.ranks[0].counters[0] == {10: 0, 11: 0}
    run(dev, [act(alert.release + 8, row=10)])
    assert dev.violations == []


def test_rfm_mitigates_highest_counter_only():
    dev = device()
    run(dev, hammer(dev, 40, 5) + [cmd(1000, "RFMab")])
    assert dev.ranks[0].counters[0] == {10: 0, 11: 2}


def test_act_after_alert_seen_is_flagged():
    dev = alert_device()
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    assert alert.gate_cycle == alert.cycle + dev.alert_latency + 4
    allowed = 8 * alert.gate_cycle + 7
    run(dev, [act(allowed, bg=1)])
    assert dev.violations == []
    run(dev, [act(allowed + 9, bg=2)])
    assert rules(dev) == ["abo_act"]


def test_act_before_rfm_recovery_ends_is_flagged():
    dev = alert_device(rfms=1)
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    rfm = 8 * alert.cycle + 80
    run(dev, [cmd(rfm, "RFMab"), cmd(rfm + 8, "RFMab", rank=1), act(rfm + 8 + 199, bg=1, rank=0)])
    assert rules(dev) == ["abo_act"]


def test_abo_window_missed():
    dev = alert_device()
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    for cycle in range(alert.cycle, alert.cycle + 80):
        dev.step(cycle)
    assert rules(dev) == ["abo_window"]


def test_abo_window_met_at_576_tck():
    dev = alert_device()
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    run(dev, [cmd(alert.deadline, "RFMab"), cmd(alert.deadline - 8, "RFMab", rank=1)][::-1])
    assert dev.violations == []


def test_refresh_between_alert_and_first_rfm_is_flagged():
    dev = alert_device()
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    run(dev, [cmd(8 * alert.gate_cycle + 16, "REFab", rank=1)])
    assert rules(dev) == ["abo_refresh"]


def test_acts_counted_between_alert_and_first_rfm():
    dev = alert_device()
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    start = 8 * alert.cycle
    run(dev, [act(start, bg=1), act(start + 8, bg=2, rank=1), act(start + 16, bg=2), cmd(start + 100, "PREab")])
    run(dev, [cmd(start + 300, "RFMab"), cmd(start + 308, "RFMab", rank=1)])
    assert dev.abo_max_rank == [2, 1]
    assert dev.abo_max_bank == [1, 1]


def test_rank_in_self_refresh_needs_no_rfm():
    dev = alert_device(rfms=1)
    run(dev, [cmd(20, "SRE", rank=1)] + hammer(dev, 40, 7))
    alert = dev.alerts[0]
    assert alert.ranks == [0]
    run(dev, [cmd(8 * alert.cycle + 80, "RFMab")])
    assert dev.alert_n == 1
    assert dev.violations == []



# An RFMab running when ALERT_n falls counts as its rank's first RFM

def hammer_rank(rank, start, count, spacing=80):
    commands = []
    for i in range(count):
        time = start + i * spacing
        commands += [act(time, row=10 + i % 2, rank=rank), cmd(time + 40, "PRE", rank=rank)]
    return commands


def test_alert_during_cadence_rfm():
    dev = device(T_RFM=700)
    dev.alert_threshold = 4
    dev.alert_latency = 2
    cadence = 500
    run(dev, hammer_rank(1, 40, 7) + [cmd(cadence, "RFMab")])
    alert = dev.alerts[0]
    assert alert.first_rfm == {0: cadence, 1: None}
    assert alert.rfms == {0: 1, 1: 0}

    # Rank 0's second RFM waits for the running tRFM and lands past 180 ns
    first = 8 * alert.cycle + 100
    second = cadence + 700
    assert second > alert.deadline
    run(dev, [cmd(first, "RFMab", rank=1), cmd(second, "RFMab"), cmd(first + 700, "RFMab", rank=1)])
    assert dev.violations == []
    assert dev.alert_n == 1
    assert alert.release == first + 1400
    run(dev, [act(alert.release - 8, bg=2)])
    assert rules(dev) == ["abo_act"]
    run(dev, [act(alert.release + 8, bg=3)])
    assert rules(dev) == ["abo_act"]


def test_alert_during_recovery_rfms():
    dev = alert_device()
    run(dev, hammer(dev, 40, 7))
    previous = dev.alerts[0]
    rfm = 8 * previous.cycle + 80
    run(dev, [cmd(rfm, "RFMab"), cmd(rfm + 8, "RFMab", rank=1), cmd(rfm + 200, "RFMab"),
              cmd(rfm + 208, "RFMab", rank=1)])
    assert dev.alert_n == 1
    dev.step((rfm + 216) // 8)
    dev.inject_alert()
    alert = dev.alerts[1]
    assert alert.first_rfm == {0: rfm + 200, 1: rfm + 208}

    # One more RFM per rank, both after the running ones end
    run(dev, [cmd(rfm + 400, "RFMab"), cmd(rfm + 408, "RFMab", rank=1)])
    assert dev.violations == []
    assert dev.alert_n == 1
    assert alert.release == rfm + 608
    run(dev, [act(rfm + 600, bg=1)])
    assert rules(dev) == ["abo_act"]


def test_running_rfm_alone_ends_the_recovery():
    dev = device(ranks=1, T_RFM=200)
    dev.rfm_per_alert = 1
    run(dev, [cmd(40, "RFMab")])
    dev.step(10)
    dev.inject_alert()
    alert = dev.alerts[0]
    assert alert.release == 240
    for cycle in range(11, 30):
        dev.step(cycle)
        assert dev.alert_n == 0, f"ALERT_n high at cycle {cycle}"
    dev.step(30)
    assert dev.alert_n == 1
    run(dev, [act(248)])
    assert dev.violations == []


def test_finished_rfm_is_not_counted():
    dev = alert_device()
    run(dev, [cmd(40, "RFMab"), cmd(48, "RFMab", rank=1)])
    dev.step(28)
    dev.inject_alert()
    alert = dev.alerts[0]
    assert alert.cycle == 30
    assert alert.first_rfm == {0: None, 1: 48}
    assert alert.release is None


# Which RFMab counts, judged in the cycle the device drives ALERT_n

ALERT_CYCLE = 40


def alert_at(dev, cycle, raised):
    """Step the device up to an alert driven in `cycle`, forced or injected between steps."""
    for each in range(dev.cycle + 1, cycle - 1):
        dev.step(each)
    if raised == "forced":
        dev.force_alert()
        dev.step(cycle - 1)
    else:
        dev.inject_alert()
    alert = dev.alerts[-1]
    assert alert.cycle == cycle and dev.alert_n == 0
    return alert


@pytest.mark.parametrize("raised", ["forced", "injected"])
@pytest.mark.parametrize("last_tck", [1, 8], ids=["first_tck", "last_tck"])
@pytest.mark.parametrize("end,counted", [(-1, False), (0, True), (1, True)],
                         ids=["ends_cycle_before", "ends_in_alert_cycle", "ends_cycle_after"])
def test_rfm_counted_by_the_cycle_its_trfm_ends(end, counted, last_tck, raised):
    dev = alert_device()
    finish = 8 * (ALERT_CYCLE + end) + last_tck
    rfm = finish - 200
    run(dev, [cmd(rfm, "RFMab")])
    alert = alert_at(dev, ALERT_CYCLE, raised)
    assert (alert.first_rfm[0] == rfm) is counted
    assert alert.rfms == {0: int(counted), 1: 0}
    assert (0 in alert.running_rfm) is counted


@pytest.mark.parametrize("alert_cycle,counted", [(239, True), (240, False)])
def test_window_rfm_example_of_the_specification(alert_cycle, counted):
    dev = device(T_RFM=1120)
    dev.rfm_per_alert = 2
    dev.alert_latency = 2
    run(dev, [cmd(8 * 100, "RFMab")])
    alert = alert_at(dev, alert_cycle, "injected")
    assert alert.rfms[0] == int(counted)


@pytest.mark.parametrize("start", [-1, 0, 1], ids=["cycle_before", "alert_cycle", "cycle_after"])
def test_rfm_issued_around_the_alert_cycle_is_counted(start):
    dev = alert_device()
    for cycle in range(1, ALERT_CYCLE - 2):
        dev.step(cycle)
    dev.inject_alert()
    alert = dev.alerts[0]
    rfm = 8 * (ALERT_CYCLE + start) + 2
    run(dev, [cmd(rfm, "RFMab")])
    assert alert.first_rfm == {0: rfm, 1: None}
    assert alert.rfms == {0: 1, 1: 0}


def test_rfm_ending_before_the_alert_is_seen_leaves_one_more():
    dev = alert_device()
    rfm = 8 * ALERT_CYCLE + 4 - 200
    run(dev, [cmd(rfm, "RFMab")])
    alert = alert_at(dev, ALERT_CYCLE, "forced")
    assert rfm + 200 < 8 * (alert.cycle + dev.alert_latency)
    assert alert.rfms == {0: 1, 1: 0}

    # ALERT_n stays low until the last of the three RFMs still owed issues
    start = 8 * alert.cycle + 80
    run(dev, [cmd(start, "RFMab", rank=1), cmd(start + 8, "RFMab")])
    assert dev.alert_n == 0 and alert.release is None
    run(dev, [cmd(start + 200, "RFMab", rank=1)])
    assert dev.alert_n == 1
    assert alert.rfms == {0: 2, 1: 2}
    assert alert.high_cycle == (start + 200) // 8 + 1
    assert alert.release == start + 400
    assert dev.violations == []


@pytest.mark.parametrize("gap", [1, 2, 3])
def test_alert_after_the_release_is_new(gap):
    dev = alert_device(rfms=1)
    rfm = 8 * ALERT_CYCLE + 80
    previous = alert_at(dev, ALERT_CYCLE, "forced")
    run(dev, [cmd(rfm, "RFMab"), cmd(rfm + 8, "RFMab", rank=1)])
    assert dev.alert_n == 1
    last = (rfm + 8) // 8

    # ALERT_n is high from the cycle after the last RFM, and the earliest new
    # alert is driven one cycle later
    alert = alert_at(dev, last + 1 + gap, "forced")
    assert alert is not previous and len(dev.alerts) == 2
    assert alert.previous is previous and previous.high_cycle == last + 1
    assert alert.running_rfm == {rank: dev.ranks[rank].last["RFMab"] for rank in (0, 1)}
    assert alert.release == rfm + 208


# Refresh debt


# Alerts raised and held by a test

def test_forced_alert_drives_alert_n_in_the_next_cycle():
    dev = alert_device(rfms=1)
    run(dev, [act(40, bg=1)])
    dev.force_alert()
    assert dev.alert_n == 1
    dev.step(6)
    alert = dev.alerts[0]
    assert alert.forced and alert.cycle == 7 and dev.alert_n == 0
    start = 8 * alert.cycle
    run(dev, [act(start, bg=2), cmd(start + 40, "PREab"), cmd(start + 48, "PREab", rank=1)])
    run(dev, [cmd(start + 100, "RFMab"), cmd(start + 108, "RFMab", rank=1)])
    assert dev.alert_n == 1 and alert.high_cycle == (start + 108) // 8 + 1
    assert dev.abo_max_rank == [1, 0] and dev.abo_max_bank == [1, 0]
    dev.clear_abo_max()
    assert dev.abo_max_rank == [0, 0] and dev.abo_max_bank == [0, 0]
    assert dev.violations == []


def test_held_alert_repeats_rfms_and_gates_acts_until_seen_high():
    dev = alert_device(rfms=1)
    dev.force_alert(hold=80)
    dev.step(4)
    alert = dev.alerts[0]
    start = 8 * alert.cycle
    run(dev, [cmd(start + 80, "RFMab"), cmd(start + 88, "RFMab", rank=1)])
    assert dev.alert_n == 0 and alert.release is None
    assert alert.stuck_until == (start + 88) // 8 + 80

    # Repeated RFMs while ALERT_n is still low
    repeat = start + 88 + 400
    run(dev, [cmd(repeat, "RFMab"), cmd(repeat + 8, "RFMab", rank=1)])
    assert dev.rfm_rounds(alert) == 2 and dev.alert_n == 0
    for cycle in range((repeat + 8) // 8 + 1, alert.stuck_until + 1):
        dev.step(cycle)
    assert dev.alert_n == 1
    assert alert.high_cycle == alert.stuck_until + 1
    earliest = 8 * (alert.high_cycle + dev.alert_latency + 1)
    assert alert.release == max(earliest, repeat + 8 + 200)
    assert dev.violations == []


def test_act_before_held_alert_is_seen_high_is_flagged():
    dev = alert_device(rfms=1)
    dev.force_alert(hold=60)
    dev.step(4)
    alert = dev.alerts[0]
    start = 8 * alert.cycle
    run(dev, [cmd(start + 80, "RFMab"), cmd(start + 88, "RFMab", rank=1)])
    for cycle in range((start + 88) // 8 + 1, alert.stuck_until + 1):
        dev.step(cycle)
    assert alert.release == 8 * (alert.high_cycle + dev.alert_latency + 1)
    run(dev, [act(alert.release - 8, bg=3)])
    assert rules(dev) == ["abo_act"]

def test_refresh_debt_above_postpone_limit():
    dev = device(T_REFI=10)
    dev.postpone = 2
    dev.start_refresh(0)
    for cycle in range(1, 30):
        dev.step(cycle)
    assert dev.violations == []
    dev.step(30)
    assert rules(dev) == ["refresh_debt"]
    assert dev.debt(0) == 3


def test_refresh_debt_paid_by_refab():
    dev = device(T_REFI=10)
    dev.postpone = 2
    dev.start_refresh(0)
    commands = [cmd(8 * c + 1, "REFab") for c in range(12, 200, 10)]
    commands += [cmd(8 * c + 3, "REFab", rank=1) for c in range(15, 200, 10)]
    run(dev, commands)
    assert dev.violations == []
    assert dev.ranks[0].debt_max == 1


def test_refsb_debt_units_and_walk():
    dev = device(ranks=1, T_REFISB=10)
    dev.refsb_mode = True
    dev.postpone = 2
    dev.start_refresh(0)
    run(dev, [cmd(8 * (10 * i + 2), "REFsb", bank=i % 4) for i in range(8)])
    assert dev.violations == []
    assert dev.debt(0) == -1
    run(dev, [cmd(8 * 100, "REFsb", bank=1), cmd(8 * 200, "REFsb", bank=1)])
    assert "refsb_repeat" in rules(dev)


def test_refab_counts_four_bank_indices_in_refsb_mode():
    dev = device(T_REFISB=10)
    dev.refsb_mode = True
    dev.start_refresh(0)
    run(dev, [cmd(8 * 5, "REFab")])
    assert dev.debt(0) == -4


def test_self_refresh_stops_debt_and_needs_it_paid():
    dev = device(ranks=1, T_REFI=10, T_XS=16)
    dev.postpone = 2
    dev.start_refresh(0)
    run(dev, [cmd(8 * 5, "REFab"), cmd(8 * 6, "SRE")])
    for cycle in range(7, 200):
        dev.step(cycle)
    assert dev.violations == []
    run(dev, [cmd(8 * 200, "SRX")])
    assert dev.debt(0) == 1
    dev = device(ranks=1, T_REFI=10)
    dev.start_refresh(0)
    for cycle in range(1, 15):
        dev.step(cycle)
    run(dev, [cmd(8 * 15, "SRE")])
    assert rules(dev) == ["self_refresh_with_debt"]


def test_refresh_owed_after_self_refresh_exit_is_kept():
    dev = device(ranks=1, T_REFI=10, T_XS=16)
    dev.postpone = 2
    dev.start_refresh(0)
    run(dev, [cmd(8 * 5, "REFab"), cmd(8 * 6, "SRE"), cmd(8 * 100, "SRX")])
    for cycle in range(101, 122):
        dev.step(cycle)
    assert dev.violations == []
    dev.step(122)
    assert rules(dev) == ["refresh_debt"]


def test_sre_picked_before_the_alert_was_seen_is_skipped():
    dev = alert_device(rfms=1)
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    seen = alert.cycle + dev.alert_latency
    run(dev, [cmd(8 * (seen + 2), "SRE", rank=1), cmd(8 * alert.cycle + 80, "RFMab")])
    assert alert.ranks == [0]
    assert dev.alert_n == 1
    assert dev.violations == []


def test_alert_ends_when_its_last_rank_enters_self_refresh():
    dev = alert_device(rfms=1)
    dev.rank_count = 1
    dev.ranks = dev.ranks[:1]
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    run(dev, [cmd(8 * (alert.cycle + dev.alert_latency + 1), "SRE")])
    assert alert.ranks == [] and alert.release is not None
    assert dev.alert_n == 1
    assert dev.violations == []


def test_sre_after_the_alert_was_seen_is_flagged():
    dev = alert_device(rfms=1)
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    seen = alert.cycle + dev.alert_latency
    run(dev, [cmd(8 * (seen + 3), "SRE", rank=1)])
    assert "abo_self_refresh" in rules(dev)


# Change of refresh mode

def mode_device(postpone=4):
    dev = device(ranks=1, T_REFI=40, T_REFISB=10)
    dev.postpone = postpone
    dev.start_refresh(0)
    return dev


def step_to(dev, cycle):
    for number in range(dev.cycle + 1, cycle + 1):
        dev.step(number)


def test_owed_refab_paid_before_refsb_mode():
    dev = mode_device()
    step_to(dev, 85)
    assert dev.debt(0) == 2
    dev.set_refsb_mode(True, 85)
    rank = dev.ranks[0]
    assert rank.switch_pending and not rank.refsb

    # The timer keeps running in REFab mode until the debt is paid
    step_to(dev, 120)
    assert dev.debt(0) == 3
    run(dev, [cmd(8 * 121, "REFab"), cmd(8 * 130, "REFab"), cmd(8 * 140, "REFab")])
    change = rank.mode_changes[0]
    assert change.debt == 2 and change.switched == 140 and change.old_kind_paid == 3
    assert rank.refsb and dev.debt(0) == 0 and rank.next_due == 150
    run(dev, [cmd(8 * 150, "REFsb", bank=0)])
    assert dev.violations == []


def test_refsb_while_refab_is_owed_is_flagged():
    dev = mode_device()
    step_to(dev, 75)
    dev.set_refsb_mode(True, 75)
    run(dev, [cmd(8 * 78, "REFsb", bank=0)])
    assert rules(dev) == ["refresh_kind"]
    assert dev.ranks[0].switch_pending


def test_switch_before_the_controller_counted_the_increment():
    dev = mode_device()
    step_to(dev, 45)
    dev.set_refsb_mode(True, 45)
    run(dev, [cmd(8 * 56, "REFsb", bank=0)])
    change = dev.ranks[0].mode_changes[0]
    assert change.increment_dropped and change.switched == 45
    assert dev.violations == [] and dev.debt(0) == 0


def test_debt_counted_in_the_old_mode_until_paid():
    dev = mode_device(postpone=1)
    step_to(dev, 45)
    dev.set_refsb_mode(True, 45)
    step_to(dev, 79)
    assert dev.violations == []
    step_to(dev, 80)
    assert rules(dev) == ["refresh_debt"]
    assert dev.debt(0) == 2


def test_credit_restated_at_once_without_debt():
    dev = mode_device()
    run(dev, [cmd(8 * 5, "REFab"), cmd(8 * 10, "REFab")])
    dev.set_refsb_mode(True, 12)
    rank = dev.ranks[0]
    assert rank.refsb and rank.mode_changes[0].switched == 12
    assert dev.debt(0) == -8 and rank.next_due == 22

    # m REFsb of credit become floor(m / 4) REFab
    run(dev, [cmd(8 * 14, "REFsb", bank=0), cmd(8 * 16, "REFsb", bank=1)])
    step_to(dev, 30)
    assert dev.debt(0) == -9
    dev.set_refsb_mode(False, 30)
    assert not rank.refsb and dev.debt(0) == -2 and rank.next_due == 70
    assert dev.violations == []


def test_old_kind_picked_before_the_change():
    dev = mode_device()
    dev.set_refsb_mode(True, 2)
    run(dev, [cmd(8 * 7, "REFab")])
    assert dev.violations == []
    assert dev.debt(0) == -4
    run(dev, [cmd(8 * 60, "REFab")])
    assert rules(dev) == ["refresh_kind"]


def test_one_more_old_refresh_near_an_increment():
    dev = mode_device()
    dev.set_refsb_mode(True, 35)
    run(dev, [cmd(8 * 70, "REFab")])
    assert dev.violations == []
    run(dev, [cmd(8 * 80, "REFab")])
    assert rules(dev) == ["refresh_kind"]


def switched_near_an_increment():
    """A change to REFsb mode with one REFab owed, paid ten cycles before the model's next increment."""
    dev = device(ranks=1, T_REFI=100, T_REFISB=25)
    dev.postpone = 4
    dev.start_refresh(0)
    step_to(dev, 150)
    dev.set_refsb_mode(True, 150)
    run(dev, [cmd(8 * 190, "REFab")])
    assert dev.ranks[0].refsb and dev.ranks[0].mode_changes[0].switched == 190
    return dev


def test_one_more_old_refresh_after_a_switch_near_an_increment():
    # The controller counted that increment first and paid it before switching
    dev = switched_near_an_increment()
    run(dev, [cmd(8 * 230, "REFab")])
    change = dev.ranks[0].mode_changes[0]
    assert change.switched == 230 and change.old_kind_paid == 2
    assert dev.debt(0) == 0 and dev.ranks[0].next_due == 255
    run(dev, [cmd(8 * 260, "REFsb", bank=0)])
    assert dev.violations == []


def test_new_kind_after_a_switch_near_an_increment():
    dev = switched_near_an_increment()
    run(dev, [cmd(8 * 260, "REFsb", bank=0)])
    assert dev.violations == [] and dev.debt(0) == 1
    run(dev, [cmd(8 * 300, "REFab")])
    assert rules(dev) == ["refresh_kind"]


def test_old_refresh_after_a_switch_away_from_an_increment():
    dev = device(ranks=1, T_REFI=100, T_REFISB=25)
    dev.postpone = 4
    dev.start_refresh(0)
    step_to(dev, 150)
    dev.set_refsb_mode(True, 150)
    run(dev, [cmd(8 * 160, "REFab"), cmd(8 * 230, "REFab")])
    assert rules(dev) == ["refresh_kind"]


def test_change_in_self_refresh_switches_after_the_srx_refresh():
    dev = device(ranks=1, T_REFI=40, T_REFISB=10, T_XS=16)
    dev.start_refresh(0)
    run(dev, [cmd(8 * 5, "REFab"), cmd(8 * 6, "SRE")])
    dev.set_refsb_mode(True, 50)
    rank = dev.ranks[0]
    assert rank.switch_pending and rank.mode_changes[0].in_self_refresh
    run(dev, [cmd(8 * 100, "SRX"), cmd(8 * 103, "REFab")])
    assert rank.refsb and rank.mode_changes[0].switched == 103
    run(dev, [cmd(8 * 113, "REFsb", bank=0)])
    assert dev.violations == []


def test_refab_in_refsb_mode_only_inside_a_recovery():
    dev = alert_device(rfms=2)
    dev.ranks = dev.ranks[:1]
    dev.rank_count = 1
    dev.refsb_mode = True
    dev.start_refresh(0)
    run(dev, hammer(dev, 40, 7))
    alert = dev.alerts[0]
    start = 8 * alert.cycle
    run(dev, [cmd(start + 80, "RFMab"), cmd(start + 280, "REFab"), cmd(start + 290, "RFMab")])
    run(dev, [cmd(alert.release, "REFab")])
    assert dev.violations == []
    run(dev, [act(alert.release + 16, bg=2), cmd(alert.release + 400, "PREab"),
              cmd(alert.release + 600, "REFab")])
    assert rules(dev) == ["refresh_kind"]


def test_first_refresh_starts_the_timer():
    dev = device(T_REFI=10)
    run(dev, [cmd(8 * 50, "REFab")])
    assert dev.ranks[0].refresh_started
    assert not dev.ranks[1].refresh_started
    assert dev.debt(0) == -1


# ECC lanes, storage and injection

def test_hsiao_columns():
    assert HSIAO_COLUMNS[:5] == [0x07, 0x0B, 0x0D, 0x0E, 0x13]
    assert HSIAO_COLUMNS[56:] == [0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E, 0x4F, 0x57]
    assert len(set(HSIAO_COLUMNS)) == 64


def test_ecc_lane_layout():
    assert encode_line(0) == 0
    lanes = encode_line(1 << (64 * 3 + 2))
    assert lanes == HSIAO_COLUMNS[2] << 48
    data = random.Random(3).getrandbits(512)
    lanes = encode_line(data)
    for k in range(8):
        assert (lanes >> (16 * k + 8)) & 0xFF == 0


@pytest.mark.parametrize("bit", [0, 63, 64 * 5 + 17, 511])
def test_single_data_bit_corrected(bit):
    data = random.Random(bit).getrandbits(512)
    status, syndrome, corrected = decode_line(data ^ (1 << bit), encode_line(data))
    assert status == "corrected"
    assert corrected == data
    assert syndrome == HSIAO_COLUMNS[bit % 64] << (8 * (bit // 64))


def test_check_bit_corrected_and_double_detected():
    data = random.Random(9).getrandbits(512)
    lanes = encode_line(data)
    status, syndrome, corrected = decode_line(data, lanes ^ (1 << (16 * 6 + 5)))
    assert (status, syndrome, corrected) == ("corrected", 0x20 << 48, data)
    status, syndrome, _ = decode_line(data ^ 0b11 << 128, lanes)
    assert status == "uncorrectable"
    assert syndrome == (HSIAO_COLUMNS[0] ^ HSIAO_COLUMNS[1]) << 16


def write_and_read(dev, phy, data, ecc, wrlat=4):
    """WR at cycle 10 with its data `wrlat` cycles later, then RD of the same line."""
    events = dev.step(5, (0, 0, 1, 2, 0x33, 0), None)
    phy.sample(5, events, 0)
    for cycle in range(6, 60):
        column = None
        if cycle == 12:
            column = (1, 0, 1, 2, 7, 0)
        elif cycle == 40:
            column = (0, 0, 1, 2, 7, 0)
        events = dev.step(cycle, None, column)
        write = cycle == 12 + wrlat
        phy.sample(cycle, events, int(write), data if write else 0, ecc if write else 0)
        returned = phy.drive(cycle)
        if returned[0]:
            return cycle, returned
    return None, None


def test_store_and_return_with_ecc_lanes():
    dev = device()
    phy = PhyModel(dev)
    data = random.Random(5).getrandbits(512)
    cycle, (valid, rd_data, rd_ecc, alert_n) = write_and_read(dev, phy, data, encode_line(data))
    assert cycle == 40 + phy.rdlat
    assert (valid, rd_data, rd_ecc, alert_n) == (1, data, encode_line(data), 1)
    assert dev.line(0, 1, 2, 0x33, 7).data == data
    assert phy.violations == [] and dev.violations == []


def test_injection_then_read():
    dev = device()
    phy = PhyModel(dev)
    data = random.Random(6).getrandbits(512)
    write_and_read(dev, phy, data, encode_line(data))
    dev.inject_error(0, 1, 2, 0x33, 7, data_bits=[200], check_bits=[(1, 3)])
    line = dev.line(0, 1, 2, 0x33, 7)
    assert line.data == data ^ (1 << 200)
    assert line.ecc == encode_line(data) ^ (1 << 19)
    assert decode_line(line.data, line.ecc)[0] == "corrected"


def test_wrong_ecc_lanes_flagged():
    dev = device()
    phy = PhyModel(dev)
    write_and_read(dev, phy, 5, encode_line(5) ^ (1 << 8))
    assert [violation.rule for violation in phy.violations] == ["wr_ecc"]


def test_write_data_alignment():
    dev = device()
    phy = PhyModel(dev)
    write_and_read(dev, phy, 5, encode_line(5), wrlat=5)
    found = {violation.rule for violation in phy.violations}
    assert found == {"wr_data_missing", "wr_valid_unexpected", "rd_before_write_data"}


def test_mrr_returns_mode_register_and_alert_delay():
    dev = device()
    phy = PhyModel(dev, phy_cfg=0x00030804)
    assert (phy.wrlat, phy.rdlat, phy.alert_lat) == (4, 8, 3)
    events = dev.step(10, (6, 0, 0, 0, 0x0D5A, 0), None)
    phy.sample(10, events, 0)
    events = dev.step(20, None, (2, 0, 0, 0, 0x0D, 0))
    phy.sample(20, events, 0)
    assert phy.drive(28) == (1, 0x5A, 0, 1)

    dev.alert_n = 0
    phy.sample(30, [], 0)
    assert phy.drive(33) == (0, None, None, 1)
    assert phy.drive(34) == (0, None, None, 0)


# Address map and register header

def test_address_map():
    address = (0x1234 << 19) | (1 << 18) | (2 << 16) | (0x2A << 10) | (5 << 7) | (1 << 6) | 0x11
    assert decode_address(address, "large", False) == (1, 1, 5, 2, 0x1234, 0x2A)
    assert decode_address(address, "large", True) == (1, 1, 5 ^ 4, 2 ^ 2, 0x1234, 0x2A)
    address = (0x0F0F << 17) | (3 << 15) | (0x15 << 9) | (6 << 6)
    assert decode_address(address, "small", False) == (0, 0, 6, 3, 0x0F0F, 0x15)
    assert log_address(1, 7, 3, 0xFFFF, 63) == (1 << 28) - 1


def test_register_header():
    assert REGS["CTRL"] == 0x0008
    assert REGS["QOS_ACT_COUNT"](7) == 0x0400 + 0x20 * 7 + 0x18
    assert REGS["ECC_CLEAR"](1) == 0x0860
    assert REGS["T_REFISB_RESET"] == 195
