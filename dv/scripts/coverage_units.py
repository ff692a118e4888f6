#!/usr/bin/env python3
"""Print line and branch coverage per RTL unit folder from an lcov file."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path


def read_info(path):
    """Return {source: ({line: count}, {branch key: count})} from an lcov .info file."""
    sources = defaultdict(lambda: ({}, {}))
    lines = branches = None
    for row in Path(path).read_text().splitlines():
        tag, _, value = row.partition(":")
        if tag == "SF":
            lines, branches = sources[value]
        elif tag == "DA":
            number, count = value.split(",")[:2]
            lines[number] = max(lines.get(number, 0), int(count))
        elif tag == "BRDA":
            number, block, branch, count = value.split(",")
            key = (number, block, branch)
            hits = 0 if count == "-" else int(count)
            branches[key] = max(branches.get(key, 0), hits)
    return sources


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("info", help="merged lcov file from verilator_coverage --write-info")
    parser.add_argument("units", nargs="+", help="RTL unit folders, such as rtl/link")
    args = parser.parse_args()

    root = Path.cwd().resolve()
    sources = read_info(args.info)
    print(f"{'unit':<12} {'lines':>15} {'':>6} {'branches':>15} {'':>6}  files with no point")
    for unit in args.units:
        line_hit = line_total = branch_hit = branch_total = 0
        measured = set()
        for source, (lines, branches) in sources.items():
            path = Path(source).resolve()
            try:
                relative = path.relative_to(root)
            except ValueError:
                relative = Path(source)
            if relative.parent != Path(unit):
                continue
            measured.add(relative.name)
            line_total += len(lines)
            line_hit += sum(1 for count in lines.values() if count)
            branch_total += len(branches)
            branch_hit += sum(1 for count in branches.values() if count)
        missing = sorted(path.name for path in Path(unit).glob("*.v") if path.name not in measured)
        print(f"{unit:<12} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total)} "
              f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total)}  "
              f"{' '.join(missing) if missing else '-'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
