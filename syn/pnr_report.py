"""Layout figures of every unit run: cells, area, utilization, slack at both corners, DRC and unrouted nets.

Fails on a unit whose layout or reports are missing, on a missing field, and
on any figure that misses the target.
"""

import json
import sys
from pathlib import Path

SUMMARY_FIELDS = ("cells", "RAM macros", "area", "unrouted nets",
                  "setup WC", "hold WC", "setup BC", "hold BC")
COLUMNS = ("unit", "cells", "macros", "area um^2", "util %", "setup WC", "hold WC",
           "setup BC", "hold BC", "DRC", "unrouted", "minutes")


def metric(log_dir, stage, key):
    data = json.loads((log_dir / f"{stage}.json").read_text())
    if key not in data:
        raise KeyError(f"{key} not in {stage}.json")
    return data[key]


def summary(path):
    fields = {}
    for line in path.read_text().splitlines():
        for name in SUMMARY_FIELDS:
            if line.startswith(name + " "):
                fields[name] = line[len(name):].split()
                break
        else:
            raise ValueError(f"{path}: unparsed line: {line!r}")
    missing = [name for name in SUMMARY_FIELDS if name not in fields]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return fields


def unit_row(run):
    design = run.name
    log_dir = run / "flow" / "logs" / "asap7" / design / "base"
    fields = summary(run / "sta" / "summary.txt")
    drc = int(metric(log_dir, "5_2_route", "detailedroute__route__drc_errors"))
    utilization = float(metric(log_dir, "6_report", "finish__design__instance__utilization")) * 100
    minutes = int((run / "flow_seconds").read_text()) / 60
    slacks = [float(fields[name][0]) for name in ("setup WC", "hold WC", "setup BC", "hold BC")]
    row = [design, fields["cells"][0], fields["RAM macros"][0], fields["area"][0], f"{utilization:.1f}"]
    row += [f"{slack:+.1f}" for slack in slacks]
    row += [str(drc), fields["unrouted nets"][0], f"{minutes:.0f}"]
    failures = []
    if drc:
        failures.append(f"{drc} DRC violations")
    if int(fields["unrouted nets"][0]):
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
