#!/usr/bin/env python3
"""Run test groups on seeds other than their CI seed, with longer runs."""

import argparse
import os
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from results import known_failures, read_group

# Seeds are spread by a prime, so no group's CI seed is drawn again
SEED_STEP = 7919


def seeds_of(ci_seed, first, count):
    return [ci_seed + SEED_STEP * index for index in range(first, count + 1)]


class SeedGate:
    """Let no seed start once the time limit has passed, and let a started seed finish."""

    def __init__(self, hours):
        self.deadline = time.time() + hours * 3600 if hours else None
        self.started = set()
        self.lock = threading.Lock()

    def admit(self, index):
        with self.lock:
            if index not in self.started and self.deadline is not None and time.time() > self.deadline:
                return False
            self.started.add(index)
            return True


def run_one(index, group, seed, args, known, gate):
    if not gate.admit(index):
        return None
    folder = Path(args.build) / f"seed_{seed}"
    env = dict(os.environ, RK_TEST_SCALE=str(args.scale))
    command = ["make", "--no-print-directory", f"run-{group}", f"{group}_SEED={seed}", f"BUILD={folder}",
               f"SIM_WALL_SECONDS={args.wall_seconds}"]
    start = time.time()
    subprocess.run(command, env=env, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    seconds = time.time() - start
    status, passed, failed, known_failed, lines = read_group(folder / "test" / group, known)
    failures = [line for line in lines if line.startswith(("FAIL", "KNOWN"))]
    line = f"{group:<20} seed {seed:<8} {status:<9} {passed:3} passed {failed:3} failed {seconds:6.0f} s"
    if known_failed:
        line += f" ({known_failed} known)"
    print(line + "".join("\n    " + failure for failure in failures[:3]), flush=True)
    return status == "passed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("groups", nargs="+", help="GROUP:CI_SEED pairs")
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--first", type=int, default=1, help="first seed to run, to go on with a sweep cut short")
    parser.add_argument("--scale", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--hours", type=float, default=0, help="start no further seed after this long (0: no limit)")
    parser.add_argument("--wall-seconds", type=int, default=1800)
    parser.add_argument("--build", default="build/regress")
    args = parser.parse_args()

    known = known_failures()
    seed_count = args.seeds - args.first + 1
    sweeps = []
    for pair in args.groups:
        group, _, ci_seed = pair.partition(":")
        sweeps.append([(group, seed) for seed in seeds_of(int(ci_seed or 1), args.first, args.seeds)])

    # Every group on its first seed before any on its second, so a sweep cut
    # short still leaves whole seeds
    runs = [(index, *sweep[index]) for index in range(seed_count) for sweep in sweeps]
    gate = SeedGate(args.hours)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda run: run_one(*run, args, known, gate), runs))

    ran = [verdict for verdict in verdicts if verdict is not None]
    failed = ran.count(False)
    print(f"{len(ran) - failed} of {len(ran)} group runs passed")
    skipped = len(verdicts) - len(ran)
    if skipped:
        seeds_run = len(gate.started)
        print(f"time limit: {seeds_run} of {seed_count} seeds ran, {skipped} group runs not started")
    return 1 if failed or skipped else 0


if __name__ == "__main__":
    sys.exit(main())
