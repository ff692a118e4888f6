#!/usr/bin/env python3
"""Run the enabled mutants, each in its own copy of the tree.

Every mutant is first elaborated in synthesis, in each build whose file list
holds the mutated file, and one that does not elaborate is not built and never
simulated. A mutant is killed when its test group fails, by a failed check or
by the testbench's cycle watchdog. The group stops at its first failed test,
which is the test that would fail first in a whole run, unless the README
lists a known failure in that group. A row marked equivalent runs its proof, an
eqy or SymbiYosys file named in the reason column, in place of the test group,
and passes only if the proof passes. A build error or a wall-clock time-out is not a kill. The run
fails if an enabled row survives without a waiver, if a row cannot be applied
or built, if a proof does not pass, or if more than two rows are waived.
"""

import argparse
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from results import known_failures  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "old", "new", "group", "state", "reason"]
COPIED = ["Makefile", "README.rst", "rtl", "dv", "tools", "sw"]
WAIVER_LIMIT = 2
MAKE_WALL_SECONDS = 900
# A group's own wall-clock limit, raised for mutants, which run many at once
SIM_WALL_SECONDS = 800
ELAB_WALL_SECONDS = 300
PROOF_WALL_SECONDS = 900
PROOF_JOBS = 2
EQUIV = Path("dv") / "mutants" / "equiv"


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


def group_tops():
    """The top module of every test group, from the tests.mk files."""
    tops = {}
    for listing in sorted((ROOT / "dv").rglob("tests.mk")):
        for line in listing.read_text().splitlines():
            match = re.match(r"(\w+)_TOP\s*:?=\s*(\S+)", line)
            if match:
                tops[match.group(1)] = match.group(2)
    return tops


def start_order(rows):
    """Longest rows first: proofs, waived rows that run their whole group, then loopback groups."""
    tops = group_tops()

    def rank(row):
        if row["state"] == "equivalent":
            return 0
        if row["state"] == "waived":
            return 1
        return 2 if tops.get(row["group"]) == "tb_loopback" else 3

    return sorted(rows, key=rank)


