#!/usr/bin/env python3
"""Set each mutant row's line number to where its old text now stands.

A row follows its text only when that text is on exactly one line of the
file. Rows whose text is gone or repeated are listed and left as they are,
and the exit code is then 1.
"""
import argparse
import csv
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--check", action="store_true", help="list moved rows, write nothing")
    parser.add_argument("--set", nargs="*", default=[], metavar="ID=LINE",
                        help="place rows whose text is repeated, checked against the text")
    args = parser.parse_args()
    chosen = dict(item.split("=", 1) for item in args.set)

    with open(args.table) as handle:
        reader = csv.DictReader(handle, delimiter="\t")
        fields = reader.fieldnames
        rows = list(reader)

    moved = unresolved = 0
    for row in rows:
        try:
            lines = open(row["file"]).read().split("\n")
        except OSError:
            print(f"{row['id']} {row['file']}: file gone")
            unresolved += 1
            continue
        if row["id"] in chosen:
            if lines[int(chosen[row["id"]]) - 1].strip() != row["old"]:
                print(f"{row['id']} {row['file']}:{chosen[row['id']]} does not read the row's text")
                unresolved += 1
                continue
            if chosen[row["id"]] != row["line"]:
                print(f"{row['id']} {row['file']}:{row['line']} set to line {chosen[row['id']]}")
                row["line"] = chosen[row["id"]]
                moved += 1
            continue
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            continue
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            where = "gone" if not matches else "on lines " + ", ".join(map(str, matches))
            print(f"{row['id']} {row['file']}:{row['line']} text {where}")
            unresolved += 1
            continue
        print(f"{row['id']} {row['file']}:{row['line']} moved to line {matches[0]}")
        row["line"] = str(matches[0])
        moved += 1

    if moved and not args.check:
        with open(args.table, "w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
            writer.writeheader()
            writer.writerows(rows)
    print(f"{moved} moved, {unresolved} unresolved, {len(rows)} rows")
    return 1 if unresolved or (moved and args.check) else 0


if __name__ == "__main__":
    sys.exit(main())
