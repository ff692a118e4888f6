#!/usr/bin/env python3
"""Merge the cover points of test groups and fail on a bin no test hit."""

import argparse
import re
import sys
from pathlib import Path

import yaml

HEADING = "Cover bins not hit"
ROW = re.compile(r"^``([^`]+)``\s+``([^`]+)``\s+(\S.*)$")


def waived_bins(plan):
    """(cover point, bin) pairs that the test plan lists with a reason."""
    waived = {}
    inside = False
    lines = Path(plan).read_text().splitlines()
    for index, line in enumerate(lines):
        following = lines[index + 1].strip() if index + 1 < len(lines) else ""
        if following and set(following) <= set("=-~^") and not line.startswith("="):
            inside = line.strip() == HEADING
            continue
        match = ROW.match(line) if inside else None
        if match:
            waived[(match.group(1), match.group(2))] = match.group(3).strip()
    return waived


def merge(folders):
    hits = {}
    files = 0
    for folder in folders:
        for path in sorted(Path(folder).glob("coverage_*.yml")):
            files += 1
            data = yaml.safe_load(path.read_text()) or {}
            for name, item in data.items():
                bins = item.get("bins:_hits") if isinstance(item, dict) else None
                if bins is None:
                    continue
                merged = hits.setdefault(name, {})
                for key, count in bins.items():
                    merged[str(key)] = merged.get(str(key), 0) + int(count)
    return hits, files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="build folders of test groups (groups without cover points are passed over)")
    parser.add_argument("--plan", default="doc/verification.rst")
    args = parser.parse_args()

    hits, files = merge(args.folders)
    waived = waived_bins(args.plan)

    unhit = [(name, key) for name in sorted(hits) for key, count in hits[name].items() if count == 0]
    failures = [pair for pair in unhit if pair not in waived]
    stale = [pair for pair in waived if pair in {(n, k) for n in hits for k in hits[n] if hits[n][k]}]
    unknown = [pair for pair in waived if pair[0] in hits and pair[1] not in hits[pair[0]]]

    total = sum(len(bins) for bins in hits.values())
    print(f"cover bins: {total - len(unhit)} of {total} hit over {files} files, {len(unhit)} not hit, "
          f"{len(unhit) - len(failures)} of them listed in the test plan")
    for name, key in failures:
        print(f"FAIL cover bin {name} {key}: not hit and not listed under {HEADING!r}")
    for name, key in stale:
        print(f"note: cover bin {name} {key} is listed as not hit, but was hit")
    for name, key in unknown:
        print(f"FAIL cover bin {name} {key}: listed in the test plan, but the point has no such bin")
    if not files:
        print("FAIL no cover point file in " + " ".join(args.folders))
    return 1 if failures or unknown or not files else 0


if __name__ == "__main__":
    sys.exit(main())
