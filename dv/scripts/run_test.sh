#!/usr/bin/env bash
# Build one testbench with Verilator, run it and record PASS or FAIL.
# A test passes only if the build succeeds, the run exits 0 and prints "TEST PASSED".
# The outcome file beside the logs tells a failed run from a failed build or a time-out.
set -u
name=$1 top=$2 flists=$3 runargs=${4:-}
dir=$BUILD/tests/$name
mkdir -p "$dir" "$BUILD/results"
rm -f "$dir/outcome" "$dir/coverage.dat" "$dir/times" "$dir/status.txt"
record() {
  echo "$1" > "$BUILD/results/$name"
  echo "$2" > "$dir/outcome"
  printf '%-28s %s\n' "$name" "$1${3:+ ($3)}"
}

# BUILD
# make test has normally built the testbench already, and then this only finds it.
build_start=$(date +%s)
exe=$("$ROOT/dv/scripts/build_tb.sh" "$top" "$flists")
build_status=$?
build_wait=$(( $(date +%s) - build_start ))
exe_dir=$(dirname "$exe")
cp "$exe_dir/build.log" "$dir/build.log" 2> /dev/null
if [ $build_status -ne 0 ] || [ ! -x "$exe" ]; then
  record FAIL build "build, see $dir/build.log"
  exit 1
fi

# RUN
TIMEFORMAT='%R %U %S'
{ time { (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" "$exe" $VL_RUN_FLAGS +casedir="$dir" $runargs) \
    > "$dir/run.log" 2>&1; }; } 2> "$dir/run.time"
status=$?

# Wall and processor seconds of the shared build, of this test's wait for it, and of the run
build_wall=? build_user=0 build_system=0 run_wall=? run_user=0 run_system=0
read -r build_wall build_user build_system < "$exe_dir/build.time" 2> /dev/null
read -r run_wall run_user run_system < "$dir/run.time" 2> /dev/null
{
  echo "build_wall $build_wall"
  echo "build_cpu $(awk -v u="$build_user" -v s="$build_system" 'BEGIN { print u + s }')"
  echo "build_wait $build_wait"
  echo "run_wall $run_wall"
  echo "run_cpu $(awk -v u="$run_user" -v s="$run_system" 'BEGIN { print u + s }')"
  echo "build_dir $exe_dir"
} > "$dir/times"

if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q '%Error' "$dir/run.log"; then
  record PASS pass "$(grep -m1 '^TEST PASSED' "$dir/run.log" | cut -c13-)"
elif [ $status -eq 124 ]; then
  record FAIL timeout "time-out after ${TEST_TIMEOUT:-900} s, see $dir/run.log"
  exit 1
else
  record FAIL fail "see $dir/run.log"
  exit 1
fi
