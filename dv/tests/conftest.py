"""Puts dv/ on the import path of every pytest file and starts the long tests first."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

# Node id parts in the order their items start, as measured: the large
# build's top-level cases, the timing checker and scheduler unit tests,
# then the small build's top-level cases. Everything else follows.
LONG_FIRST = (
    "test_top[top/large/",
    "tests/tcheck/",
    "tests/sched/",
    "test_top[top/small/",
)


def run_order(item):
    for rank, part in enumerate(LONG_FIRST):
        if part in item.nodeid:
            return rank
    return len(LONG_FIRST)


def pytest_collection_modifyitems(items):
    # A worker that is handed the longest items early leaves no long item for
    # the end of the run, when the other workers would have nothing to take.
    items.sort(key=run_order)
