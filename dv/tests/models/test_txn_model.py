"""Tests of the transaction model: address map, burst shapes, visibility and responses."""

import random

import pytest

from tb.vt_model import (FULL_LINE, LINE_BYTES, AddressMap, BurstType, ModelError, Resp,
                         TransactionModel, burst_beats, line_accesses)

BUILD_NAMES = ("large", "small")


def line_data(value):
    return bytes([value]) * LINE_BYTES


def beat_word(data, first):
    """R data word carrying `data` from byte address `first` on its lanes."""
    word = 0
    for index, value in enumerate(data):
        word |= value << (8 * ((first + index) % 32))
    return word


def read_line(model, port, ident, address, data, response=Resp.OKAY):
    """Feed both beats of a one-line read returning `data`, expecting no model error."""
    model.read_beat(port, ident, beat_word(data[:32], address), response, False)
    return model.read_beat(port, ident, beat_word(data[32:], address + 32), response, True)


def write_line(model, port, ident, address, data, strobes=None):
    return model.write_issued(port, ident, address, 2, 5, BurstType.INCR, data, strobes)


# Address map

@pytest.mark.parametrize("build", BUILD_NAMES)
@pytest.mark.parametrize("hashing", (False, True))
def test_map_round_trip(build, hashing):
    amap = AddressMap(build, hashing)
    rng = random.Random(f"round-trip-{build}-{hashing}")
    top = amap.fields["top"]
    for _ in range(20000):
        address = rng.randrange(1 << top)
        assert amap.encode(amap.decode(address)) == address


@pytest.mark.parametrize("build", BUILD_NAMES)
@pytest.mark.parametrize("hashing", (False, True))
def test_map_is_a_bijection_over_lines(build, hashing):
    amap = AddressMap(build, hashing)
    seen = set()
    # Every bit below the row plus the five row bits used by the hash
    top_below_row = amap.fields["row"][0]
    for line in range(1 << (top_below_row + 5 - 6)):
        location = amap.decode(line << 6)
        key = (location.subchannel, location.rank, location.bank_group, location.bank,
               location.row, location.column)
        assert key not in seen
        seen.add(key)


def test_map_fields_large():
    amap = AddressMap("large", hashing=False)
    location = amap.decode((1 << 6) | (5 << 7) | (33 << 10) | (2 << 16) | (1 << 18)
                           | (0x1234 << 19) | 7)
    assert (location.subchannel, location.bank_group, location.column, location.bank,
            location.rank, location.row, location.offset) == (1, 5, 33, 2, 1, 0x1234, 7)


def test_map_fields_small():
    amap = AddressMap("small", hashing=False)
    location = amap.decode((6 << 6) | (17 << 9) | (3 << 15) | (0xBEEF << 17))
    assert (location.subchannel, location.rank, location.bank_group, location.column,
            location.bank, location.row) == (0, 0, 6, 17, 3, 0xBEEF)


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_hash_xors_row_bits(build):
    plain = AddressMap(build, hashing=False)
    hashed = AddressMap(build, hashing=True)
    rng = random.Random(f"hash-{build}")
    for _ in range(2000):
        address = rng.randrange(1 << plain.fields["top"])
        a = plain.decode(address)
        b = hashed.decode(address)
        assert b.bank_group == a.bank_group ^ (a.row & 7)
        assert b.bank == a.bank ^ ((a.row >> 3) & 3)
        assert (b.row, b.column, b.rank, b.subchannel) == (a.row, a.column, a.rank, a.subchannel)


def test_sequential_lines_alternate_subchannel_then_bank_group():
    amap = AddressMap("large", hashing=False)
    locations = [amap.decode(line * LINE_BYTES) for line in range(16)]
    assert [l.subchannel for l in locations[:4]] == [0, 1, 0, 1]
    assert [l.bank_group for l in locations[:16:2]] == list(range(8))
    assert len({l.row for l in locations}) == 1


