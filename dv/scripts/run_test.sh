#!/usr/bin/env bash
# Build one testbench with Verilator, run it and record PASS or FAIL.
# A test passes only if the build succeeds, the run exits 0 and prints "TEST PASSED".
# The outcome file beside the logs tells a failed run from a failed build or a time-out.
set -u
name=$1 top=$2 flists=$3 runargs=${4:-}
dir=$BUILD/tests/$name
mkdir -p "$dir" "$BUILD/results"
rm -f "$dir/outcome" "$dir/coverage.dat"
fargs=()
for f in $flists; do fargs+=(-f "$ROOT/$f"); done
record() {
  echo "$1" > "$BUILD/results/$name"
  echo "$2" > "$dir/outcome"
  printf '%-28s %s\n' "$name" "$1${3:+ ($3)}"
}
# Tests with the same testbench, file lists and sources share one executable.
# The key covers every source file, so an edit anywhere rebuilds.
key=$( { printf '%s\n' "$top" "$flists" "$VERILATOR" "$VL_TEST_FLAGS"
         (cd "$ROOT" && find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \
            -o -name '*.f' -o -name '*.vlt' \) | sort | xargs cat); } | md5sum | cut -c1-16)
exe_dir=$BUILD/exe/$top-$key
mkdir -p "$exe_dir"
build_start=$(date +%s)
(
  flock 9
  [ -x "$exe_dir/V$top" ] && exit 0
  rm -rf "$exe_dir/obj"
  (cd "$ROOT" && $VERILATOR $VL_TEST_FLAGS --top-module "$top" -Mdir "$exe_dir/obj" -o "V$top" "${fargs[@]}") \
    > "$exe_dir/build.log" 2>&1
  status=$?
  [ $status -eq 0 ] && mv "$exe_dir/obj/V$top" "$exe_dir/V$top"
  # Keep only the executable: the object files of a hundred builds fill the disk.
  rm -rf "$exe_dir/obj"
  exit $status
) 9> "$exe_dir/lock"
build_status=$?
build_end=$(date +%s)
cp "$exe_dir/build.log" "$dir/build.log" 2> /dev/null
if [ $build_status -ne 0 ] || [ ! -x "$exe_dir/V$top" ]; then
  record FAIL build "build, see $dir/build.log"
  exit 1
fi
# Wall and processor seconds of the build (a wait for a shared build included) and of the run
TIMEFORMAT='%R %U %S'
{ time { (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" "$exe_dir/V$top" $VL_RUN_FLAGS +casedir="$dir" $runargs) \
    > "$dir/run.log" 2>&1; }; } 2> "$dir/run.time"
status=$?
read -r run_wall run_user run_system < "$dir/run.time"
printf 'build_wall %s\nrun_wall %s\nrun_cpu %s\n' "$((build_end - build_start))" "$run_wall" \
  "$(awk -v u="$run_user" -v s="$run_system" 'BEGIN { print u + s }')" > "$dir/times"
if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q '%Error' "$dir/run.log"; then
  record PASS pass "$(grep -m1 '^TEST PASSED' "$dir/run.log" | cut -c13-)"
elif [ $status -eq 124 ]; then
  record FAIL timeout "time-out after ${TEST_TIMEOUT:-900} s, see $dir/run.log"
  exit 1
else
  record FAIL fail "see $dir/run.log"
  exit 1
fi
