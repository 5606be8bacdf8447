"""Puts dv/ on the import path of every pytest file and orders the items for the workers."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

# Top-level modules whose cases run longest, longest first
LONG_TOP = ("top_safe::", "top_abo::", "top_random::", "top_latency::", "top_qos::", "top_review::",
            "top_perf::", "top_power::", "top_commit::", "top_ecc::")

# Unit benches with the longest compile and run, longest first
LONG_UNITS = ("tests/sched/", "tests/safe/", "tests/rdret/", "tests/qos/", "tests/actgov/", "tests/tcheck/")


def rank(nodeid, parts):
    for index, part in enumerate(parts):
        if part in nodeid:
            return index
    return len(parts)


def pytest_collection_modifyitems(items):
    large = sorted((item for item in items if "test_top[top/large/" in item.nodeid),
                   key=lambda item: rank(item.nodeid, LONG_TOP))
    small = sorted((item for item in items if "test_top[top/small/" in item.nodeid),
                   key=lambda item: rank(item.nodeid, LONG_TOP))
    top = set(large) | set(small)
    units = sorted((item for item in items if item not in top and "/tests/models/" not in str(item.path)
                    and item.name != "test_known_failures_exist"),
                   key=lambda item: rank(item.nodeid, LONG_UNITS))
    rest = [item for item in items if item not in top and item not in units]

    # The first item of a build compiles it and the workers that get the
    # build's other items wait for that. Both top-level builds start at once,
    # the unit benches fill the other workers meanwhile, and the long
    # top-level cases follow as soon as their build is there.
    items[:] = large[:2] + small[:2] + units + large[2:] + small[2:] + rest