def test_aim_at_bank_and_row():
    amap = AddressMap("large", hashing=True)
    address = amap.address(subchannel=1, rank=1, bank_group=6, bank=2, row=0x3FF, column=9)
    location = amap.decode(address)
    assert (location.subchannel, location.rank, location.bank_group, location.bank,
            location.row, location.column) == (1, 1, 6, 2, 0x3FF, 9)
    assert location.bank_index == (1 << 5) | (6 << 2) | 2


def test_small_build_has_no_rank_or_subchannel():
    amap = AddressMap("small")
    with pytest.raises(ValueError):
        amap.address(rank=1)


def test_ecc_log_address_layout():
    amap = AddressMap("large", hashing=False)
    location = amap.decode(amap.address(rank=1, bank_group=3, bank=1, row=0xABCD, column=5))
    assert location.ecc_log_address == (1 << 27) | (3 << 24) | (1 << 22) | (0xABCD << 6) | 5


# Burst shapes

def test_incr_unaligned_first_beat():
    assert burst_beats(0x103, 3, 2, BurstType.INCR) == [(0x103, 1), (0x104, 4), (0x108, 4)]


def test_wrap_visits_lines_in_beat_order():
    beats = burst_beats(0x60, 4, 5, BurstType.WRAP)
    assert beats == [(0x60, 32), (0x00, 32), (0x20, 32), (0x40, 32)]
    lines = [a.line for a in line_accesses(beats, fixed=False)]
    assert lines == [0x40, 0x00, 0x40]


def test_read_wrap_inside_a_line_is_two_requests():
    beats = burst_beats(0x20, 2, 5, BurstType.WRAP)
    assert beats == [(0x20, 32), (0x00, 32)]
    assert len(line_accesses(beats, fixed=False)) == 2
    assert len(line_accesses(beats, fixed=False, write=True)) == 1


def test_write_revisiting_a_line_is_one_staged_line():
    beats = burst_beats(0x60, 4, 5, BurstType.WRAP)
    accesses = line_accesses(beats, fixed=False, write=True)
    assert [(a.line, a.beats) for a in accesses] == [(0x40, [0, 3]), (0x00, [1, 2])]


def test_wrap_needs_aligned_start():
    with pytest.raises(ValueError):
        burst_beats(0x61, 4, 5, BurstType.WRAP)


def test_fixed_repeats_address():
    beats = burst_beats(0x45, 3, 2, BurstType.FIXED)
    assert beats == [(0x45, 3)] * 3
    assert len(line_accesses(beats, fixed=True)) == 3


def test_incr_crossing_4k_goes_on_in_address_order():
    beats = burst_beats(0xFE0, 4, 5, BurstType.INCR)
    assert [first for first, _ in beats] == [0xFE0, 0x1000, 0x1020, 0x1040]


# Visibility

def test_read_after_b_sees_the_write():
    model = TransactionModel("large")
    write = write_line(model, 0, 1, 0x1000, line_data(0x11))
    model.write_response(0, 1, Resp.OKAY)
    model.read_issued(1, 2, 0x1000, 2, 5, BurstType.INCR)
    assert read_line(model, 1, 2, 0x1000, line_data(0x11)) is not None
    assert write.response == Resp.OKAY


