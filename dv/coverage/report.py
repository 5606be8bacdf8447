"""Merged line and branch coverage of rtl/ and the test plan's cover points, for make coverage."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
KNOWN_FAILURES = REPO / "dv" / "tests" / "known_failures.txt"
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.txt"
PLAN = REPO / "doc" / "test_plan.rst"
TARGET = 90.0
KINDS = ("line", "branch")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def expected_items(python):
    """Node ids of every simulating pytest item of the full suite."""
    command = [python, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider", "-m", "simulation",
               "dv/tests"]
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
    items = [line for line in result.stdout.splitlines() if "::" in line]
    if result.returncode != 0 or not items:
        sys.exit(f"coverage: collecting the tests failed\n{result.stdout}{result.stderr}")
    return items


def run_files(items, folder_of):
    """The .dat and coverage.yml files of every item, and every run whose data is missing."""
    dats, ymls, missing = [], [], []
    for nodeid in items:
        folder = folder_of(nodeid)
        runs = sorted(folder.glob("*.expected"))
        if not runs:
            missing.append(f"{nodeid}: never run")
        for run in runs:
            if run.with_suffix(".dat").exists():
                dats.append(run.with_suffix(".dat"))
            else:
                missing.append(f"{nodeid}: no {run.with_suffix('.dat').name}")
            if "test_top[" in nodeid:
                if run.with_suffix(".yml").exists():
                    ymls.append(run.with_suffix(".yml"))
                else:
                    missing.append(f"{nodeid}: no {run.with_suffix('.yml').name}")
    return dats, ymls, missing


def read_points(path):
    """Hit counts of the rtl/ line and branch points, summed over instances and builds."""
    hits = defaultdict(int)
    for text in path.read_text().splitlines():
        match = POINT.match(text)
        if not match:
            continue
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        if fields.get("t") not in KINDS:
            continue
        source = Path(fields["f"])
        if source.is_absolute():
            try:
                source = source.resolve().relative_to(REPO)
            except ValueError:
                continue
        if source.parts[0] != "rtl":
            continue
        key = (str(source), int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        hits[key] += int(match.group(2))
    return hits


def read_exclusions():
    """(file, line, comment) -> reason, from lines of file:line, point comment and reason."""
    exclusions = {}
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or ":" not in fields[0]:
            sys.exit(f"{EXCLUSIONS}:{number}: expected file:line, point and reason")
        source, line = fields[0].rsplit(":", 1)
        exclusions[source, int(line), fields[1]] = fields[2]
    return exclusions


def code_coverage(hits, exclusions, holes_file):
    """Print the figures; return the failures."""
    failures = []
    matched = set()
    counted = {kind: [0, 0] for kind in KINDS}
    per_file = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    holes = []
    for (source, line, column, kind, comment), count in sorted(hits.items()):
        excluded = (source, line, comment)
        if excluded in exclusions:
            matched.add(excluded)
            if count:
                failures.append(f"excluded but hit: {source}:{line} {comment} ({count} times)")
            continue
        for figures in (counted[kind], per_file[source][kind]):
            figures[1] += 1
            figures[0] += count > 0
        if not count:
            holes.append(f"{source}:{line} {kind} {comment}")
    for source, line, comment in sorted(set(exclusions) - matched):
        failures.append(f"exclusion matches no point: {source}:{line} {comment}")
    holes_file.write_text("".join(hole + "\n" for hole in holes))

    print(f"{'file':<28} {'lines':>13} {'branches':>13}")
    for source, figures in sorted(per_file.items()):
        cells = [f"{hit:>5}/{total:<5}" for hit, total in (figures[kind] for kind in KINDS)]
        print(f"{source:<28} {cells[0]:>13} {cells[1]:>13}")
    for kind in KINDS:
        hit, total = counted[kind]
        share = 100.0 * hit / total if total else 0.0
        print(f"rtl/ {kind} coverage: {share:.1f}% ({hit} of {total}, {len(exclusions)} exclusions in all)")
        if share < TARGET:
            failures.append(f"{kind} coverage {share:.1f}% below {TARGET:.0f}%")
    print(f"uncovered points: {holes_file}")
    return failures


def plan_points():
    """Names in the first column of the table of the test plan's Cover points section."""
    text = PLAN.read_text()
    section = text[text.index("Cover points\n---"):]
    section = section[:section.index("\n\n", section.index(".. list-table::") + len(".. list-table::\n   :header-rows: 1\n\n"))]
    rows = re.findall(r"^   \* - (.*)$", section, re.MULTILINE)
    names = sorted({name for row in rows for name in re.findall(r"``(top\.[a-z_.]+)``", row)})
    if not names:
        sys.exit(f"coverage: no cover point found in the table of {PLAN}")
    return names


def functional_coverage(ymls):
    """Print the cover point table and every bin no test hit; return a failure per point of the
    test plan that no test hit."""
    from tb import vt_cover

    points = vt_cover.merge(ymls)
    rows, _ = vt_cover.table(points)
    hit = sum(row[1] for row in rows)
    total = sum(row[2] for row in rows)
    print(f"cover points: {len(rows)} points from {len(ymls)} runs, {hit} of {total} bins hit")
    for name, bin_name in vt_cover.holes(points):
        print(f"bin not hit: {name} {bin_name}")
    hits = {name: bins_hit for name, bins_hit, _ in rows}
    return [f"cover point not hit: {name}" if name in hits else f"cover point not in any run: {name}"
            for name in plan_points() if not hits.get(name)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="the simulation folder of make test")
    arguments = parser.parse_args()
    build = arguments.build.resolve()
    os.environ["VT_BUILD"] = str(build)
    sys.path.insert(0, str(REPO / "dv"))
    from common.vt_sim import COVERAGE_DIR, coverage_folder

    items = expected_items(sys.executable)
    dats, ymls, missing = run_files(items, coverage_folder)

    # A case listed as a known failure stops before its simulation writes its
    # data, so its run is named here and left out of the figures.
    known = [f"dv/tests/top/test_top.py::test_top[{line.split()[0]}]"
             for line in KNOWN_FAILURES.read_text().splitlines() if line.strip() and not line.startswith("#")]
    left_out = [text for text in missing if text.rsplit(": ", 1)[0] in known]
    for text in left_out:
        print(f"known failure, no run data: {text}")
    failures = [f"missing run data: {text}" for text in missing if text not in left_out]
    if not dats:
        sys.exit(f"coverage: no coverage data under {COVERAGE_DIR}")

    merged = COVERAGE_DIR / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in dats], check=True)
    print(f"{len(dats)} runs of {len(items)} simulating tests merged into {merged}, {len(missing)} missing")
    failures += code_coverage(read_points(merged), read_exclusions(), COVERAGE_DIR / "holes.txt")
    failures += functional_coverage(ymls) if ymls else ["no coverage.yml of a top-level run"]

    for failure in failures:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
