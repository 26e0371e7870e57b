#!/usr/bin/env python3
"""Run the cases of the top-level lists in parallel, one simulator process each.

Every process runs one case with --only and the same lists and known-failure
file, so each case sees what it would see in a single run. A process that
crashes or stops before its closing line counts as one failure of its case.
The closing line sums every process.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time


def case_names(paths):
    names = []
    for path in paths:
        for line in open(path):
            fields = line.split("#")[0].split()
            if fields:
                names.append(fields[0])
    return names


def plan(order, times, jobs):
    # Each process takes the next case in order as soon as it is free, as the pool does
    unknown = [name for name in order if name not in times]
    free_at = [0.0] * max(1, jobs)
    for name in order:
        slot = free_at.index(min(free_at))
        free_at[slot] += times.get(name, 0.0)
    total = sum(times.get(name, 0.0) for name in order)
    print(f"plan: {len(order)} cases, {total:.0f} s in all, {max(free_at):.0f} s on {jobs} processes")
    if unknown:
        print(f"plan: no time for {len(unknown)} cases: " + ", ".join(unknown))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command and its plus arguments")
    parser.add_argument("--known", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="", help="comma-separated case names")
    parser.add_argument("--stop-on-failure", action="store_true",
                        help="start no further case once one has failed")
    parser.add_argument("--times", help="file of case run times, read for the order and rewritten")
    parser.add_argument("--order", help="file of case run times, read for the order when --times is absent")
    parser.add_argument("--plan", action="store_true",
                        help="print the wall time that the times give for --jobs processes, and run nothing")
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()

    names = case_names(args.lists)
    if args.only:
        wanted = args.only.split(",")
        missing = [name for name in wanted if name not in names]
        if missing:
            print("no case named " + ", ".join(missing))
            print("top: 0 passed, 1 failed")
            return 1
        names = [name for name in names if name in wanted]

    # Longest first, by the last run's times or else the committed ones, and
    # cases of unknown length ahead of all
    times = {}
    source = args.times if args.times and os.path.exists(args.times) else args.order
    if source and os.path.exists(source):
        for line in open(source):
            fields = line.split("#")[0].split()
            if len(fields) == 2:
                times[fields[0]] = float(fields[1])
    order = sorted(names, key=lambda name: -times.get(name, float("inf")))

    if args.plan:
        return plan(order, times, args.jobs)

    command = shlex.split(args.sim)
    failed_once = []

    def run(name):
        if args.stop_on_failure and failed_once:
            return name, None, 0.0
        start = time.monotonic()
        process = subprocess.run(command + ["--only", name, "--known", args.known] + args.lists,
                                 stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                 errors="replace")
        seconds = time.monotonic() - start
        if process.returncode != 0:
            failed_once.append(name)
        return name, process, seconds

    passed = failed = known = 0
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, process, seconds in pool.map(run, order):
            if process is None:
                continue
            times[name] = seconds
            text = process.stdout
            closing = re.search(r"^top: (\d+) passed, (\d+) failed$", text, re.M)
            listed = re.search(r"^top: (\d+) listed known failures$", text, re.M)
            for line in text.splitlines():
                if not line.startswith("top: "):
                    print(line)
            if not closing:
                print(f"CRASH {name} (exit {process.returncode} before its closing line)")
                failed += 1
                failures.append(name)
            else:
                passed += int(closing.group(1))
                failed += int(closing.group(2))
                known += int(listed.group(1)) if listed else 0
                if int(closing.group(2)):
                    failures.append(name)
                elif process.returncode != 0 and not listed:
                    print(f"CRASH {name} (exit {process.returncode} after a passing closing line)")
                    failed += 1
                    failures.append(name)
            sys.stdout.flush()

    if args.times:
        with open(args.times, "w") as handle:
            for name in sorted(times, key=lambda name: -times[name]):
                handle.write(f"{name} {times[name]:.1f}\n")
    for name in failures:
        print(f"failed: {name}")
    if known:
        print(f"top: {known} listed known failures")
    print(f"top: {passed} passed, {failed} failed")
    return 1 if failed or not (passed + known) else 0


if __name__ == "__main__":
    sys.exit(main())
