#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, so a draw is repeatable.
Each drawn line gets the first operator of a fixed list that applies to it.
Rows already in the table are kept, so a later draw only adds rows.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

# Operators in the order they are tried on a drawn line. Each is a pattern
# that matches the operator alone (not part of a longer one) and its stand-in.
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"(?<![=!])!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<=!>])<(?![<=])", ">="),
    (r"(?<![>=<-])>(?![>=])", "<="),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~(?![&|^])", ""),
    (r"!(?!=)", ""),
]

SKIP = re.compile(
    r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire|reg|integer|genvar"
    r"|end|begin|else\s*$|\)|\(|assert)")


def mutate(line):
    code = line.split("//")[0]
    for pattern, new in OPERATORS:
        match = re.search(pattern, code)
        if match:
            mutated = line[:match.start()] + new + line[match.end():]
            return mutated, match.group(0), new
    return None


def candidates(files):
    rows = []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text.strip() or SKIP.match(text):
                    continue
                if mutate(text) is not None:
                    rows.append(f"{path}:{number}")
    return rows


def shuf(items, count, seed):
    source = f"/tmp/mutant-seed-{seed}"
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="make target that must catch them")
    parser.add_argument("--kind", required=True, choices=["control", "datapath"])
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = []
    fields = ["id", "kind", "file", "line", "old", "new", "test", "case", "timeout", "seed", "status",
              "note"]
    if os.path.exists(args.table):
        with open(args.table) as handle:
            reader = csv.DictReader(handle, delimiter="\t")
            fields = reader.fieldnames
            rows = list(reader)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.files) if tuple(c.split(":")) not in taken]
    drawn = shuf(pool, args.count, args.seed)

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for item in drawn:
        path, number = item.split(":")
        text = open(path).read().splitlines()[int(number) - 1]
        new_text, old, new = mutate(text)
        rows.append({
            "id": f"M{next_id:02d}", "kind": args.kind, "file": path, "line": number,
            "old": text.strip(), "new": new_text.strip(), "test": args.test, "case": "",
            "timeout": "", "seed": args.seed, "status": "drawn", "note": ""})
        next_id += 1

    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} drawn, {len(rows)} in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
