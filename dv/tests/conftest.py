"""Puts dv/ on the import path of every pytest file and starts the long tests first."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))


def run_order(item):
    """Top-level cases of the large build, then of the small build, then the rest."""
    name = item.nodeid
    if "test_top.py::test_top[top/large/" in name:
        return 0
    if "test_top.py::test_top[top/small/" in name:
        return 1
    return 2


def pytest_collection_modifyitems(items):
    # A worker that is handed the longest cases early leaves no long case for
    # the end of the run, when the other workers would have nothing to take.
    items.sort(key=run_order)
