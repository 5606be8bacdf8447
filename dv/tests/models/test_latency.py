"""Latency histograms and their comparison, without a simulator."""

from tb.vt_latency import LatencyHistogram, compare, report


def test_bins_and_shares():
    histogram = LatencyHistogram([0, 5, 16, 17, 31, 32, 100], bin_width=16)
    assert dict(histogram.bins) == {0: 2, 1: 3, 2: 1, 6: 1}
    assert histogram.share(1) == 3 / 7
    assert histogram.share(4) == 0.0
    assert (histogram.minimum, histogram.maximum) == (0, 100)


def test_identical_histograms_differ_by_nothing():
    latencies = [20, 40, 41, 90, 91, 92]
    assert compare(LatencyHistogram(latencies, 16), LatencyHistogram(latencies, 16)) == (0.0, None)


def test_largest_difference_and_its_bin():
    first = LatencyHistogram([10] * 50 + [20] * 50, bin_width=16)
    second = LatencyHistogram([10] * 47 + [20] * 50 + [40] * 3, bin_width=16)
    difference, index = compare(first, second)
    assert abs(difference - 3.0) < 1e-9
    assert index in (0, 2)


def test_bin_missing_from_one_side_counts():
    first = LatencyHistogram([10] * 100, bin_width=8)
    second = LatencyHistogram([10] * 90 + [200] * 10, bin_width=8)
    difference, index = compare(first, second)
    assert abs(difference - 10.0) < 1e-9


def test_report_lists_each_bin_in_use():
    text = report([LatencyHistogram([10, 40], 16), LatencyHistogram([10, 10], 16)], ["idle", "hammer"])
    lines = text.splitlines()
    assert lines[1].startswith("0-15") and lines[2].startswith("32-47")
    assert lines[-1].split() == ["count", "2", "2"]
