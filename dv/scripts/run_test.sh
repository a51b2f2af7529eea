#!/usr/bin/env bash
# Build one testbench with Verilator, run it and record PASS or FAIL.
# A test passes only if the build succeeds, the run exits 0 and prints "TEST PASSED".
set -u
name=$1 top=$2 flists=$3 runargs=${4:-}
dir=$BUILD/tests/$name
mkdir -p "$dir" "$BUILD/results"
fargs=()
for f in $flists; do fargs+=(-f "$ROOT/$f"); done
record() {
  echo "$1" > "$BUILD/results/$name"
  printf '%-28s %s\n' "$name" "$1${2:+ ($2)}"
}
if ! (cd "$ROOT" && $VERILATOR $VL_TEST_FLAGS --top-module "$top" -Mdir "$dir/obj" -o "V$top" "${fargs[@]}") \
     > "$dir/build.log" 2>&1; then
  record FAIL "build, see $dir/build.log"
  exit 1
fi
if (cd "$dir" && timeout 900 "./obj/V$top" $VL_RUN_FLAGS +casedir="$dir" $runargs) > "$dir/run.log" 2>&1 \
   && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q '%Error' "$dir/run.log"; then
  record PASS "$(grep -m1 '^TEST PASSED' "$dir/run.log" | cut -c13-)"
else
  record FAIL "see $dir/run.log"
  exit 1
fi
