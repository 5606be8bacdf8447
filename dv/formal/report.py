"""Per-property results of SymbiYosys task folders, one line each; fails unless every property passed."""

import re
import sqlite3
import sys
from pathlib import Path


def options(folder):
    text = (folder / "config.sby").read_text()
    section = None
    found = {"engine": ""}
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
        elif line and section == "options":
            key, _, value = line.partition(" ")
            found[key] = value.strip()
        elif line and section == "engines" and not found["engine"]:
            found["engine"] = line
    return found


def elapsed(folder, kind):
    """Wall-clock ("clock") or CPU ("process") seconds of the task"""
    if not (folder / "logfile.txt").exists():
        return ""
    match = re.findall(rf"Elapsed {kind} time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)",
                       (folder / "logfile.txt").read_text())
    return f"{match[-1]} s" if match else ""


def results(folder):
    """Last status of every property"""
    path = folder / "status.path"
    path = folder / path.read_text().strip() if path.exists() else folder / "status.sqlite"
    if not path.exists():
        return {}
    db = sqlite3.connect(path)
    names = {}
    for prop, hdlname, source in db.execute("select id, hdlname, src from task_property"):
        name = hdlname.split(".", 1)[-1].replace("\\", "")
        if "_witness_" in name:
            # unnamed assertion: its source line and the cell that Yosys gave it
            line = re.match(r"[^:]*:\d+", source.split("/")[-1]).group(0)
            name = f"{line} ({name.split('.')[-1]})"
        names[prop] = name
    last = {}
    for prop, status in db.execute("select task_property, status from task_property_status order by id"):
        last[prop] = status
    return {names[p]: last.get(p, "UNKNOWN") for p in names}


def main(folders):
    ok = bool(folders)
    rows = []
    for folder in map(Path, folders):
        status_file = folder / "status"
        task = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        if not (folder / "config.sby").exists():
            rows.append((folder.name, "(no result)", "", "", task, "", ""))
            ok = False
            continue
        opts = options(folder)
        mode = "unbounded" if opts.get("mode") == "prove" else f"bounded, depth {opts.get('depth', '?')}"
        props = results(folder)
        if not props:
            props = {"(no property)": task if task != "PASS" else "ERROR"}
        if task == "ERROR" and "(returncode=-9)" in (folder / "logfile.txt").read_text():
            task = "KILLED"
        for name, status in sorted(props.items()):
            if status == "UNKNOWN":
                status = "UNDECIDED" if task in ("PASS", "FAIL", "UNKNOWN") else task
            ok &= status == "PASS"
            rows.append((folder.name, name, opts["engine"], mode, status,
                         elapsed(folder, "clock"), elapsed(folder, "process")))
    if not rows:
        print("no formal task found")
        return 1
    rows.insert(0, ("task", "property", "engine", "depth", "result", "wall", "cpu"))
    widths = [max(len(row[i]) for row in rows) for i in range(7)]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
