"""Top-level tests: each build is compiled once and every case of every top_*.py module runs on it,
except a case marked for the other build.

A case listed in known_failures.txt is an expected failure only while its failure matches the
pattern given with it. Any other failure of the case fails the item.
"""

import re
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

from common.vt_sim import BUILD, REPO, read_filelist, run
from tb.vt_cases import listed_seeds

HERE = Path(__file__).resolve().parent
MODULES = sorted(path.stem for path in HERE.glob("top_*.py"))
BUILDS = ("large", "small")
KNOWN_FAILURES = REPO / "dv" / "tests" / "known_failures.txt"


# One case per line: test id, a pattern between slashes, the reason. The
# pattern must match the whole of "<exception type>: <message>" of the
# failure. A slash inside the pattern is written as \/.
KNOWN_LINE = re.compile(r"(\S+)\s+/((?:[^/\\]|\\.)+)/\s+(\S.*)")


class KnownFailure(Exception):
    """The listed miss of a known failure, the one exception its xfail mark accepts."""


def known_failures():
    """{test id: (pattern, reason)} of known_failures.txt. A line that does not parse fails collection."""
    known = {}
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_LINE.fullmatch(line)
        if match is None:
            raise ValueError(f"known_failures.txt line {number}: no /pattern/ and reason after the test id")
        test_id, pattern, reason = match.groups()
        if test_id in known:
            raise ValueError(f"known_failures.txt line {number}: {test_id} listed twice")
        known[test_id] = (re.compile(pattern), reason)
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
        marks.append(pytest.mark.xfail(reason=KNOWN[test_id][1], raises=KnownFailure, strict=False))
    return pytest.param(build, module, case, marks=marks, id=test_id)


def test_known_failures_exist():
    listed = {test_id for test_id in KNOWN if test_id.startswith("top/")}
    present = {f"top/{build}/{module}::{case}" for build, module, case in CASES}
    assert listed <= present, f"known failures that are no test: {sorted(listed - present)}"


def failure_message(build, case, since, output):
    """"<type>: <message>" of the failed cocotb test, from its results file and the simulator's output."""
    folder = BUILD / f"top_{build}" / f"run_{case}"
    results = [path for path in folder.glob("*.xml") if path.stat().st_mtime >= since]
    found = []
    for path in results:
        for testcase in ElementTree.parse(path).getroot().iter("testcase"):
            for element in list(testcase.iter("failure")) + list(testcase.iter("error")):
                # Drop the explanation that assertion rewriting appends
                message = element.get("message", "").split("\nassert ", 1)[0]
                found.append(f"{element.get('type', element.tag)}: {message}")
    if not results:
        found.append("RuntimeError: no results file, the simulation ended abnormally")

    # A checker assertion or $fatal stops the simulator, and cocotb only says
    # that it ended early, so the simulator's own error lines are added
    found += [line.strip() for line in output.splitlines() if "%Error" in line or "%Fatal" in line]
    return "\n".join(found)


@pytest.mark.parametrize("build,module,case", [case_param(*item) for item in CASES])
def test_top(build, module, case, capfd):
    since = time.time() - 1
    try:
        run(f"top_{build}", f"vt_dmc_{build}", sources(build), module, testcase=case, build_args=BUILD_ARGS)
    except (AssertionError, RuntimeError, SystemExit) as failure:
        output = capfd.readouterr()
        print(output.out, end="")
        print(output.err, end="", file=sys.stderr)
        message = failure_message(build, case, since, output.out + output.err)
        test_id = f"top/{build}/{module}::{case}"
        if test_id not in KNOWN:
            raise AssertionError(message) from failure
        pattern, _ = KNOWN[test_id]
        if pattern.fullmatch(message):
            raise KnownFailure(message) from failure
        raise AssertionError(f"{test_id} failed on something other than its listed miss "
                             f"/{pattern.pattern}/:\n{message}") from failure
