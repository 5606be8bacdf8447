"""Build vt_sched with the slot engine and its checkers in both builds and run the timing-safe tests."""

import os
from pathlib import Path

import pytest

from tests.sched.sched_bench import bench_run


@pytest.mark.parametrize("build", ["large", "small"])
def test_safe(build):
    bench_run("safe", build, "safe_tests", Path(__file__).resolve().parent, checkers=["dv/checkers/vt_safe_chk.sv"],
              testcase=os.environ.get("VT_SAFE_TEST"))