class Slots:
    """Job slots shared with the calling make through its job server.

    make holds one slot for this script, which the first row takes. Every
    further row waits for a token from the job server, one thread at a time as
    a make would, so the rows and the other CI targets together keep to make's
    -j. Without a job server the rows run -j at a time, as before.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.reading = threading.Lock()
        self.own_free = True
        self.read_fd, self.write_fd = self.job_server()

    @staticmethod
    def job_server():
        auth = re.findall(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not auth:
            return None, None
        try:
            if auth[-1].startswith("fifo:"):
                fd = os.open(auth[-1][len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
                return fd, fd
            read_fd, write_fd = (int(fd) for fd in auth[-1].split(","))
            os.fstat(read_fd)
            os.fstat(write_fd)
            return read_fd, write_fd
        except (OSError, ValueError):
            return None, None

    def take_own(self):
        with self.lock:
            if self.own_free or self.read_fd is None:
                self.own_free = False
                return True
            return False

    def acquire(self):
        with self.reading:
            while not self.take_own():
                ready, _, _ = select.select([self.read_fd], [], [], 1.0)
                if not ready:
                    continue
                try:
                    return os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
        return None

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif token:
            os.write(self.write_fd, token)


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


def elab_targets(row, target):
    """The elab-<list> targets of the file lists that hold the mutated file."""
    targets = []
    for listing in sorted((target / "rtl").glob("*.f")):
        if row["file"] not in listing.read_text().split():
            continue
        name = "elab-" + listing.stem
        known = subprocess.run(["make", "-C", str(target), "-n", name],
                               stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        if known.returncode == 0:
            targets.append(name)
    return targets


def elaborate(row, target):
    """Elaborate the mutated builds in synthesis; return an error text or None."""
    targets = elab_targets(row, target)
    if not targets:
        return "no elab target lists %s" % row["file"]
    log = target / "elab.log"
    with log.open("w") as handle:
        for name in targets:
            try:
                result = subprocess.run(["make", "-C", str(target), name], stdout=handle,
                                        stderr=subprocess.STDOUT, timeout=ELAB_WALL_SECONDS)
            except subprocess.TimeoutExpired:
                return "%s: wall-clock limit" % name
            if result.returncode != 0:
                return "%s failed, see %s" % (name, log)
    return None


def proof_of(row, target):
    names = [word for word in row["reason"].split() if word.endswith((".eqy", ".sby"))]
    return target / EQUIV / names[0] if len(names) == 1 else None


def prove(row, target):
    """Run the row's proof on the copy against the unchanged file."""
    config = proof_of(row, target)
    if config is None:
        return "not-proved", "no .eqy or .sby file named in the reason column"
    if not config.exists():
        return "not-proved", "%s is missing" % config.name
    work = Path("build") / "equiv" / config.stem
    tool = "sby" if config.suffix == ".sby" else "eqy"
    log = target / "equiv.log"
    try:
        with log.open("w") as handle:
            process = subprocess.Popen([tool, "-f", "-j", str(PROOF_JOBS), "-d", str(work),
                                        str(config.relative_to(target))],
                                       cwd=target, stdout=handle, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                returncode = process.wait(timeout=PROOF_WALL_SECONDS)
            except subprocess.TimeoutExpired:
                # The solvers outlive their parent, so end the whole group
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                return "not-proved", "%s: wall-clock limit" % config.name
    except OSError as error:
        return "not-proved", "%s: %s" % (config.name, error)
    # Only an exit of 0 with the tool's own PASS line counts
    passed = re.search(r"DONE \(PASS, rc=0\)", log.read_text(errors="replace"))
    if returncode == 0 and passed:
        return "equivalent", "%s passed" % config.name
    return "not-proved", "%s: %s exit %d, see %s" % (config.name, tool, returncode, log)


def run_row(row, work, known, slots):
    token = slots.acquire()
    try:
        start = time.monotonic()
        row, verdict, detail = judge_row(row, work, known)
        return row, verdict, detail, time.monotonic() - start
    finally:
        slots.release(token)


def judge_row(row, work, known):
    target = work / row["id"]
    copy_tree(target)
    if row["state"] == "equivalent":
        gold = target / "build" / "equiv" / "gold" / row["file"]
        gold.parent.mkdir(parents=True, exist_ok=True)
        source = target / row["file"]
        if source.exists():
            shutil.copy2(source, gold)
    error = apply(row, target)
    if error:
        return row, "not-applied", error
    error = elaborate(row, target)
    if error:
        return row, "not-built", error
    if row["state"] == "equivalent":
        verdict, detail = prove(row, target)
        return row, verdict, detail
    if not row["group"]:
        return row, "not-run", "no test group named"
    # A known failure must not end the group early and pass for a kill
    group_known = row["group"] in known or any(name.startswith(row["group"] + ".") for name in known)
    environment = dict(os.environ)
    environment.pop("COCOTB_MAX_FAILURES", None)
    if not group_known:
        environment["COCOTB_MAX_FAILURES"] = "1"
    log = target / "make.log"
    try:
        with log.open("w") as handle:
            subprocess.run(["make", "-C", str(target), "test-" + row["group"],
                            "SIM_WALL_SECONDS=%d" % SIM_WALL_SECONDS],
                           stdout=handle, stderr=subprocess.STDOUT, timeout=MAKE_WALL_SECONDS,
                           env=environment)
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
    parser.add_argument("--work", type=Path, default=WORK, help="folder of the copies")
    parser.add_argument("--only", nargs="+", metavar="ROW", help="run these rows, enabled or not")
    args = parser.parse_args()

    rows = read_table()
    units = enabled_units()
    chosen = [row for row in rows if unit_of(row) in units]
    if args.only:
        unknown = sorted(set(args.only) - {row["id"] for row in rows})
        if unknown:
            sys.exit("no such rows: %s" % ", ".join(unknown))
        chosen = [row for row in rows if row["id"] in args.only]
    waived = [row for row in rows if row["state"] == "waived"]
    problems = []
    if len(waived) > WAIVER_LIMIT:
        problems.append("%d rows are waived, at most %d may be" % (len(waived), WAIVER_LIMIT))
    for row in waived:
        if not row["reason"].strip():
            problems.append("%s is waived without a reason" % row["id"])

    args.work.mkdir(parents=True, exist_ok=True)
    print("mutants: %d rows, %d chosen (units: %s)" % (len(rows), len(chosen), ", ".join(sorted(units)) or "none"))
    known = known_failures()
    slots = Slots()
    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_row, row, args.work.resolve(), known, slots) for row in start_order(chosen)]
        for future in as_completed(futures):
            row, verdict, detail, seconds = future.result()
            results.append((row, verdict, detail, seconds))
            print("%-6s %-10s %4.0fs %s:%s  %s" % (row["id"], verdict, seconds, row["file"], row["line"], detail),
                  flush=True)
    results.sort(key=lambda result: chosen.index(result[0]))

    counts = {}
    report = ["\t".join(["id", "file", "line", "group", "verdict", "seconds", "detail"])]
    for row, verdict, detail, seconds in results:
        counts[verdict] = counts.get(verdict, 0) + 1
        report.append("\t".join([row["id"], row["file"], row["line"], row["group"], verdict, "%.0f" % seconds, detail]))
        if verdict == "killed" or verdict == "equivalent":
            continue
        if verdict == "survived" and row["state"] == "waived":
            continue
        problems.append("%s %s" % (row["id"], verdict))
    (args.work / "results.tsv").write_text("\n".join(report) + "\n")

    print("%d killed, %d equivalent, %d survived, %d not built, run or proved" % (
        counts.get("killed", 0), counts.get("equivalent", 0), counts.get("survived", 0),
        sum(value for key, value in counts.items() if key not in ("killed", "equivalent", "survived"))))
    for problem in problems:
        print("FAIL " + problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
