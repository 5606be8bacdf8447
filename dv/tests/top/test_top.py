"""Top-level tests: each build is compiled once and every top_*.py module runs on it."""

from pathlib import Path

import pytest

from common.vt_sim import REPO, read_filelist, run

HERE = Path(__file__).resolve().parent
MODULES = sorted(path.stem for path in HERE.glob("top_*.py"))
BUILDS = ("large", "small")
KNOWN_FAILURES = REPO / "dv" / "tests" / "known_failures.txt"


def known_failures():
    """Test ids listed in known_failures.txt, each with its reason."""
    known = {}
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            test_id, _, reason = line.partition(" ")
            known[test_id] = reason.strip()
    return known


def sources(build):
    checkers = sorted((REPO / "dv" / "checkers").glob("vt_*_chk.sv"))
    return read_filelist(f"rtl/vt_dmc_{build}.f") + checkers


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("build", BUILDS)
def test_top(build, module, request):
    reason = known_failures().get(f"top/{build}/{module}")
    if reason is not None:
        request.applymarker(pytest.mark.xfail(reason=reason, strict=False))
    run(f"top_{build}", f"vt_dmc_{build}", sources(build), module)
