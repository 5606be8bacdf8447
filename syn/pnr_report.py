"""Layout figures of every unit run: cells, area, utilization, slack at both corners, DRC and unrouted nets.

Fails on a unit whose layout or reports are missing, on a missing field, a
field that is not a finite number or a timing report without a path, and on
any figure that misses the target.
"""

import json
import math
import sys
from pathlib import Path

# Summary lines and the count of numbers each carries (slack lines: worst and total)
SUMMARY_FIELDS = {"cells": 1, "RAM macros": 1, "area": 1, "unrouted nets": 1,
                  "setup WC": 2, "hold WC": 2, "setup BC": 2, "hold BC": 2}
PATH_REPORTS = ("setup_wc", "hold_wc", "setup_bc", "hold_bc")
COLUMNS = ("unit", "cells", "macros", "area um^2", "util %", "setup WC", "hold WC",
           "setup BC", "hold BC", "DRC", "unrouted", "minutes")


def metric(log_dir, stage, key):
    data = json.loads((log_dir / f"{stage}.json").read_text())
    if key not in data:
        raise KeyError(f"{key} not in {stage}.json")
    return data[key]


def number(text, path, line):
    try:
        value = float(text)
    except ValueError:
        raise ValueError(f"{path}: unparsed number {text!r} in {line!r}") from None
    if not math.isfinite(value):
        raise ValueError(f"{path}: {text} in {line!r}, no constrained path")
    return value


def summary(path):
    fields = {}
    for line in path.read_text().splitlines():
        for name, count in SUMMARY_FIELDS.items():
            if line.startswith(name + " "):
                values = line[len(name):].split()
                if len(values) != count:
                    raise ValueError(f"{path}: unparsed line: {line!r}")
                fields[name] = [number(value, path, line) for value in values]
                break
        else:
            raise ValueError(f"{path}: unparsed line: {line!r}")
    missing = [name for name in SUMMARY_FIELDS if name not in fields]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return fields


def check_path_reports(sta_dir):
    for name in PATH_REPORTS:
        report = sta_dir / f"{name}.txt"
        if "Startpoint" not in report.read_text():
            raise ValueError(f"{report}: no path reported")


def unit_row(run):
    design = run.name
    log_dir = run / "flow" / "logs" / "asap7" / design / "base"
    fields = summary(run / "sta" / "summary.txt")
    check_path_reports(run / "sta")
    drc = int(metric(log_dir, "5_2_route", "detailedroute__route__drc_errors"))
    utilization = float(metric(log_dir, "6_report", "finish__design__instance__utilization")) * 100
    minutes = int((run / "flow_seconds").read_text()) / 60
    slacks = [fields[name][0] for name in ("setup WC", "hold WC", "setup BC", "hold BC")]
    unrouted = int(fields["unrouted nets"][0])
    row = [design, f"{fields['cells'][0]:.0f}", f"{fields['RAM macros'][0]:.0f}", f"{fields['area'][0]:.1f}",
           f"{utilization:.1f}"]
    row += [f"{slack:+.1f}" for slack in slacks]
    row += [str(drc), str(unrouted), f"{minutes:.0f}"]
    failures = []
    if drc:
        failures.append(f"{drc} DRC violations")
    if unrouted:
        failures.append("unrouted nets")
    failures += [f"{name} slack {slack:+.1f} ps" for name, slack
                 in zip(("setup WC", "hold WC", "setup BC", "hold BC"), slacks) if slack < 0]
    return row, failures


def main(runs):
    rows = [COLUMNS]
    problems = []
    for run in map(Path, runs):
        try:
            row, failures = unit_row(run)
        except (OSError, KeyError, ValueError) as error:
            rows.append([run.name, "missing"] + [""] * (len(COLUMNS) - 2))
            problems.append(f"{run.name}: {error}")
            continue
        rows.append(row)
        problems += [f"{run.name}: {failure}" for failure in failures]
    widths = [max(len(row[i]) for row in rows) for i in range(len(COLUMNS))]
    for row in rows:
        print("  ".join(cell.rjust(width) if i else cell.ljust(width)
                        for i, (cell, width) in enumerate(zip(row, widths))))
    for problem in problems:
        print(problem, file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
