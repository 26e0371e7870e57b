#!/usr/bin/env python3
"""Sum the results of one test suite's logs, with the listed known failures apart."""
import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", required=True)
    parser.add_argument("--known", default="dv/tests/known_failures.list")
    parser.add_argument("logs", nargs="+", help="NAME=PATH, one per log")
    args = parser.parse_args()

    known = set()
    for line in open(args.known):
        line = line.split("#")[0].split()
        if len(line) >= 3 and line[0] == args.suite:
            known.add((line[1], line[2]))

    passed = failed = known_failed = 0
    for item in args.logs:
        name, path = item.split("=", 1)
        try:
            text = open(path).read()
        except OSError:
            print(f"{args.suite}/{name}: no log")
            failed += 1
            continue
        closing = re.findall(r"^(\d+) passed, (\d+) failed$", text, re.M)
        if not closing:
            print(f"{args.suite}/{name}: stopped before its closing line")
            failed += 1
            continue
        log_passed, log_failed = (int(n) for n in closing[-1])
        names = re.findall(r"^failed: (\S+)", text, re.M)
        if len(names) != log_failed:
            print(f"{args.suite}/{name}: {log_failed} failed but {len(names)} named")
            failed += 1
        passed += log_passed
        for test in names:
            if (name, test) in known:
                print(f"{args.suite}/{name}: {test} failed, a listed known issue")
                known_failed += 1
            else:
                print(f"{args.suite}/{name}: {test} FAILED")
                failed += 1
        for log_name, test in sorted(known):
            if log_name == name and test not in names:
                print(f"{args.suite}/{name}: known issue {test} now passes")

    print(f"{args.suite}: {known_failed} listed known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
