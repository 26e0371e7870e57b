#!/usr/bin/env bash
set -u

here=dv/mutants/equiv
table=dv/mutants/mutants.tsv
build=${BUILD:-build}/eqy
export TMPDIR=/tmp

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  for config in "$here"/M*.sby; do
    ids+=("$(basename "$config" .sby)")
  done
fi

failed=0
begin=$(date +%s)
for id in "${ids[@]}"; do
  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work/mutant"
  cp -r rtl "$work/rtl"
  cp "$here/$id.sby" "$here"/*.sv "$work/"

  # The job context proofs take their stubs and register list from the RTL
  if grep -q ctx_stubs.sv "$here/$id.sby" && ! python3 "$here/ctx_gen.py" rtl "$work"; then
    echo "$id: stubs not written"
    failed=1
    continue
  fi

  # Apply the mutant to a renamed copy, so that both versions elaborate together
  if ! python3 - "$table" "$id" "$work" <<'PY'; then
import csv, os, sys
table, ident, work = sys.argv[1:]
row = next(r for r in csv.DictReader(open(table), delimiter="\t") if r["id"] == ident)
name = os.path.splitext(os.path.basename(row["file"]))[0]
lines = open(row["file"]).read().split("\n")
index = int(row["line"]) - 1
if lines[index].strip() != row["old"]:
    sys.exit(f"{ident}: {row['file']}:{row['line']} no longer reads '{row['old']}'")
lines[index] = lines[index].replace(row["old"], row["new"])
text = "\n".join(lines).replace(f"module {name} ", f"module {name}_mutant ", 1)
open(os.path.join(work, "mutant", name + "_mutant.v"), "w").write(text)
PY
    echo "$id: mutant not applied"
    failed=1
    continue
  fi

  start=$(date +%s)
  (cd "$work" && sby -f "$id.sby" > sby.log 2>&1)
  rc=$?
  for status_file in "$work"/"$id"*/status; do
    [ -f "$status_file" ] || continue
    echo "$(basename "$(dirname "$status_file")"): $(cut -d' ' -f1 "$status_file")"
  done
  seconds=$(($(date +%s) - start))

  # A time-out, an undecided proof or a crash counts as a failure
  if [ $rc -eq 0 ]; then
    echo "$id: PASS in $seconds s"
  else
    echo "$id: FAIL (rc $rc) in $seconds s, see $work/sby.log"
    failed=1
  fi
done
echo "equiv: $(($(date +%s) - begin)) s in all"

exit $failed
