#!/usr/bin/env python3
"""Read the layout reports of one block and judge them.

The block passes when every net is routed, the router's final DRC report
lists no violation, the setup and hold slack of every corner is not negative,
the final report shows no slew, capacitance or fanout violation, and the
equivalence check of the routed netlist exited 0. A missing report, section
or corner fails.
"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

FINISH_CHECKS = [
    ("setup violations", r"^setup violation count (\d+)", lambda value: int(value) == 0),
    ("hold violations", r"^hold violation count (\d+)", lambda value: int(value) == 0),
    ("slew violations", r"^max slew violation count (\d+)", lambda value: int(value) == 0),
    ("fanout violations", r"^max fanout violation count (\d+)", lambda value: int(value) == 0),
    ("capacitance violations", r"^max cap violation count (\d+)", lambda value: int(value) == 0),
    ("minimum period", r"^\S+ period_min = (\S+)", lambda value: True),
]

CORNER_LINE = (r"^corner (\S+) setup_wns (\S+) setup_tns (\S+) "
               r"hold_wns (\S+) hold_tns (\S+)$")


def line(name, value, passes):
    print("%-28s %20s  %s" % (name, value, "ok" if passes else "FAIL"))
    return [] if passes else ["%s: %s" % (name, value)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("work", type=Path, help="work folder of the flow")
    parser.add_argument("design", help="top module")
    parser.add_argument("--synth", type=Path, help="synthesis folder, for the cell count")
    parser.add_argument("--equiv", type=Path, help="file holding the equivalence check's exit code")
    arguments = parser.parse_args()
    design = arguments.design
    reports = arguments.work / "reports" / "asap7" / design / "base"
    logs = arguments.work / "logs" / "asap7" / design / "base"
    failures = []

    # Size
    if arguments.synth:
        stat = arguments.synth / "stat.txt"
        match = re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat.read_text(), re.MULTILINE) \
            if stat.exists() else None
        if match:
            print("%-28s %20s" % ("cells after synthesis", match.group(1)))
        else:
            failures.append("no cell count in %s" % stat)
    metrics = logs / "6_report.json"
    if metrics.exists():
        values = json.loads(metrics.read_text())
        for key, name in (("finish__design__instance__count__stdcell", "cells after layout"),
                          ("finish__design__instance__count__macros", "macros")):
            if key in values:
                print("%-28s %20s" % (name, values[key]))
            else:
                failures.append("%s: not in %s" % (name, metrics))
    else:
        failures.append("final metrics missing: %s" % metrics)

    # Routing
    corners_report = reports / "6_corners.rpt"
    corners_text = corners_report.read_text() if corners_report.exists() else ""
    if not corners_text:
        failures.append("corner report missing: %s" % corners_report)
    nets = re.search(r"^nets (\d+) unrouted (\d+)$", corners_text, re.MULTILINE)
    if nets:
        failures += line("unrouted nets", "%s of %s" % (nets.group(2), nets.group(1)),
                         int(nets.group(2)) == 0)
    else:
        failures.append("unrouted nets: section missing")

    drc = reports / "5_route_drc.rpt"
    if drc.exists():
        count = drc.read_text().count("violation type:")
        failures += line("router DRC violations", count, count == 0)
    else:
        failures.append("router DRC report missing")

    # Timing at each corner
    found = {match[0]: match[1:] for match in re.findall(CORNER_LINE, corners_text, re.MULTILINE)}
    for corner in CORNERS:
        if corner not in found:
            failures.append("corner %s: section missing" % corner)
            continue
        setup_wns, setup_tns, hold_wns, hold_tns = (float(value) for value in found[corner])
        failures += line("%s setup WNS / TNS (ps)" % corner, "%.1f / %.1f" % (setup_wns, setup_tns),
                         setup_wns >= 0.0)
        failures += line("%s hold WNS / TNS (ps)" % corner, "%.1f / %.1f" % (hold_wns, hold_tns),
                         hold_wns >= 0.0)

    finish = reports / "6_finish.rpt"
    text = finish.read_text() if finish.exists() else ""
    if not text:
        failures.append("final report missing: %s" % finish)
    for name, pattern, passes in FINISH_CHECKS:
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            failures.append("%s: section missing" % name)
            continue
        failures += line(name, match.group(1), passes(match.group(1)))

    # Equivalence of the routed netlist
    if arguments.equiv:
        code = arguments.equiv.read_text().strip() if arguments.equiv.exists() else "missing"
        failures += line("equivalence exit code", code, code == "0")

    for failure in failures:
        print("FAIL " + failure)
    print("%s %s" % (design, "FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
