#!/usr/bin/env python3
"""Read cocotb results files and give each test group a verdict."""

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

# Exit code of coreutils timeout when the wall-clock limit ends a run
TIMEOUT_EXIT = 124

README = Path(__file__).resolve().parents[2] / "README.rst"
KNOWN_HEADING = "Known issues"
KNOWN_ENTRY = re.compile(r"^\s*[-*] ``([\w.]+)``")


def known_failures(readme=README):
    """Test names (group.test, or a whole group) listed as known issues in the README."""
    if not readme.exists():
        raise SystemExit(f"{readme} is missing, so the known-issues list cannot be read")
    names = set()
    inside = False
    lines = readme.read_text().splitlines()
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and set(lines[index + 1].strip()) <= set("=-~^") and lines[index + 1].strip()
        if underline:
            inside = line.strip() == KNOWN_HEADING
            continue
        match = KNOWN_ENTRY.match(line) if inside else None
        if match:
            names.add(match.group(1))
    return names


def read_group(folder, known=frozenset()):
    """Return (status, passed, failed, known failed, lines) for one group's build folder.

    status is one of: passed, failed, timeout, not-built. A failing test that
    the README lists as a known issue is reported and counted apart.
    """
    folder = Path(folder)
    known_failed = 0
    lines = []
    rc_file = folder / "sim.rc"
    results_file = folder / "results.xml"
    log_file = folder / "sim.log"
    if not rc_file.exists():
        return "not-built", 0, 1, 0, [f"{folder.name}: no simulator exit code, the group did not run"]
    rc_text = rc_file.read_text().strip()
    try:
        rc = int(rc_text)
    except ValueError:
        return "not-built", 0, 1, 0, [f"{folder.name}: unreadable simulator exit code {rc_text!r}"]
    if rc == TIMEOUT_EXIT:
        return "timeout", 0, 1, 0, [f"{folder.name}: wall-clock time-out"]
    # cocotb initializes only once the design has elaborated
    started = log_file.exists() and "Initialized cocotb" in log_file.read_text(errors="replace")
    if not results_file.exists():
        status = "failed" if started else "not-built"
        lines = [f"FAIL {folder.name}: no results.xml (simulator exit {rc}), see {log_file}"]
        if log_file.exists():
            errors = [line for line in log_file.read_text(errors="replace").splitlines() if "error" in line.lower()]
            lines.extend("  " + line.strip() for line in errors[:3])
        return status, 0, 1, 0, lines
    try:
        root = ElementTree.parse(results_file).getroot()
    except ElementTree.ParseError as error:
        return "failed", 0, 1, 0, [f"{folder.name}: results.xml does not parse: {error}"]

    passed = 0
    failed = 0
    for case in root.iter("testcase"):
        name = case.get("name", "?")
        problems = [child for child in case if child.tag in ("failure", "error")]
        skipped = [child for child in case if child.tag == "skipped"]
        if problems:
            message = problems[0].get("message", "") or (problems[0].text or "").strip()
            text = message.splitlines()[0] if message else problems[0].tag
            if f"{folder.name}.{name}" in known:
                known_failed += 1
                lines.append(f"KNOWN {folder.name}.{name}: {text}")
            else:
                failed += 1
                lines.append(f"FAIL {folder.name}.{name}: {text}")
        elif skipped:
            failed += 1
            lines.append(f"FAIL {folder.name}.{name}: skipped")
        else:
            passed += 1
            lines.append(f"pass {folder.name}.{name}")

    if passed + failed + known_failed == 0:
        lines.append(f"FAIL {folder.name}: results.xml lists no test")
        return "failed", 0, 1, 0, lines
    if rc != 0:
        errors = [line for line in log_file.read_text(errors="replace").splitlines() if line.startswith("ERROR")]
        if folder.name in known:
            known_failed += 1
            lines.append(f"KNOWN {folder.name}: simulator exit {rc}, see {log_file}")
        else:
            failed += 1
            lines.append(f"FAIL {folder.name}: simulator exit {rc}, see {log_file}")
        lines.extend("  " + line for line in errors[:5])
    status = "passed" if failed == 0 else "failed"
    return status, passed, failed, known_failed, lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="build folders of test groups")
    parser.add_argument("--summary", action="store_true", help="print the closing count over all groups")
    parser.add_argument("--status", action="store_true", help="print only the status word of one group")
    args = parser.parse_args()

    known = known_failures()
    if args.status:
        print(read_group(args.folders[0], known)[0])
        return 0

    total_passed = 0
    total_failed = 0
    total_known = 0
    bad_groups = []
    for folder in args.folders:
        status, passed, failed, known_failed, lines = read_group(folder, known)
        for line in lines:
            print(line)
        total_passed += passed
        total_failed += failed
        total_known += known_failed
        if status != "passed":
            bad_groups.append(f"{Path(folder).name} ({status})")
    if bad_groups:
        print("failing groups: " + ", ".join(bad_groups))
    if total_known:
        print(f"{total_known} failing as listed under Known issues in README.rst")
    if args.summary or len(args.folders) > 1:
        print(f"{total_passed} passed, {total_failed} failed")
    return 1 if bad_groups else 0


if __name__ == "__main__":
    sys.exit(main())
