#!/usr/bin/env python3
"""Run the enabled mutants, each in its own copy of the tree.

A mutant is killed when its test group fails, by a failed check or by the
testbench's cycle watchdog. A build error or a wall-clock time-out is not a
kill. The run fails if an enabled row survives without a waiver, if a row
cannot be applied or built, or if more than two rows are waived.
"""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "old", "new", "group", "state", "reason"]
COPIED = ["Makefile", "rtl", "dv", "tools", "sw"]
WAIVER_LIMIT = 2
MAKE_WALL_SECONDS = 900


def read_table():
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), start=1):
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) < len(COLUMNS) - 1:
            sys.exit("%s:%d: a row needs the columns %s" % (TABLE.name, number, ", ".join(COLUMNS)))
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def enabled_units():
    units = set()
    for line in ENABLED.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


def unit_of(row):
    parts = Path(row["file"]).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else ""


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "build", "results.xml", "sim_build")
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, target / name)


def apply(row, target):
    """Change the one line in the copy; return an error text or None."""
    path = target / row["file"]
    if not path.exists():
        return "file is gone"
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return "old text is not on line %s" % row["line"]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    return None


def run_row(row):
    target = WORK / row["id"]
    copy_tree(target)
    error = apply(row, target)
    if error:
        return row, "not-applied", error
    if not row["group"]:
        return row, "not-run", "no test group named"
    log = target / "make.log"
    try:
        with log.open("w") as handle:
            subprocess.run(["make", "-C", str(target), "test-" + row["group"]],
                           stdout=handle, stderr=subprocess.STDOUT, timeout=MAKE_WALL_SECONDS)
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock limit of make"
    status = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "scripts" / "results.py"), "--status",
         str(target / "build" / "test" / row["group"])],
        capture_output=True, text=True).stdout.strip()
    verdict = {"failed": "killed", "passed": "survived", "not-built": "not-built", "timeout": "timeout"}
    return row, verdict.get(status, "not-built"), "group %s: %s" % (row["group"], status or "no status")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", "2")))
    parser.add_argument("--only", nargs="*", help="run these ids alone")
    args = parser.parse_args()

    rows = read_table()
    units = enabled_units()
    chosen = [row for row in rows if unit_of(row) in units]
    if args.only:
        chosen = [row for row in chosen if row["id"] in args.only]
    waived = [row for row in rows if row["state"] == "waived"]
    problems = []
    if len(waived) > WAIVER_LIMIT:
        problems.append("%d rows are waived, at most %d may be" % (len(waived), WAIVER_LIMIT))
    for row in waived:
        if not row["reason"].strip():
            problems.append("%s is waived without a reason" % row["id"])

    WORK.mkdir(parents=True, exist_ok=True)
    print("mutants: %d rows, %d enabled (units: %s)" % (len(rows), len(chosen), ", ".join(sorted(units)) or "none"))
    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, verdict, detail in pool.map(run_row, chosen):
            results.append((row, verdict, detail))
            print("%-6s %-10s %s:%s  %s" % (row["id"], verdict, row["file"], row["line"], detail), flush=True)

    counts = {}
    report = ["\t".join(["id", "file", "line", "group", "verdict", "detail"])]
    for row, verdict, detail in results:
        counts[verdict] = counts.get(verdict, 0) + 1
        report.append("\t".join([row["id"], row["file"], row["line"], row["group"], verdict, detail]))
        if verdict == "killed":
            continue
        if verdict == "survived" and row["state"] == "waived":
            continue
        problems.append("%s %s" % (row["id"], verdict))
    (WORK / "results.tsv").write_text("\n".join(report) + "\n")

    print("%d killed, %d survived, %d not built" % (
        counts.get("killed", 0), counts.get("survived", 0),
        sum(value for key, value in counts.items() if key not in ("killed", "survived"))))
    for problem in problems:
        print("FAIL " + problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
