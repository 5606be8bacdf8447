"""Top-level tests: each build is compiled once and every case of every top_*.py module runs on it,
except a case marked for the other build.

Cases listed in known_failures.txt run as expected failures.
"""

import re
from pathlib import Path

import pytest

from common.vt_sim import REPO, read_filelist, run
from tb.vt_cases import listed_seeds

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


# A case decorated with @only_on("large") (tb.vt_env) becomes an item of that
# build alone. It fails if it is run on the other build anyway. A case
# decorated with @seeded("<file>") (tb.vt_cases) becomes one item
# <name>_<seed> per seed of that file in dv/tests/cases.
CASE = re.compile(r'@(?:cocotb\.test\([^)]*\)|seeded\("([\w.]+)"\))\s*\n'
                  r'(?:@only_on\("(\w+)"\)\s*\n)?async def (\w+)')


def cocotb_cases(module):
    """(build or None, name) of the cocotb tests of a module, in file order."""
    text = (HERE / f"{module}.py").read_text()
    cases = []
    for case_file, build, name in CASE.findall(text):
        names = [f"{name}_{seed}" for seed in listed_seeds(case_file)] if case_file else [name]
        cases += [(build or None, each) for each in names]
    return cases


# The testbench reaches only the top-level ports, so the rest of the design
# stays private and Verilator can optimize it. The model code is compiled in
# twelve parts at once because the large build is the first thing its cases wait for.
BUILD_ARGS = ["--no-public-flat-rw", str(REPO / "dv" / "common" / "vt_top.vlt"), "--output-groups", "12"]


def sources(build):
    checkers = sorted((REPO / "dv" / "checkers").glob("vt_*_chk.sv"))
    return read_filelist(f"rtl/vt_dmc_{build}.f") + checkers


# One pytest item per cocotb case, so the cases of a module spread over the
# workers. The large build goes first because its cases run longest.
CASES = [(build, module, case) for build in BUILDS for module in MODULES
         for only, case in cocotb_cases(module) if only in (None, build)]


def case_param(build, module, case):
    test_id = f"top/{build}/{module}::{case}"
    marks = []
    if test_id in KNOWN:
        marks.append(pytest.mark.xfail(reason=KNOWN[test_id], strict=False))
    return pytest.param(build, module, case, marks=marks, id=test_id)


def test_known_failures_exist():
    listed = {test_id for test_id in KNOWN if test_id.startswith("top/")}
    present = {f"top/{build}/{module}::{case}" for build, module, case in CASES}
    assert listed <= present, f"known failures that are no test: {sorted(listed - present)}"


@pytest.mark.parametrize("build,module,case", [case_param(*item) for item in CASES])
def test_top(build, module, case):
    run(f"top_{build}", f"vt_dmc_{build}", sources(build), module, testcase=case, build_args=BUILD_ARGS)
