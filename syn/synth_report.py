#!/usr/bin/env python3
"""Summarize the synthesis reports of one build: size, slack and worst paths.

Slack is given twice. The timing report checks the constraints with wires by
fan-out and no buffers added, so a wide net is far slower there than after
layout, and its slack is shown for finding such nets. The layout estimate adds
the buffers, wires and clock tree that layout will add, and it decides the
verdict. A missing report or line fails.
"""

import argparse
import re
import sys
from collections import defaultdict
from fnmatch import fnmatch
from pathlib import Path

UNIT_DEPTH = 2


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.exists():
        raise ReportError("report missing: %s" % path)
    return path.read_text()


def field(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError("no %s in the reports" % name)
    return match.group(1)


def unit_of(pin):
    """The instance path of a pin, cut to UNIT_DEPTH levels."""
    name = re.sub(r"\$.*", "", pin.split("/")[0])
    levels = [level for level in name.split(".")[:-1] if level]
    return ".".join(levels[:UNIT_DEPTH]) or "(top)"


def register_of(pin):
    return re.sub(r"\$[^/]*", "", pin).rsplit("/", 1)[0]


def cell_counts(stat, macro_pattern):
    """Cell and macro counts of the top module in the cell usage report."""
    cells = int(field(stat, r"^\s*(\d+)\s+\S+\s+cells$", "cell count"))
    macros = defaultdict(int)
    for count, name in re.findall(r"^\s*(\d+)\s+\S+\s+(\S+)$", stat, re.MULTILINE):
        if fnmatch(name, macro_pattern):
            macros[name] += int(count)
    return cells, macros


def timed_paths(text):
    """Paths of the timing report: endpoint, startpoint, slack and stages."""
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text):
        head = re.match(r"Endpoint (\S+), slack ([-\d.]+)", block)
        start = re.search(r"^Startpoint (\S+)", block, re.MULTILINE)
        if not head or not start:
            continue
        stages = []
        for line in block.splitlines():
            stage = re.match(r"\s*([\d.]+)\s+[\d.]+\s+[v^]\s+(\d+)\s+[\d.]+\s+[\d.]+\s+"
                             r"\S+ -> \S+ \((\S+)\)", line)
            if stage:
                stages.append((float(stage.group(1)), int(stage.group(2)), stage.group(3)))
        if not stages:
            raise ReportError("path to %s has no stages" % head.group(1))
        paths.append({
            "end": head.group(1),
            "start": start.group(1),
            "slack": float(head.group(2)),
            "stages": stages,
        })
    return paths


def estimated_paths(text):
    paths = []
    for block in re.split(r"\n(?=Path from )", text):
        head = re.match(r"Path from (\S+) to (\S+): .* slack (\S+)", block)
        if not head:
            continue
        stages = []
        for line in block.splitlines()[2:]:
            stage = re.match(r"\s*[\d.]+\s+[\d.]+\s+[\d.]+\s+(\d+)\s+(\S+)", line)
            if stage:
                stages.append((0.0, int(stage.group(1)), stage.group(2)))
        paths.append({
            "start": head.group(1),
            "end": head.group(2),
            "slack": float(head.group(3)),
            "stages": stages,
        })
    return paths


def logic(stages):
    """The path's depth and its slowest stages, for a reader of the RTL."""
    cells = [re.sub(r"_ASAP7.*|x\d.*", "", cell) for _, _, cell in stages]
    text = "%d cells" % len(stages)
    slow = sorted(stages, reverse=True)[:2]
    if slow and slow[0][0] > 0.0:
        text += ", slowest " + ", ".join(
            "%s fan-out %d %.0f ps" % (re.sub(r"_ASAP7.*", "", cell), fanout, delay)
            for delay, fanout, cell in slow)
    wide = max(stages, key=lambda stage: stage[1])
    text += ", widest fan-out %d" % wide[1]
    if "FAx1" in cells or "HAxp5" in cells:
        text += ", adder"
    return text


def word_of(pin):
    return re.sub(r"\[\d+\]", "", register_of(pin))


