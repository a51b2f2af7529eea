#!/usr/bin/env bash
# Build one testbench with Verilator, run it and record PASS or FAIL.
# A test passes only if the build succeeds, the run exits 0 and prints "TEST PASSED".
# The outcome file beside the logs tells a failed run from a failed build or a time-out.
set -u
name=$1 top=$2 flists=$3 runargs=${4:-}
dir=$BUILD/tests/$name
mkdir -p "$dir" "$BUILD/results"
rm -f "$dir/outcome"
fargs=()
for f in $flists; do fargs+=(-f "$ROOT/$f"); done
record() {
  echo "$1" > "$BUILD/results/$name"
  echo "$2" > "$dir/outcome"
  printf '%-28s %s\n' "$name" "$1${3:+ ($3)}"
}
if ! (cd "$ROOT" && $VERILATOR $VL_TEST_FLAGS --top-module "$top" -Mdir "$dir/obj" -o "V$top" "${fargs[@]}") \
     > "$dir/build.log" 2>&1; then
  record FAIL build "build, see $dir/build.log"
  rm -rf "$dir/obj"
  exit 1
fi
# Keep only the executable: the object files of a hundred builds fill the disk.
find "$dir/obj" -mindepth 1 ! -name "V$top" -exec rm -rf {} +
(cd "$dir" && timeout "${TEST_TIMEOUT:-900}" "./obj/V$top" $VL_RUN_FLAGS +casedir="$dir" $runargs) > "$dir/run.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q '%Error' "$dir/run.log"; then
  record PASS pass "$(grep -m1 '^TEST PASSED' "$dir/run.log" | cut -c13-)"
elif [ $status -eq 124 ]; then
  record FAIL timeout "time-out after ${TEST_TIMEOUT:-900} s, see $dir/run.log"
  exit 1
else
  record FAIL fail "see $dir/run.log"
  exit 1
fi
