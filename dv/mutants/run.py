#!/usr/bin/env python3
"""Run the rows of mutants.tsv, each on its own copy of the repository, and report kills."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
DURATIONS = REPO / "dv" / "tests" / "durations.txt"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waived"]
MAX_WAIVED = 2
COPY_SKIP = {"build", ".venv", ".git", ".pytest_cache", "__pycache__"}

# Verilator and make failures while building the model
BUILD_ERROR = re.compile(r"^%Error|make: \*\*\*|error: ", re.MULTILINE)
# A failed assertion or $fatal of the running simulator, which prints its
# time stamp first. Verilator's messages while building carry none.
CHECKER_FAIL = re.compile(r"^\[\d+\] %(Error|Fatal)\b", re.MULTILINE)


def read_table(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) < len(COLUMNS) - 1:
            sys.exit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated columns")
        row = dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
        row["line"] = int(row["line"])
        row["waived"] = row["waived"].strip()
        rows.append(row)
    return rows


def select(rows, args):
    if args.ids:
        wanted = set(args.ids)
        key = "id"
    else:
        wanted = set(args.units or [])
        if args.units_file:
            for text in Path(args.units_file).read_text().splitlines():
                text = text.split("#")[0].strip()
                if text:
                    wanted.add(text)
        key = "unit"
    known = {row[key] for row in rows}
    unknown = sorted(wanted - known)
    if unknown:
        sys.exit(f"run.py: not in the table: {' '.join(unknown)}")
    return [row for row in rows if row[key] in wanted]


def snapshot(destination):
    """Copy the repository once, so every run sees the same RTL."""
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(REPO, destination, symlinks=True,
                    ignore=lambda folder, names: [n for n in names if n in COPY_SKIP])
    return destination


def run_pytest(work, test, timeout, log, first_failure_ends=False):
    """Run one test node on a copy of the snapshot; return (status, detail)."""
    env = {k: v for k, v in os.environ.items() if k != "PYTHONPATH"}
    env["VT_BUILD"] = str(work / "build" / "sim")
    env["PYTHONDONTWRITEBYTECODE"] = "1"
    env.setdefault("VT_JOBS", "2")
    env["VT_COVERAGE"] = "0"
    # One compiler cache for every copy, filled by the baselines
    env.setdefault("CCACHE_DIR", str(work.parent / "ccache"))
    # One failing cocotb test is a kill, so a mutant's run ends there. cocotb
    # scores the tests it then leaves out as failed after the real one.
    if first_failure_ends:
        env["COCOTB_MAX_FAILURES"] = "1"
    # Known failures are run as ordinary tests, so an xfail mark can hide neither a kill nor a broken baseline
    command = [str(work / ".venv" / "bin" / "python"), "-m", "pytest", "-q", "-x", "--runxfail",
               "-p", "no:cacheprovider", *test.split()]
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=work, env=env, stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        # We reap the process ourselves for the CPU time of its whole tree
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return "time-out", f"over {timeout} s", cpu
    return (*classify(process.returncode, work / "build" / "sim", Path(log).read_text(errors="replace")), cpu)


def result_files(sim_build):
    return sorted(sim_build.rglob("*results.xml")) + sorted(sim_build.rglob("*.result.xml"))


def first_failure(sim_build):
    for result in result_files(sim_build):
        try:
            root = ElementTree.parse(result).getroot()
        except ElementTree.ParseError:
            continue
        for case in root.iter("testcase"):
            for tag in ("failure", "error"):
                node = case.find(tag)
                if node is not None:
                    message = (node.get("message") or node.get("type") or "").splitlines()
                    kind = node.get("type") or tag
                    return f"{case.get('name')}: {kind}: {message[0] if message else ''}"[:160]
    return None


def classify(code, sim_build, text):
    """Only a failing cocotb test (a check or the cycle watchdog) or a checker
    that stopped the simulator is a kill. Anything that kept the simulation
    from running, such as a build error, is not."""
    if code == 0:
        return "survived", ""
    if code != 1:
        return "error", f"pytest exit code {code}"
    checker = CHECKER_FAIL.search(text)
    if checker:
        checker = text[checker.start():text.find("\n", checker.end())]
        return "killed", re.sub(r"\s+", " ", checker).strip()[:160]
    failure = first_failure(sim_build)
    if failure and "SimFailure" not in failure:
        return "killed", failure
    match = BUILD_ERROR.search(text)
    if match and not result_files(sim_build):
        line = text[match.start():text.find("\n", match.end())]
        return "build error", line.strip()[:160]
    return "error", failure or "test failed without a result file"


def line_matches(root, row):
    lines = (root / row["file"]).read_text().split("\n")
    return 0 < row["line"] <= len(lines) and lines[row["line"] - 1] == row["old"]


def prepare(snap, work, row=None):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(snap, work, symlinks=True)
    # The venv that runs this script, wherever VENV put it
    (work / ".venv").symlink_to(Path(sys.prefix))
    if row is None:
        return True
    if not line_matches(work, row):
        return False
    path = work / row["file"]
    lines = path.read_text().split("\n")
    lines[row["line"] - 1] = row["new"]
    path.write_text("\n".join(lines))
    return True


def baseline(snap, build, test, timeout, keep):
    name = "base_" + re.sub(r"[^A-Za-z0-9]+", "_", test).strip("_")
    work = build / name
    prepare(snap, work)
    start = time.monotonic()
    status, detail, cpu = run_pytest(work, test, timeout, build / "logs" / f"{name}.log")
    if not keep:
        shutil.rmtree(work, ignore_errors=True)
    return test, status, detail, (time.monotonic() - start, cpu)


def mutant(snap, build, row, timeout, keep, base):
    start = time.monotonic()
    if base != "survived":
        return row, "not run", f"test {plain(base)} without the mutant", (0.0, 0.0)
    work = build / row["id"]
    if not prepare(snap, work, row):
        shutil.rmtree(work, ignore_errors=True)
        return row, "line gone", f"{row['file']}:{row['line']} differs from the old text", (0.0, 0.0)
    status, detail, cpu = run_pytest(work, row["test"], timeout, build / "logs" / f"{row['id']}.log",
                                     first_failure_ends=True)
    if not keep:
        shutil.rmtree(work, ignore_errors=True)
    return row, status, detail, (time.monotonic() - start, cpu)


def read_durations():
    """Seconds per pytest item of the last full run, for the order of the runs."""
    seconds = {}
    if DURATIONS.exists():
        for text in DURATIONS.read_text().splitlines():
            value, _, nodeid = text.partition(" ")
            seconds[nodeid] = float(value)
    return seconds


def plain(status):
    """A baseline's status in the words of an ordinary test run."""
    return {"survived": "passed", "killed": "failed"}.get(status, status)


