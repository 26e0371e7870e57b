#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its catching case.

A mutant is killed only when its case fails on a check or on the testbench's
cycle watchdog. A build error, a crash before the closing line and a
wall-clock time-out are never kills and are reported as such.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

# Build target that goes with each test target
BUILD_TARGET = {"test-array": "array-build", "test-top": "tb-build", "test-alu": "alu-build"}

# The shipped array has eight processing elements, so unit mutants run that model alone.
ARRAY_ARGS = ["ARRAY_PES=8"]

# Coverage builds cost several times a plain one, so the runner builds plainly.
MAKE_ARGS = ["COVERAGE=0"]

KNOWN = "dv/tests/known_failures.list"


def case_args(test, case, jobs=1):
    if test == "test-top":
        return ["TB_CASE_ARGS=--stop-on-failure", f"TB_JOBS={jobs if case else 2}"] + (
            [f"TB_ONLY={case}"] if case else [])
    if test == "test-array":
        return ARRAY_ARGS + ([f"ARRAY_RUN_ARGS=--case {case}"] if case else [])
    if test == "test-alu" and not case:
        return []
    raise ValueError(f"no way to run case {case} of {test}")


def known_cases():
    names = set()
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            fields = line.split("#")[0].split()
            if len(fields) >= 3:
                names.add(fields[2])
    return names


