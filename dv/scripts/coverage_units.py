#!/usr/bin/env python3
"""Print line and branch coverage per RTL unit from merged Verilator coverage data."""

import argparse
import fnmatch
import sys
from collections import defaultdict
from pathlib import Path

TARGET_PERCENT = 90.0
LINE_PAGE = "v_line/"
BRANCH_PAGE = "v_branch/"


class CoverageError(Exception):
    pass


def parse_point(text):
    """Split one point name of a coverage.dat row into its keys."""
    keys = {}
    for field in text.split("\x01"):
        if not field:
            continue
        key, separator, value = field.partition("\x02")
        if not separator:
            raise CoverageError(f"point field without a value: {field!r}")
        keys[key] = value
    return keys


def line_span(text):
    """Lines named by a linescov value such as '12-14,17'."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Return the line and branch points of a coverage.dat as dictionaries."""
    points = []
    for number, row in enumerate(Path(path).read_text().splitlines(), 1):
        if not row or row.startswith("#"):
            continue
        if not row.startswith("C '") or "' " not in row:
            raise CoverageError(f"{path}:{number}: unparsed row")
        name, _, count = row[3:].rpartition("' ")
        keys = parse_point(name)
        try:
            keys["count"] = int(count)
            keys["line"] = int(keys["l"])
        except (KeyError, ValueError) as error:
            raise CoverageError(f"{path}:{number}: unparsed point ({error})") from error
        if "f" not in keys or "page" not in keys:
            raise CoverageError(f"{path}:{number}: point without file or page")
        points.append(keys)
    if not points:
        raise CoverageError(f"{path} holds no coverage point")
    return points


def read_table(path):
    """Rows of a whitespace table with comment lines starting with '#'."""
    rows = []
    for number, row in enumerate(Path(path).read_text().splitlines(), 1):
        row = row.strip()
        if row and not row.startswith("#"):
            rows.append((number, row.split()))
    return rows


def read_units(path, rtl):
    """Map every RTL file (relative to the repository) to its unit, in table order."""
    units = []
    owner = {}
    for number, fields in read_table(path):
        if len(fields) < 2:
            raise CoverageError(f"{path}:{number}: a unit needs a name and at least one file pattern")
        name, patterns = fields[0], fields[1:]
        units.append(name)
        for pattern in patterns:
            matched = sorted(rtl.glob(pattern))
            if not matched:
                raise CoverageError(f"{path}:{number}: {pattern} matches no RTL file")
            for file in matched:
                relative = file.relative_to(rtl.parent).as_posix()
                if relative in owner and owner[relative] != name:
                    raise CoverageError(f"{path}:{number}: {relative} is in both {owner[relative]} and {name}")
                owner[relative] = name
    loose = sorted(file.relative_to(rtl.parent).as_posix() for file in rtl.glob("*/*.v")
                   if file.relative_to(rtl.parent).as_posix() not in owner)
    if loose:
        raise CoverageError(f"{path}: no unit holds {' '.join(loose)}")
    return units, owner


def read_exclusions(path):
    """Rows of (file, first line, last line, reason)."""
    rows = []
    for number, fields in read_table(path):
        if len(fields) < 3:
            raise CoverageError(f"{path}:{number}: an exclusion needs a file, lines and a reason")
        first, _, last = fields[1].partition("-")
        try:
            span = (int(first), int(last or first))
        except ValueError as error:
            raise CoverageError(f"{path}:{number}: unparsed lines {fields[1]!r}") from error
        rows.append(("rtl/" + fields[0], span[0], span[1], " ".join(fields[2:]), number))
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def shown(hit, total):
    return f"{hit:>6}/{total:<6} {percent(hit, total):5.1f}%" if total else f"{hit:>6}/{total:<6}     -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage.dat from verilator_coverage --write")
    parser.add_argument("--units", required=True, help="table of units and their RTL files")
    parser.add_argument("--exclusions", required=True, help="table of excluded lines with reasons")
    parser.add_argument("--rtl", default="rtl", help="RTL folder")
    parser.add_argument("--holes", help="file to list every line and branch not covered")
    args = parser.parse_args()

    try:
        rtl = Path(args.rtl).resolve()
        units, owner = read_units(args.units, rtl)
        exclusions = read_exclusions(args.exclusions)
        points = read_points(args.data)
    except (CoverageError, OSError) as error:
        print(f"FAIL coverage-report: {error}")
        return 1

    root = rtl.parent
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    excluded_hits = defaultdict(int)
    for point in points:
        page = point["page"]
        if not page.startswith((LINE_PAGE, BRANCH_PAGE)):
            continue
        file = Path(point["f"])
        try:
            relative = (file if file.is_absolute() else root / file).resolve().relative_to(root).as_posix()
        except ValueError:
            continue
        if relative not in owner:
            continue
        covered = {point["line"]} | line_span(point.get("S", ""))
        dropped = [row for row in exclusions
                   if row[0] == relative and row[1] <= point["line"] <= row[2]]
        for row in dropped:
            excluded_hits[row[4]] += 1
        if dropped:
            continue
        count = point["count"]
        for line in covered:
            lines[relative][line] = max(lines[relative].get(line, 0), count)
        if page.startswith(BRANCH_PAGE):
            key = (point["line"], point.get("n", ""), point.get("o", ""))
            branches[relative][key] = max(branches[relative].get(key, 0), count)

    failures = []
    for file, first, last, reason, number in exclusions:
        if not excluded_hits[number]:
            failures.append(f"exclusion on line {number} ({file} {first}-{last}) matches no point")

    print(f"{'unit':<14} {'lines':>13} {'':>6}  {'branches':>13} {'':>6}  files with no point")
    for unit in units + ["total"]:
        files = sorted(file for file, name in owner.items() if name == unit or unit == "total")
        figures = [
            sum(1 for file in files for count in lines[file].values() if count),
            sum(len(lines[file]) for file in files),
            sum(1 for file in files for count in branches[file].values() if count),
            sum(len(branches[file]) for file in files),
        ]
        missing = [Path(file).name for file in files if not lines[file]]
        line_percent = percent(figures[0], figures[1])
        branch_percent = percent(figures[2], figures[3])
        shown_missing = "-" if unit == "total" else " ".join(missing) or "-"
        print(f"{unit:<14} {shown(*figures[:2])}  {shown(*figures[2:])}  {shown_missing}")
        if not figures[1]:
            failures.append(f"{unit}: no line was measured")
        elif line_percent < TARGET_PERCENT or branch_percent < TARGET_PERCENT:
            failures.append(f"{unit}: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
                            f"below the {TARGET_PERCENT:.0f}% target")
    if args.holes:
        with open(args.holes, "w") as holes:
            for file in sorted(owner):
                for line in sorted(line for line, count in lines[file].items() if not count):
                    holes.write(f"{file}:{line} line\n")
                for line, column, kind in sorted(key for key, count in branches[file].items() if not count):
                    holes.write(f"{file}:{line}:{column} {kind}\n")
        print(f"lines and branches not covered: {args.holes}")
    if exclusions:
        print(f"{len(exclusions)} exclusions, {sum(excluded_hits.values())} points left out")

    for failure in failures:
        print(f"FAIL coverage-report: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