def test_read_after_b_rejects_older_data():
    model = TransactionModel("large")
    model.preload(0x1000, line_data(0x22))
    write_line(model, 0, 1, 0x1000, line_data(0x11))
    model.write_response(0, 1, Resp.OKAY)
    model.read_issued(1, 2, 0x1000, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        read_line(model, 1, 2, 0x1000, line_data(0x22))


def test_write_in_flight_may_or_may_not_be_seen():
    for seen in (0x22, 0x11):
        model = TransactionModel("large")
        model.preload(0x1000, line_data(0x22))
        write_line(model, 0, 1, 0x1000, line_data(0x11))
        model.read_issued(1, 2, 0x1000, 2, 5, BurstType.INCR)
        read_line(model, 1, 2, 0x1000, line_data(seen))
        model.write_response(0, 1, Resp.OKAY)


def test_write_issued_after_read_data_is_never_seen():
    model = TransactionModel("large")
    model.preload(0x1000, line_data(0x22))
    model.read_issued(1, 2, 0x1000, 2, 5, BurstType.INCR)
    model.read_beat(1, 2, beat_word(line_data(0x22)[:32], 0x1000), Resp.OKAY, False)
    write_line(model, 0, 1, 0x1000, line_data(0x11))
    with pytest.raises(ModelError):
        model.read_beat(1, 2, beat_word(line_data(0x11)[32:], 0x1020), Resp.OKAY, True)


def test_two_overlapping_committed_writes_are_both_possible():
    for seen in (0x11, 0x33):
        model = TransactionModel("large")
        write_line(model, 0, 1, 0x1000, line_data(0x11))
        write_line(model, 1, 1, 0x1000, line_data(0x33))
        model.write_response(0, 1, Resp.OKAY)
        model.write_response(1, 1, Resp.OKAY)
        model.read_issued(2, 0, 0x1000, 2, 5, BurstType.INCR)
        read_line(model, 2, 0, 0x1000, line_data(seen))


def test_write_sent_after_b_supersedes():
    model = TransactionModel("large")
    write_line(model, 0, 1, 0x1000, line_data(0x11))
    model.write_response(0, 1, Resp.OKAY)
    write_line(model, 1, 1, 0x1000, line_data(0x33))
    model.write_response(1, 1, Resp.OKAY)
    model.read_issued(2, 0, 0x1000, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        read_line(model, 2, 0, 0x1000, line_data(0x11))


def test_same_id_writes_keep_their_order():
    model = TransactionModel("large")
    write_line(model, 0, 4, 0x1000, line_data(0x11))
    write_line(model, 0, 4, 0x1000, line_data(0x33))
    model.write_response(0, 4, Resp.OKAY)
    model.write_response(0, 4, Resp.OKAY)
    model.read_issued(2, 0, 0x1000, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        read_line(model, 2, 0, 0x1000, line_data(0x11))


def test_one_port_admits_writes_in_aw_order():
    model = TransactionModel("large")
    write_line(model, 0, 4, 0x1000, line_data(0x11))
    write_line(model, 0, 7, 0x1000, line_data(0x33))
    model.write_response(0, 4, Resp.OKAY)
    model.write_response(0, 7, Resp.OKAY)
    model.read_issued(2, 0, 0x1000, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        read_line(model, 2, 0, 0x1000, line_data(0x11))


def test_b_follows_aw_order_across_ids():
    model = TransactionModel("large")
    write_line(model, 0, 4, 0x1000, line_data(0x11))
    write_line(model, 0, 7, 0x2000, line_data(0x33))
    with pytest.raises(ModelError):
        model.write_response(0, 7, Resp.OKAY)


def test_partial_write_merges_bytes():
    model = TransactionModel("large")
    model.preload(0x2000, line_data(0xAA))
    strobes = [int(i % 2 == 0) for i in range(LINE_BYTES)]
    write_line(model, 0, 0, 0x2000, line_data(0x55), strobes)
    model.write_response(0, 0, Resp.OKAY)
    model.read_issued(0, 0, 0x2000, 2, 5, BurstType.INCR)
    expected = bytes(0x55 if i % 2 == 0 else 0xAA for i in range(LINE_BYTES))
    read_line(model, 0, 0, 0x2000, expected)


def test_unwritten_bytes_may_hold_anything():
    model = TransactionModel("small")
    model.read_issued(0, 0, 0x40, 2, 5, BurstType.INCR)
    read_line(model, 0, 0, 0x40, bytes(range(64)))


def test_narrow_read_checks_only_its_lanes():
    model = TransactionModel("large")
    model.preload(0x3000, bytes(range(64)))
    model.read_issued(0, 0, 0x3005, 1, 1, BurstType.INCR)
    word = 0x5 << 40 | 0xFF
    assert model.read_beat(0, 0, word | (0x05 << (8 * 5)), Resp.OKAY, True) is not None


def test_fixed_write_last_beat_wins():
    model = TransactionModel("large")
    model.preload(0x4000, line_data(0))
    model.write_issued(0, 0, 0x4010, 3, 0, BurstType.FIXED, bytes([1, 2, 3]))
    model.write_response(0, 0, Resp.OKAY)
    model.read_issued(0, 0, 0x4010, 1, 0, BurstType.INCR)
    with pytest.raises(ModelError):
        model.read_beat(0, 0, 2 << (8 * 0x10), Resp.OKAY, True)


def test_pruning_keeps_data_for_outstanding_reads():
    model = TransactionModel("large")
    model.preload(0x1000, line_data(0x01))
    model.read_issued(3, 0, 0x1000, 2, 5, BurstType.INCR)
    for value in range(2, 12):
        write_line(model, 0, 0, 0x1000, line_data(value))
        model.write_response(0, 0, Resp.OKAY)
    read_line(model, 3, 0, 0x1000, line_data(0x01))
    assert len(model.lines[0x1000]) == 1


# Responses

def test_decerr_above_capacity_and_must_be_zero():
    model = TransactionModel("small")
    model.read_issued(0, 0, 8 << 30, 2, 5, BurstType.INCR)
    read_line(model, 0, 0, 8 << 30, line_data(0), Resp.DECERR)
    model.read_issued(0, 0, 1 << 39, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        read_line(model, 0, 0, 1 << 39, line_data(0), Resp.OKAY)


def test_capacity_register_lowers_the_limit():
    model = TransactionModel("large", capacity_mb=1)
    assert model.decodes_error(1 << 20)
    assert not model.decodes_error((1 << 20) - LINE_BYTES)
    model.capacity_mb = 1 << 19
    assert model.decodes_error(32 << 30)
    assert not model.decodes_error((32 << 30) - LINE_BYTES)


def test_decerr_per_line_in_a_burst():
    model = TransactionModel("large", capacity_mb=1)
    end = 1 << 20
    model.preload(end - LINE_BYTES, line_data(7))
    model.read_issued(0, 0, end - LINE_BYTES, 4, 5, BurstType.INCR)
    model.read_beat(0, 0, beat_word(line_data(7)[:32], 0), Resp.OKAY, False)
    model.read_beat(0, 0, beat_word(line_data(7)[32:], 0), Resp.OKAY, False)
    model.read_beat(0, 0, 0, Resp.DECERR, False)
    model.read_beat(0, 0, 0, Resp.DECERR, True)


def test_write_burst_decerr_wins_over_slverr():
    model = TransactionModel("large", capacity_mb=1)
    end = 1 << 20
    model.preload(end - LINE_BYTES, line_data(7))
    model.poison(end - LINE_BYTES)
    strobes = [1] * 32 + [0] * 32 + [1] * 64
    write = model.write_issued(0, 0, end - LINE_BYTES, 4, 5, BurstType.INCR, bytes(128), strobes)
    assert write.response == Resp.DECERR
    with pytest.raises(ModelError):
        model.write_response(0, 0, Resp.SLVERR)


def test_uncorrectable_partial_write_is_dropped():
    model = TransactionModel("large")
    model.preload(0x5000, line_data(0x77))
    model.poison(0x5000)
    strobes = [1] * 8 + [0] * 56
    write = write_line(model, 0, 0, 0x5000, line_data(0x12), strobes)
    assert write.response == Resp.SLVERR
    model.write_response(0, 0, Resp.SLVERR)
    model.read_issued(0, 0, 0x5000, 2, 5, BurstType.INCR)
    read_line(model, 0, 0, 0x5000, line_data(0), Resp.SLVERR)


def test_full_write_clears_uncorrectable_line():
    model = TransactionModel("large")
    model.preload(0x5000, line_data(0x77))
    model.poison(0x5000)
    write_line(model, 0, 0, 0x5000, line_data(0x12))
    model.write_response(0, 0, Resp.OKAY)
    model.read_issued(0, 0, 0x5000, 2, 5, BurstType.INCR)
    read_line(model, 0, 0, 0x5000, line_data(0x12))


def test_no_strobe_line_is_okay_and_touches_nothing():
    model = TransactionModel("large")
    write = write_line(model, 0, 0, 0x6000, line_data(1), [0] * LINE_BYTES)
    assert write.response == Resp.OKAY and not write.versions


def test_exclusive_write_gets_okay():
    model = TransactionModel("large")
    write = model.write_issued(0, 0, 0x40, 2, 5, BurstType.INCR, line_data(3), lock=True)
    with pytest.raises(ModelError):
        model.write_response(0, 0, Resp.EXOKAY)
    assert write.response == Resp.OKAY


def test_full_line_mask_from_two_beats():
    model = TransactionModel("large")
    write = write_line(model, 0, 0, 0x80, line_data(5))
    assert write.accesses[0].mask == FULL_LINE


# Order

def test_rid_without_read_fails():
    model = TransactionModel("large")
    with pytest.raises(ModelError):
        model.read_beat(0, 3, 0, Resp.OKAY, True)


def test_same_id_reads_return_in_order():
    model = TransactionModel("large")
    model.preload(0x0, line_data(1))
    model.preload(0x40, line_data(2))
    model.read_issued(0, 5, 0x0, 2, 5, BurstType.INCR)
    model.read_issued(0, 5, 0x40, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        read_line(model, 0, 5, 0x40, line_data(2))


def test_other_ids_interleave_only_between_lines():
    model = TransactionModel("large")
    model.preload(0x0, bytes(range(64)) * 2)
    model.read_issued(0, 1, 0x0, 4, 5, BurstType.INCR)
    model.read_issued(0, 2, 0x40, 2, 5, BurstType.INCR)
    data = bytes(range(64)) * 2
    model.read_beat(0, 1, beat_word(data[0:32], 0), Resp.OKAY, False)
    model.read_beat(0, 1, beat_word(data[32:64], 32), Resp.OKAY, False)
    read_line(model, 0, 2, 0x40, data[64:])
    model.read_beat(0, 1, beat_word(data[64:96], 64), Resp.OKAY, False)
    with pytest.raises(ModelError):
        model.read_beat(0, 2, 0, Resp.OKAY, True)


def test_interleave_inside_a_line_fails():
    model = TransactionModel("large")
    model.preload(0x0, bytes(128))
    model.read_issued(0, 1, 0x0, 2, 5, BurstType.INCR)
    model.read_issued(0, 2, 0x40, 2, 5, BurstType.INCR)
    model.read_beat(0, 1, 0, Resp.OKAY, False)
    with pytest.raises(ModelError):
        model.read_beat(0, 2, 0, Resp.OKAY, False)


def test_rlast_must_mark_the_last_beat():
    model = TransactionModel("large")
    model.preload(0x0, bytes(64))
    model.read_issued(0, 1, 0x0, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        model.read_beat(0, 1, 0, Resp.OKAY, True)


def test_missing_response_is_reported():
    model = TransactionModel("large")
    model.read_issued(0, 1, 0x0, 2, 5, BurstType.INCR)
    with pytest.raises(ModelError):
        model.check_idle()


def test_latency_and_bytes_are_counted():
    model = TransactionModel("large")
    model.preload(0x0, bytes(64))
    model.read_issued(2, 1, 0x0, 2, 5, BurstType.INCR, cycle=10)
    model.read_beat(2, 1, 0, Resp.OKAY, False, cycle=40)
    model.read_beat(2, 1, 0, Resp.OKAY, True, cycle=41)
    stats = model.stats[2]
    assert (stats.reads, stats.read_bytes, stats.read_latency.maximum) == (1, 64, 31)