def run_logged(command, log, timeout, env=None):
    """Run a command in its own process group, so that a time-out ends the
    simulators that make started as well. Returns the exit code, or None on a
    time-out."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def apply_mutant(row, work):
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved is followed only when its text is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))
    return index + 1


def verdict(test, case, text, code):
    """Reads one case's log. Returns killed, survived or an error text."""
    failed = re.findall(r"^FAIL (\S+)", text, re.M)
    ran = re.findall(r"^(?:PASS|FAIL|KNOWN) (\S+)", text, re.M)
    if test == "test-top":
        closing = re.search(r"^top: \d+ passed, (\d+) failed$", text, re.M)
    else:
        closing = re.search(r"^\d+ passed, (\d+) failed$", text, re.M)
    if not closing:
        return "stopped before its closing line, not a kill"
    if re.search(r"^CRASH ", text, re.M):
        return "simulator crashed, not a kill"
    if case and case not in ran:
        return f"case {case} did not run"
    if (failed if not case else [name for name in failed if name == case]):
        return "killed" if code != 0 else "failed a case but exited 0"
    if code != 0 or int(closing.group(1)) != 0:
        return "failed outside its case, not a kill"
    return "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--tests", nargs="*", help="run only rows whose test is one of these")
    parser.add_argument("--whole", action="store_true",
                        help="run the whole test target instead of the rows' cases")
    parser.add_argument("--case", help="comma-separated cases to run instead of the rows' own")
    parser.add_argument("--timeout", type=int, default=2400,
                        help="seconds for a row without its own time-out")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep each mutated copy and its build")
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
    known = known_cases()
    env = dict(os.environ)
    if shutil.which("ccache"):
        # Copies at the same depth share compiled objects
        env.setdefault("CCACHE_BASEDIR", root)

    def build(work, test, log):
        extra = ARRAY_ARGS if test == "test-array" else []
        return run_logged(["make", "-C", work, BUILD_TARGET[test]] + MAKE_ARGS + extra,
                          log + ".build.log", args.build_timeout, env)

    def run_case(work, test, case, log, limit, jobs=1):
        return run_logged(["make", "-C", work, test] + MAKE_ARGS + case_args(test, case, jobs),
                          log + ".log", limit, env)

    def row_cases(row):
        if args.whole:
            return []
        return [c for c in (args.case or row.get("case", "")).split(",") if c]

    def run_clean(test, cases):
        """Builds an unmutated copy, which fills the compiler cache for the
        mutants, and checks that their cases pass without a mutant."""
        work = os.path.join(args.work, "clean-" + test)
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(root, work, ignore=shutil.ignore_patterns("build", ".git"))
        code = build(work, test, work)
        if code != 0:
            return f"the unmutated copy does not build for {test}"
        joined = ",".join(cases) if cases else None
        code = run_case(work, test, joined, work, args.timeout, jobs=2)
        if code is None:
            return f"{test} {joined}: wall-clock time-out without a mutant"
        text = open(work + ".log").read()
        if code != 0 or verdict(test, None, text, code) != "survived":
            return f"{test} {joined}: fails without a mutant, see {work}.log"
        passed = re.findall(r"^PASS (\S+)", text, re.M)
        missing = [case for case in cases if case not in passed]
        if missing:
            return f"{test}: {', '.join(missing)} did not run, see {work}.log"
        if not args.keep:
            shutil.rmtree(work, ignore_errors=True)
        return None

    def run_one(row):
        ident = row["id"]
        if clean_errors.get(row["test"]):
            return "error", clean_errors[row["test"]], ""
        work = os.path.join(args.work, ident)
        log = os.path.join(args.work, ident)
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(root, work, ignore=shutil.ignore_patterns("build", ".git"))
        line = apply_mutant(row, work)
        if line is None:
            return "broken", "line gone", ""
        moved = f", now at line {line}" if str(line) != row["line"] else ""

        start = time.monotonic()
        code = build(work, row["test"], log)
        build_seconds = time.monotonic() - start
        if code is None:
            return "error", f"build time-out after {args.build_timeout} s, not a kill", moved
        if code != 0:
            return "broken", "does not build", moved

        cases = row_cases(row)
        own = not args.whole and not args.case
        limit = int(row["timeout"]) if row.get("timeout") and own else args.timeout
        results = []
        for case in cases or [None]:
            if case in known:
                return "error", f"case {case} is a listed known failure and cannot kill", moved
            start = time.monotonic()
            code = run_case(work, row["test"], case, log, limit)
            seconds = time.monotonic() - start
            label = row["test"] + (f" {case}" if case else "")
            timing = f"build {build_seconds:.0f} s, run {seconds:.0f} s"
            if code is None:
                return "error", f"{label}: wall-clock time-out after {limit} s, not a kill ({timing})", moved
            text = open(log + ".log").read()
            result = verdict(row["test"], case, text, code)
            if result == "killed":
                if not case:
                    names = re.findall(r"^FAIL (\S+)", text, re.M)
                    label += f" (first failing case {names[0]})"
                if not args.keep:
                    shutil.rmtree(work, ignore_errors=True)
                return "killed", f"killed by {label} ({timing})", moved
            if result != "survived":
                return "error", f"{label}: {result} ({timing})", moved
            results.append(f"{label} ({timing})")
        if not args.keep:
            shutil.rmtree(work, ignore_errors=True)
        return "survived", "SURVIVED " + ", ".join(results), moved

    # Longest time-out first, so that the slow rows overlap the quick ones
    rows.sort(key=lambda row: -int(row.get("timeout") or args.timeout))

    os.makedirs(args.work, exist_ok=True)
    counts = {"killed": 0, "survived": 0, "broken": 0, "error": 0}
    clean_errors = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        tests = sorted({row["test"] for row in rows})
        wanted = {test: [] for test in tests}
        for row in rows:
            for case in row_cases(row):
                if case not in wanted[row["test"]]:
                    wanted[row["test"]].append(case)
        start = time.monotonic()
        for test, error in zip(tests, pool.map(lambda test: run_clean(test, wanted[test]), tests)):
            clean_errors[test] = error
            print(f"unmutated {test}: {error or 'cases pass'}", flush=True)
        print(f"unmutated builds and cases took {time.monotonic() - start:.0f} s", flush=True)

        futures = {pool.submit(run_one, row): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result, text, moved = future.result()
            print(f"{row['id']} {row['file']}:{row['line']}{moved} {text}", flush=True)
            counts[result] += 1

    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['broken']} not built, {counts['error']} not decided")
    failed = counts["survived"] + counts["broken"] + counts["error"]
    print(f"{counts['killed']} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
