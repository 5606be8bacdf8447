"""Puts dv/ on the import path of every pytest file and orders the items for the workers."""

import os
import shutil
import sys
from itertools import zip_longest
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common.vt_sim import BUILD, COVERAGE, coverage_folder  # noqa: E402

# Call durations of a full run, in seconds, written by the hook below to
# BUILD/durations.txt. Refresh this copy (sort -rn, last figure of each item)
# after tests are added or become slower.
DURATIONS = Path(__file__).resolve().parent / "durations.txt"


def read_durations():
    seconds = {}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines():
            value, _, nodeid = line.partition(" ")
            seconds[nodeid] = float(value)
    return seconds


def simulates(item):
    return "/tests/models/" not in str(item.path) and item.name != "test_known_failures_exist"


def pytest_configure(config):
    config.addinivalue_line("markers", "simulation: runs a Verilator simulation and writes coverage data")


def pytest_collection_modifyitems(config, items):
    seconds = read_durations()
    # An item we have no figure for is taken as longer than any other, so a
    # new long module never starts last and holds up the whole run. Such
    # items go in the order of the same item on the other build, if known.
    longest = max(seconds.values(), default=0.0) + 1.0

    def duration(item):
        if item.nodeid in seconds:
            return seconds[item.nodeid]
        twin = item.nodeid.replace("large", "\0").replace("small", "large").replace("\0", "small")
        return longest + seconds.get(twin, 0.0)

    simulations = [item for item in items if simulates(item)]
    for item in simulations:
        item.add_marker("simulation")
    rest = [item for item in items if not simulates(item)]

    # The first item of a build compiles it and the workers that get the
    # build's other items wait for that. Both top-level builds start at once,
    # the unit benches fill the other workers meanwhile, longest first, and
    # the top-level cases of both builds follow, longest first. The first
    # items alternate between the builds, so that two workers (a 2-core
    # machine) compile both builds rather than wait on the large one.
    top = [item for item in simulations if "test_top[" in item.nodeid]
    heads = [sorted((item for item in top if f"top/{build}/" in item.nodeid), key=duration, reverse=True)[:2]
             for build in ("large", "small")]
    first = [item for pair in zip_longest(*heads) for item in pair if item is not None]
    units = sorted((item for item in simulations if item not in top), key=duration, reverse=True)
    cases = sorted((item for item in top if item not in first), key=duration, reverse=True)
    items[:] = first + units + cases + rest


def pytest_runtest_setup(item):
    if COVERAGE and simulates(item):
        shutil.rmtree(coverage_folder(item.nodeid), ignore_errors=True)


def pytest_runtest_logreport(report):
    # Only the controller writes, as each item ends, so a run that is stopped
    # early still leaves the figures of the items it finished
    if report.when == "call" and not os.environ.get("PYTEST_XDIST_WORKER"):
        BUILD.mkdir(parents=True, exist_ok=True)
        with open(BUILD / "durations.txt", "a") as log:
            log.write(f"{report.duration:.1f} {report.nodeid}\n")
