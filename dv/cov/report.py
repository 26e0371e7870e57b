#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from merged Verilator coverage."""

import argparse
import collections
import glob
import os
import re
import sys

RTL_DIR = "rtl/"
MODEL_DIR = "rtl/models/"
POINT_NAME = re.compile(r"``(cp_[a-z0-9_]+)``")


class Failure(Exception):
    pass


# LCOV
def read_info(path):
    """Per source file: {line: count} and an empty branch map, filled from the .dat file."""
    files = {}
    current = None
    with open(path) as info:
        for number, raw in enumerate(info, 1):
            line = raw.strip()
            if not line or line.startswith("TN:"):
                continue
            key, _, value = line.partition(":")
            if key == "SF":
                current = files.setdefault(value, ({}, {}))
            elif key == "end_of_record":
                current = None
            elif current is None:
                raise Failure(f"{path}:{number}: record outside a source file: {line}")
            elif key == "DA":
                fields = value.split(",")
                current[0][int(fields[0])] = current[0].get(int(fields[0]), 0) + int(fields[1])
            elif key in ("BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"):
                continue
            else:
                raise Failure(f"{path}:{number}: unparsed line: {line}")
    return files


def rtl_files(files):
    return {name: data for name, data in files.items()
            if name.startswith(RTL_DIR) and not name.startswith(MODEL_DIR)}


# EXCLUSIONS
def read_exclusions(path, files):
    """Rows of file, lines, source text of the first line, reason."""
    excluded = collections.defaultdict(set)
    errors = []
    with open(path) as table:
        for number, raw in enumerate(table, 1):
            row = raw.rstrip("\n")
            if not row.strip() or row.startswith("#"):
                continue
            fields = row.split("\t")
            where = f"{path}:{number}"
            if len(fields) != 4 or not all(field.strip() for field in fields):
                errors.append(f"{where}: needs file, lines, source and reason, tab separated")
                continue
            name, span, source, reason = (field.strip() for field in fields)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                errors.append(f"{where}: lines must be N or N-M, not '{span}'")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if not os.path.isfile(name):
                errors.append(f"{where}: {name} does not exist")
                continue
            with open(name) as text:
                lines = text.read().split("\n")
            if last < first or last > len(lines):
                errors.append(f"{where}: lines {span} are not all in {name}")
                continue
            if lines[first - 1].strip() != source:
                errors.append(f"{where}: line {first} of {name} now reads "
                              f"'{lines[first - 1].strip()}', not '{source}'")
                continue
            points = files.get(name, ({}, {}))[0]
            if first not in points:
                errors.append(f"{where}: line {first} of {name} is not a coverage point")
                continue
            if len(reason.split()) < 3:
                errors.append(f"{where}: the reason must say why the lines cannot be reached")
                continue
            excluded[name].update(line for line in range(first, last + 1) if line in points)
    return excluded, errors


# COVER POINTS
def plan_points(path):
    """Cover point names in the test plan's cover point table."""
    with open(path) as plan:
        text = plan.read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=]+\n|\Z)", text, re.S | re.M)
    if not match:
        raise Failure(f"{path}: no 'Cover points' section")
    names = []
    for name in POINT_NAME.findall(match.group(1)):
        if name not in names:
            names.append(name)
    if not names:
        raise Failure(f"{path}: the 'Cover points' section lists no point")
    return names


def read_known(path):
    """Cover points listed as known misses (suite cov), each with its reason."""
    known = {}
    with open(path) as listing:
        for line in listing:
            fields = line.split("#")[0].split(None, 3)
            if len(fields) >= 3 and fields[0] == "cov":
                if len(fields) < 4:
                    raise Failure(f"{path}: cover point {fields[2]} is listed without a reason")
                known[fields[2]] = fields[3].strip()
    return known


def read_dat(path):
    """User points as (label, hierarchy, count), and branch points per source file
    as {(line, column, arm): count} summed over instances."""
    points = []
    branches = collections.defaultdict(dict)
    with open(path, encoding="latin-1") as dat:
        for number, raw in enumerate(dat, 1):
            if raw.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", raw)
            if not match:
                raise Failure(f"{path}:{number}: unparsed line")
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01")[1:])
            count = int(match.group(2))
            page = fields.get("page", "")
            if page.startswith("v_user"):
                points.append((fields.get("o", ""), fields.get("h", ""), count))
            elif page.startswith("v_branch"):
                key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
                arms = branches[fields["f"]]
                arms[key] = arms.get(key, 0) + count
    return points, branches


def add_branches(files, branches):
    for name, arms in branches.items():
        if name in files:
            files[name][1].update(arms)


# FIGURES
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(name, units):
    for unit, members in units.items():
        if name in members:
            return unit
    return "other"


def read_units():
    """RTL units named by their file lists, in the order of the lists."""
    units = collections.OrderedDict()
    for path in sorted(glob.glob(os.path.join(RTL_DIR, "*.f"))):
        unit = os.path.splitext(os.path.basename(path))[0]
        if unit == "ozp_pka":
            continue
        with open(path) as listing:
            for entry in listing:
                entry = entry.strip()
                if entry.endswith(".v") and not any(entry in m for m in units.values()):
                    units.setdefault(unit, set()).add(entry)
    return units


def figures(files, excluded):
    rows = {}
    for name, (lines, branches) in sorted(files.items()):
        skip = excluded.get(name, set())
        line_counts = [count for line, count in lines.items() if line not in skip]
        branch_counts = [count for key, count in branches.items() if key[0] not in skip]
        rows[name] = (sum(1 for c in line_counts if c), len(line_counts),
                      sum(1 for c in branch_counts if c), len(branch_counts), len(skip))
    return rows


