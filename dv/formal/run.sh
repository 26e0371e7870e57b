#!/usr/bin/env bash
# Runs every proof in dv/formal. A failed, undecided or crashed proof fails the run.
set -u

here=dv/formal
build=${BUILD:-build}/formal
case $build in
  /*) ;;
  *) build=$(pwd)/$build ;;
esac
export TMPDIR=/tmp
mkdir -p "$build"

failed=0
begin=$(date +%s)
for config in "$here"/*.sby; do
  name=$(basename "$config" .sby)
  start=$(date +%s)
  (cd "$here" && sby -f -d "$build/$name" "$name.sby") > "$build/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$build/$name.log"; then
    echo "$name: PASS in $seconds s"
  else
    echo "$name: FAIL (rc $rc) in $seconds s, see $build/$name.log"
    failed=1
  fi
done
echo "formal: $(($(date +%s) - begin)) s in all"

exit $failed