def print_paths(title, paths, count):
    """The worst path of each pair of start and end words, so the bits of one
    word do not fill the list."""
    print("\n%s" % title)
    seen = set()
    worst = []
    for path in sorted(paths, key=lambda path: path["slack"]):
        pair = (word_of(path["start"]), word_of(path["end"]))
        if pair not in seen:
            seen.add(pair)
            worst.append(path)
    groups = defaultdict(list)
    for path in worst[:count]:
        groups[unit_of(path["end"])].append(path)
    for unit, members in sorted(groups.items(), key=lambda item: item[1][0]["slack"]):
        print("  %s" % unit)
        for path in members:
            print("    %8.1f  %s -> %s" % (path["slack"], register_of(path["start"]),
                                           register_of(path["end"])))
            print("              %s" % logic(path["stages"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="output folder of one synthesis run")
    parser.add_argument("--macros", default="fake*", help="name pattern of the macro cells")
    parser.add_argument("--paths", type=int, default=10, help="worst paths to list")
    arguments = parser.parse_args()
    folder = arguments.folder

    try:
        results = read(folder, "results.txt")
        registers = int(field(results, r"^registers (\d+)", "register count"))
        area = float(field(results, r"^area (\S+)", "area"))
        worst = float(field(read(folder, "wns.txt"), r"(-?[\d.]+)", "worst slack"))
        total = float(field(read(folder, "tns.txt"), r"(-?[\d.]+)", "total slack"))
        cells, macros = cell_counts(read(folder, "stat.txt"), arguments.macros)
        paths = timed_paths(read(folder, "paths.txt"))
        if worst < 0.0 and not paths:
            raise ReportError("negative slack but no path in the timing report")
        endpoints = re.findall(r"^Endpoint (\S+), slack ([-\d.]+)", read(folder, "endpoints.txt"),
                               re.MULTILINE)
        estimate = estimated_paths(read(folder, "estimate.txt"))
        if not estimate:
            raise ReportError("no path in the layout estimate")
    except ReportError as error:
        print("FAIL %s" % error)
        return 1

    estimated_worst = min(path["slack"] for path in estimate)
    print("%-34s %12d" % ("cells", cells))
    print("%-34s %12d" % ("flops", registers))
    print("%-34s %12d  %s" % ("macros", sum(macros.values()),
                              " ".join("%s:%d" % item for item in sorted(macros.items()))))
    print("%-34s %12.1f" % ("area (um2)", area))
    print("%-34s %12.1f" % ("worst slack, before repair (ps)", worst))
    print("%-34s %12.1f" % ("total negative slack, before repair", total))
    print("%-34s %12.1f" % ("worst slack, layout estimate (ps)", estimated_worst))

    failing = defaultdict(list)
    for end, slack in endpoints:
        if float(slack) < 0.0:
            failing[unit_of(end)].append(float(slack))
    if failing:
        print("\nFailing endpoints before repair, by unit (of the %d worst listed)" % len(endpoints))
        for unit, slacks in sorted(failing.items(), key=lambda item: min(item[1])):
            print("  %-40s %6d  worst %8.1f  total %10.1f" % (unit, len(slacks), min(slacks),
                                                             sum(slacks)))

    print_paths("Worst paths before repair, by unit of the endpoint", paths, arguments.paths)
    print_paths("Latest paths of the layout estimate, by unit of the endpoint", estimate,
                arguments.paths)

    extra = folder / "extra_paths.txt"
    if extra.exists():
        print("\nFurther paths before repair")
        for line in extra.read_text().splitlines():
            heading = re.match(r"== (.*)", line)
            path = re.match(r"Endpoint (\S+), slack ([-\d.]+), from (\S+)", line)
            if heading:
                print("  %s" % heading.group(1))
            elif path:
                print("    %8.1f  %s -> %s" % (float(path.group(2)), register_of(path.group(3)),
                                               register_of(path.group(1))))

    verdict = "met" if estimated_worst >= 0.0 else "FAIL"
    print("\n%s clock %s" % ("timing", verdict))
    return 0 if verdict == "met" else 1


if __name__ == "__main__":
    sys.exit(main())