def markdown_row(cells):
    return "| " + " | ".join(str(c).replace("|", "\\|") for c in cells) + " |"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--units-file", help="units to run, one a line")
    parser.add_argument("--units", nargs="+", help="units to run")
    parser.add_argument("--ids", nargs="+", help="row ids to run")
    parser.add_argument("--build", type=Path, default=REPO / "build" / "mutants")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit per run, seconds")
    parser.add_argument("--keep", action="store_true", help="keep each copy and its build")
    args = parser.parse_args()

    rows = read_table(args.table)
    waived = [row["id"] for row in rows if row["waived"]]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"run.py: {len(waived)} waived rows ({' '.join(waived)}), at most {MAX_WAIVED} allowed")
    # Every row of the table must still apply, run in this selection or not
    gone = [row["id"] for row in rows if not line_matches(REPO, row)]
    for row in rows:
        if row["id"] in gone:
            print(f"{row['id']}: {row['file']}:{row['line']} differs from the old text", flush=True)
    selected = select(rows, args)
    if not selected:
        sys.exit("run.py: no rows selected, so nothing would be checked; add a unit to the units file")

    build = args.build.resolve()
    (build / "logs").mkdir(parents=True, exist_ok=True)
    snap = snapshot(build / "snapshot")

    # Each test must pass unmutated before a failure can count as a kill.
    # The mutants of a test are queued as soon as its baseline is done, which
    # has also filled the compiler cache they build from. The longest
    # baselines start first.
    durations = read_durations()
    tests = sorted({row["test"] for row in selected}, key=lambda test: -durations.get(test, 0.0))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        bases = [pool.submit(baseline, snap, build, test, args.timeout, args.keep) for test in tests]
        futures = {}
        for done in as_completed(bases):
            test, status, detail, (wall, cpu) = done.result()
            print(f"baseline {test}: {plain(status)} {detail} ({wall:.0f} s, {cpu:.0f} CPU s)", flush=True)
            for row in selected:
                if row["test"] == test:
                    futures[row["id"]] = pool.submit(mutant, snap, build, row, args.timeout, args.keep, status)
        results = []
        for future in (futures[row["id"]] for row in selected):
            row, status, detail, seconds = future.result()
            print(f"{row['id']} {row['unit']} {row['operator']}: {status} {detail} "
                  f"({seconds[0]:.0f} s, {seconds[1]:.0f} CPU s)", flush=True)
            results.append((row, status, detail, seconds))

    # A waiver excuses only a run that completed and survived. A row whose
    # line is gone, or whose test could not run, fails even when waived.
    failing = [row["id"] for row, status, _, _ in results
               if status != "killed" and not (row["waived"] and status == "survived")]
    lines = [
        markdown_row(["id", "unit", "class", "operator", "test", "result", "detail", "seconds", "CPU seconds"]),
        markdown_row(["---"] * 9),
    ]
    for row, status, detail, (wall, cpu) in results:
        shown = f"{status} (waived: {row['waived']})" if row["waived"] and status == "survived" else status
        lines.append(markdown_row([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                                   shown, detail, f"{wall:.0f}", f"{cpu:.0f}"]))
    killed = sum(status == "killed" for _, status, _, _ in results)
    summary = f"{killed} of {len(results)} mutants killed"
    if failing:
        summary += f", not killed: {' '.join(failing)}"
    if gone:
        summary += f", rows whose line is gone: {' '.join(gone)}"
    report = build / "results.md"
    report.write_text("# Mutants\n\n" + "\n".join(lines) + f"\n\n{summary}\n")
    print(f"{summary}\nresult table: {report}")
    return 1 if failing or gone else 0


if __name__ == "__main__":
    sys.exit(main())
