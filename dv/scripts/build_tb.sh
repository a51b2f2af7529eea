#!/usr/bin/env bash
# Build one testbench with Verilator and print the path of its executable.
# Tests with the same testbench, file lists and sources share one executable.
set -u
top=$1 flists=$2
fargs=()
for f in $flists; do fargs+=(-f "$ROOT/$f"); done

# The key covers the simulator, its options and every source file, so an edit anywhere rebuilds.
key=$( { printf '%s\n' "$top" "$flists" "$VERILATOR" "$VL_TEST_FLAGS"
         $VERILATOR --version 2> /dev/null
         (cd "$ROOT" && find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \
            -o -name '*.f' -o -name '*.vlt' \) | LC_ALL=C sort | xargs cat); } | md5sum | cut -c1-16)
exe_dir=$BUILD/exe/$top-$key
mkdir -p "$exe_dir"
echo "$exe_dir/V$top"

# A failed build is marked, so that the other tests of the testbench fail at once
# instead of building again. make test clears the marks when it starts.
(
  flock 9
  [ -x "$exe_dir/V$top" ] && exit 0
  [ -f "$exe_dir/failed" ] && exit 1
  rm -rf "$exe_dir/obj"
  TIMEFORMAT='%R %U %S'
  { time { (cd "$ROOT" && $VERILATOR $VL_TEST_FLAGS --top-module "$top" -Mdir "$exe_dir/obj" -o "V$top" "${fargs[@]}") \
      > "$exe_dir/build.log" 2>&1; }; } 2> "$exe_dir/build.time"
  status=$?
  if [ $status -eq 0 ] && [ -x "$exe_dir/obj/V$top" ]; then
    mv "$exe_dir/obj/V$top" "$exe_dir/V$top"
  else
    touch "$exe_dir/failed"
    status=1
  fi

  # Keep only the executable: the object files of a hundred builds fill the disk.
  rm -rf "$exe_dir/obj"
  exit $status
) 9> "$exe_dir/lock"
