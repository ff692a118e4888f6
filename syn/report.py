#!/usr/bin/env python3
"""Read the layout reports of one block and judge them.

The block passes when the final report shows no setup or hold violation at
either corner, no negative worst slack, no slew, capacitance or fanout
violation, and the router's final DRC report lists no violation. A missing
report or section fails.
"""

import re
import sys
from pathlib import Path

FINISH_CHECKS = [
    ("tns max", r"^tns max (\S+)", lambda value: float(value) >= 0.0),
    ("worst slack max", r"^worst slack max (\S+)", lambda value: float(value) >= 0.0),
    ("setup violations", r"^setup violation count (\d+)", lambda value: int(value) == 0),
    ("hold violations", r"^hold violation count (\d+)", lambda value: int(value) == 0),
    ("slew violations", r"^max slew violation count (\d+)", lambda value: int(value) == 0),
    ("fanout violations", r"^max fanout violation count (\d+)", lambda value: int(value) == 0),
    ("capacitance violations", r"^max cap violation count (\d+)", lambda value: int(value) == 0),
    ("minimum period", r"^\S+ period_min = (\S+)", lambda value: True),
]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report.py WORK_FOLDER DESIGN_NAME")
    work = Path(sys.argv[1])
    design = sys.argv[2]
    reports = work / "reports" / "asap7" / design / "base"
    failures = []

    finish = reports / "6_finish.rpt"
    if not finish.exists():
        print("FAIL no final report %s" % finish)
        return 1
    text = finish.read_text()
    for name, pattern, passes in FINISH_CHECKS:
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            failures.append("%s: section missing" % name)
            continue
        value = match.group(1)
        verdict = "ok" if passes(value) else "FAIL"
        print("%-24s %12s  %s" % (name, value, verdict))
        if verdict != "ok":
            failures.append("%s: %s" % (name, value))

    drc = reports / "5_route_drc.rpt"
    if not drc.exists():
        failures.append("router DRC report missing")
    else:
        count = drc.read_text().count("violation type:")
        print("%-24s %12d  %s" % ("router DRC violations", count, "ok" if count == 0 else "FAIL"))
        if count:
            failures.append("router DRC violations: %d" % count)

    for failure in failures:
        print("FAIL " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
