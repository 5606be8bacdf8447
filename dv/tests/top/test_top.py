"""Top-level tests: each build is compiled once and every top_*.py module runs on it.

Test cases listed in known_failures.txt run as separate items marked as expected
failures, so the rest of their module still has to pass.
"""

import re
from pathlib import Path

import pytest

from common.vt_sim import REPO, read_filelist, run

HERE = Path(__file__).resolve().parent
MODULES = sorted(path.stem for path in HERE.glob("top_*.py"))
BUILDS = ("large", "small")
KNOWN_FAILURES = REPO / "dv" / "tests" / "known_failures.txt"


def known_failures():
    """Test ids (top/<build>/<module>::<case>) listed in known_failures.txt, with reasons."""
    known = {}
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            test_id, _, reason = line.partition(" ")
            known[test_id] = reason.strip()
    return known


KNOWN = known_failures()


def cocotb_cases(module):
    """Names of the cocotb tests of a module, in file order."""
    text = (HERE / f"{module}.py").read_text()
    return re.findall(r"@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", text)


def sources(build):
    checkers = sorted((REPO / "dv" / "checkers").glob("vt_*_chk.sv"))
    return read_filelist(f"rtl/vt_dmc_{build}.f") + checkers


def known_cases(build, module):
    return [case for case in cocotb_cases(module) if f"top/{build}/{module}::{case}" in KNOWN]


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("build", BUILDS)
def test_top(build, module):
    known = known_cases(build, module)
    cases = [case for case in cocotb_cases(module) if case not in known]
    assert cases or known, f"{module}: no cocotb test found"
    if cases:
        run(f"top_{build}", f"vt_dmc_{build}", sources(build), module,
            testcase=cases if known else None)


KNOWN_ITEMS = [
    pytest.param(test_id, marks=pytest.mark.xfail(reason=reason, strict=False), id=test_id)
    for test_id, reason in sorted(KNOWN.items()) if test_id.startswith("top/")
]


@pytest.mark.parametrize("test_id", KNOWN_ITEMS)
def test_top_known_failure(test_id):
    _, build, rest = test_id.split("/")
    module, case = rest.split("::")
    assert case in cocotb_cases(module), f"{test_id}: no such test"
    run(f"top_{build}", f"vt_dmc_{build}", sources(build), module, testcase=case)
