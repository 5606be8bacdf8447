#!/usr/bin/env python3
"""Cells and area by unit, from the flow's statistics of a hierarchical synthesis."""

import re
import sys

BLOCK = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)(?:\s+\S+)?\s+cells$")
AREA = re.compile(r"^\s+Chip area for module '\\?(.+)': ([0-9.]+)$")


def read_stat(path):
    modules = {}
    name = None
    hierarchy_cells = None
    with open(path) as stat:
        for line in stat:
            line = line.rstrip("\n")
            block = BLOCK.match(line)
            if block:
                name = block.group(1).lstrip("\\")
                if name == "design hierarchy":
                    name = None
                    hierarchy_cells = 0
                else:
                    modules[name] = {"cells": 0, "area": 0.0}
                continue
            if name is None:
                cells = CELLS.match(line)
                if cells and hierarchy_cells is not None:
                    hierarchy_cells = int(cells.group(1))
                continue
            cells = CELLS.match(line)
            if cells:
                modules[name]["cells"] = int(cells.group(1))
            area = AREA.match(line)
            if area and area.group(1) == name:
                modules[name]["area"] = float(area.group(2))
    return modules, hierarchy_cells


def unit_of(path, patterns):
    # The innermost instance on the path that is a unit
    parts = path.split(".")
    for end in range(len(parts), 0, -1):
        prefix = ".".join(parts[:end])
        if any(pattern.fullmatch(prefix) for pattern in patterns):
            return prefix
    return None


def main():
    modules, hierarchy_cells = read_stat(sys.argv[1])
    patterns = [re.compile(re.escape(unit).replace(r"\[\*\]", r"\[\d+\]")) for unit in sys.argv[2:]]

    # The front end names a module after its type and instance path below the
    # top. A module the flow dissolved counts towards its kept parent.
    own = {}
    glue = [0, 0.0]
    for name, module in modules.items():
        path = name.partition("$")[2].partition(".")[2]
        unit = unit_of(path, patterns) if path else None
        target = own.setdefault(unit, [0, 0.0]) if unit else glue
        target[0] += module["cells"]
        target[1] += module["area"]

    print(f"| {'unit instance':44} | {'own cells':>9} | {'cells':>9} | {'area (um^2)':>11} |")
    print(f"|{'-' * 46}|{'-' * 10}:|{'-' * 10}:|{'-' * 12}:|")
    total = list(glue)
    for unit in sorted(own):
        nested = [inner for inner in own if inner == unit or inner.startswith(unit + ".")]
        cells = sum(own[inner][0] for inner in nested)
        area = sum(own[inner][1] for inner in nested)
        print(f"| {unit:44} | {own[unit][0]:9,d} | {cells:9,d} | {area:11,.1f} |")
        total[0] += own[unit][0]
        total[1] += own[unit][1]
    print(f"| {'top glue':44} | {glue[0]:9,d} | {glue[0]:9,d} | {glue[1]:11,.1f} |")
    print(f"| {'total':44} | {'':9} | {total[0]:9,d} | {total[1]:11,.1f} |")

    # A module instantiated twice would be counted once above
    if hierarchy_cells is not None and hierarchy_cells != total[0]:
        sys.exit(f"unit_cells: {total[0]} cells by unit, {hierarchy_cells} in the design hierarchy")


if __name__ == "__main__":
    main()