def print_table(title, rows):
    print(f"{title:<28} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7} {'excl':>5}")
    for name, (lh, lt, bh, bt, ex) in rows.items():
        print(f"{name:<28} {lh:>7}/{lt:<7} {percent(lh, lt):>6.1f}% "
              f"{bh:>7}/{bt:<7} {percent(bh, bt):>6.1f}% {ex:>5}")


def total(rows):
    return tuple(sum(row[i] for row in rows) for i in range(5))


def missed(files, excluded, limit):
    """Source lines never reached, largest runs first."""
    runs = []
    for name, (lines, _) in files.items():
        skip = excluded.get(name, set())
        cold = sorted(line for line, count in lines.items() if not count and line not in skip)
        start = None
        for i, line in enumerate(cold):
            if start is None:
                start = line
            if i + 1 == len(cold) or cold[i + 1] > line + 3:
                size = sum(1 for l in cold if start <= l <= line)
                runs.append((size, name, start, line))
                start = None
    runs.sort(key=lambda run: (-run[0], run[1], run[2]))
    return runs[:limit]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True, help="merged lcov file")
    parser.add_argument("--dat", required=True, help="merged Verilator coverage file")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.tsv")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--known", default="dv/tests/known_failures.list",
                        help="listed known issues; rows of suite cov name cover points missed today")
    parser.add_argument("--bench", action="append", default=[],
                        help="NAME=PREFIX, the .info and .dat files of one testbench, printed for information")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--missed", type=int, default=25, help="missed line runs to print")
    args = parser.parse_args()

    failures = []
    try:
        files = rtl_files(read_info(args.info))
        if not files:
            raise Failure(f"{args.info}: no RTL file in the coverage data")
        excluded, errors = read_exclusions(args.exclusions, files)
        failures += errors
        listed = plan_points(args.plan)
        known = read_known(args.known)
        user, branches = read_dat(args.dat)
        add_branches(files, branches)
    except (Failure, OSError) as error:
        print(f"FAIL {error}")
        print("coverage: FAIL")
        return 1

    # per file and per unit
    rows = figures(files, excluded)
    units = read_units()
    print_table("file", rows)
    print()
    by_unit = collections.OrderedDict()
    for name, row in rows.items():
        by_unit.setdefault(unit_of(name, units), []).append(row)
    print_table("unit", {unit: total(r) for unit, r in sorted(by_unit.items())})
    lh, lt, bh, bt, ex = total(rows.values())
    print()
    for entry in args.bench:
        bench, _, prefix = entry.partition("=")
        try:
            bench_files = rtl_files(read_info(prefix + ".info"))
            add_branches(bench_files, read_dat(prefix + ".dat")[1])
            bench_rows = figures(bench_files, excluded)
        except (Failure, OSError) as error:
            failures.append(f"bench {bench}: {error}")
            continue
        blh, blt, bbh, bbt, _ = total(bench_rows.values())
        print(f"bench {bench}: lines {blh}/{blt} of its own files, branches {bbh}/{bbt}")
    print(f"total: lines {lh}/{lt} ({percent(lh, lt):.1f}%), branches {bh}/{bt} "
          f"({percent(bh, bt):.1f}%), {ex} lines excluded")
    if percent(lh, lt) < args.threshold:
        failures.append(f"line coverage {percent(lh, lt):.1f}% is below {args.threshold:.0f}%")
    if percent(bh, bt) < args.threshold:
        failures.append(f"branch coverage {percent(bh, bt):.1f}% is below {args.threshold:.0f}%")

    # largest gaps
    print()
    print("largest runs of missed lines:")
    for size, name, first, last in missed(files, excluded, args.missed):
        print(f"  {size:>4} {name}:{first}-{last}")

    # cover points: every instance of a listed label must be hit
    print()
    labels = collections.OrderedDict()
    for label, hierarchy, count in user:
        labels.setdefault(label, []).append((hierarchy, count))
    for name in listed:
        instances = labels.get(name)
        if not instances:
            failures.append(f"cover point {name} is not in the coverage data")
            print(f"cover {name}: absent")
            continue
        merged = [h for h, _ in instances if "__BRA__*__KET__" in h or "[*]" in h]
        if merged:
            failures.append(f"cover point {name} has generate instances merged into one count")
            print(f"cover {name}: instances merged ({merged[0]}), so every instance cannot be judged")
            continue
        cold = [h for h, c in instances if not c]
        hits = sum(c for _, c in instances)
        state = "hit" if not cold else "MISSED"
        print(f"cover {name}: {state}, {hits} hits, {len(instances) - len(cold)}/{len(instances)} instances")
        for hierarchy in cold:
            print(f"  never hit: {hierarchy}")
        if cold and name in known:
            print(f"KNOWN cover point {name} missed: {known[name]}")
        elif cold:
            failures.append(f"cover point {name} missed")
        elif name in known:
            print(f"known issue {name} now passes")
    for label in labels:
        if label.startswith("cp_") and label not in listed:
            failures.append(f"cover point {label} is not listed in the test plan")
    others = [(label, instances) for label, instances in labels.items() if not label.startswith("cp_")]
    for label, instances in others:
        print(f"checker cover {label}: {sum(c for _, c in instances)} hits (not a plan point)")

    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage: {'FAIL' if failures else 'PASS'}, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
