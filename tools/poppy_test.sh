#!/usr/bin/env bash
# Build and run one testbench in Poppy, four-state, and record PASS or FAIL as run_test.sh does.
# A named module starts from random two-state values drawn from the seed.
set -u
name=$1 top=$2 flists=$3 runargs=${4:-} random_module=${5:-}
dir=$BUILD/tests/$name
mkdir -p "$dir" "$BUILD/results"
rm -f "$dir/outcome" "$dir/status.txt"
record() {
  echo "$1" > "$BUILD/results/$name"
  echo "$2" > "$dir/outcome"
  printf '%-28s %s\n' "$name" "$1${3:+ ($3)}"
}
fargs=()
for f in $flists; do fargs+=(-f "$ROOT/$f"); done
start=()
[ -n "$random_module" ] && start=(--two-state=random:"$SEED" --two-state-module "$random_module")
plusargs=()
for word in $runargs; do plusargs+=("$word"); done

# Poppy compiles and runs in one step. Its status file reads "refused" when
# the sources did not compile.
(cd "$ROOT" && timeout "${TEST_TIMEOUT:-900}" $POPPY sim "${fargs[@]}" --top "$top" --seed "$SEED" \
  "${start[@]}" --status "$dir/status.txt" --status-ended +casedir="$dir" "${plusargs[@]}") > "$dir/run.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -qE '^(ERROR|FATAL)' "$dir/run.log"; then
  record PASS pass "$(grep -m1 '^TEST PASSED' "$dir/run.log" | cut -c13-)"
elif [ $status -eq 124 ]; then
  record FAIL timeout "time-out after ${TEST_TIMEOUT:-900} s, see $dir/run.log"
  exit 1
elif grep -q '^refused' "$dir/status.txt" 2>/dev/null; then
  record FAIL build "build, see $dir/run.log"
  exit 1
else
  record FAIL fail "see $dir/run.log"
  exit 1
fi
