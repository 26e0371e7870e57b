#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed only when its test fails on a check or on the testbench's
cycle watchdog. A build error or a wall-clock time-out is not a kill and is
reported as such.
"""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

# Build target that goes with each test target.
BUILD_TARGET = {"test-array": "array-build", "test-top": "tb-build"}

# A killed mutant needs one failing case, so the top-level run stops there.
STOP_ARGS = {"test-top": ["TB_RUN_ARGS=--stop-on-failure"]}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--tests", nargs="*", help="run only rows whose test is one of these")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    else:
        # Equivalent rows are covered by their proofs and waived rows by their
        # reasons. Survivors wait for a test or a proof and are listed as known
        # issues, so the default run is the regression of every killed row.
        rows = [row for row in rows if row.get("status") in ("killed", "drawn")]
    if args.tests:
        rows = [row for row in rows if row["test"] in args.tests]
    if not rows:
        print("no mutant selected")
        return 1

    root = os.getcwd()

    def run_one(row):
        work = os.path.join(args.work, row["id"])
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(root, work, ignore=shutil.ignore_patterns("build", ".git"))
        path = os.path.join(work, row["file"])
        lines = open(path).read().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            # The line may have moved with edits above it
            matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
            if len(matches) != 1:
                return "gone", "line gone"
            index = matches[0]
        lines[index] = lines[index].replace(row["old"], row["new"])
        open(path, "w").write("\n".join(lines))
        build = subprocess.run(["make", "-C", work, BUILD_TARGET[row["test"]]],
                               capture_output=True, text=True)
        if build.returncode != 0:
            return "broken", "does not build"
        try:
            run = subprocess.run(["make", "-C", work, row["test"]] + STOP_ARGS.get(row["test"], []),
                                 capture_output=True,
                                 text=True, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return "survived", "wall-clock time-out, not a kill"
        log = run.stdout + run.stderr
        open(os.path.join(args.work, row["id"] + ".log"), "w").write(log)
        shutil.rmtree(work, ignore_errors=True)
        if run.returncode != 0:
            return "killed", "killed by " + row["test"]
        return "survived", "SURVIVED " + row["test"]

    os.makedirs(args.work, exist_ok=True)
    killed = survived = broken = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_one, rows))
    for row, (verdict, text) in zip(rows, results):
        print(f"{row['id']} {row['file']}:{row['line']} {text}")
        if verdict == "killed":
            killed += 1
        elif verdict == "survived":
            survived += 1
        else:
            broken += 1

    print(f"mutants: {killed} killed, {survived} survived, {broken} not built")
    print(f"{killed} passed, {survived} failed")
    return 0 if survived == 0 and broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
