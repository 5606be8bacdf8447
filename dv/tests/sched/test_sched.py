"""Build vt_sched with its checkers in both builds and run the scheduler tests."""

import os
from pathlib import Path

import pytest

from tests.sched.sched_bench import bench_run


@pytest.mark.parametrize("build", ["large", "small"])
def test_sched(build):
    # VT_SCHED_TEST picks one cocotb test, for debugging
    bench_run("sched", build, "sched_tests", Path(__file__).resolve().parent,
              testcase=os.environ.get("VT_SCHED_TEST"))


@pytest.mark.parametrize("build", ["large", "small"])
def test_turn(build):
    bench_run("sched", build, "turn_tests", Path(__file__).resolve().parent,
              testcase=os.environ.get("VT_SCHED_TEST"))


@pytest.mark.parametrize("build", ["large", "small"])
def test_drain(build):
    bench_run("sched", build, "drain_tests", Path(__file__).resolve().parent,
              testcase=os.environ.get("VT_SCHED_TEST"))


@pytest.mark.parametrize("build", ["large", "small"])
def test_resv(build):
    bench_run("sched", build, "resv_tests", Path(__file__).resolve().parent,
              testcase=os.environ.get("VT_SCHED_TEST"))
