#!/usr/bin/env bash
# Run one SymbiYosys task and record PASS or FAIL for the summary.
# Only a task that ends in PASS passes: FAIL, UNKNOWN, ERROR and a time-out all fail.
set -u
design=$1 task=$2
name=$design-$task
work=$BUILD/formal/${design}_$task
results=$BUILD/formal/results
mkdir -p "$results" "$BUILD/formal"
rm -f "$results/$name"
record() {
  echo "$1" > "$results/$name"
  printf '%-28s %s (%s)\n' "$name" "$1" "$2"
}
if ! command -v "${SBY:-sby}" > /dev/null; then
  record FAIL "SymbiYosys is not installed"
  exit 1
fi
start=$(date +%s)
(cd "$ROOT/dv/formal" && TMPDIR=/tmp timeout "${FORMAL_TIMEOUT:-600}" "${SBY:-sby}" -f -d "$work" \
  "$design.sby" "$task") > "$BUILD/formal/$name.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
if [ $status -eq 0 ] && [ "$verdict" = PASS ]; then
  record PASS "${seconds} s"
elif [ $status -eq 124 ]; then
  record FAIL "time-out after ${FORMAL_TIMEOUT:-600} s, see $BUILD/formal/$name.log"
  exit 1
else
  record FAIL "${verdict:-no verdict} after ${seconds} s, see $BUILD/formal/$name.log"
  exit 1
fi
