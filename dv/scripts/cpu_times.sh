#!/usr/bin/env bash
# Processor seconds of the runs and builds under $BUILD, longest first, and their sums.
# With test names as arguments only those runs are counted, and only the builds they used.
set -u
build=${BUILD:-build}
rows=$(mktemp)
trap 'rm -f "$rows"' EXIT

# RUNS
if [ $# -eq 0 ]; then
  set -- $(ls "$build/tests" 2> /dev/null)
fi
used=()
for name in "$@"; do
  times=$build/tests/$name/times
  [ -f "$times" ] || continue
  run=$(awk '$1 == "run_cpu" { print $2 }' "$times")
  outcome=$(cat "$build/tests/$name/outcome" 2> /dev/null || echo "?")
  cycles=$(grep -oE '[0-9]+ cycles$' "$build/tests/$name/run.log" 2> /dev/null | tail -n 1 | cut -d' ' -f1)
  printf 'run %s %s %s %s\n' "$run" "$name" "$outcome" "${cycles:--}" >> "$rows"
  exe=$(awk '$1 == "build_dir" { print $2 }' "$times")
  [ -n "$exe" ] && used+=("$exe")
done

# BUILDS
# Without the build folders in the times files, every build under $BUILD counts.
if [ ${#used[@]} -eq 0 ]; then
  used=($(ls -d "$build"/exe/*/ 2> /dev/null | sed 's,/$,,'))
fi
for exe in $(printf '%s\n' "${used[@]}" | sort -u); do
  [ -f "$exe/build.time" ] || continue
  read -r _ user system < "$exe/build.time"
  printf 'build %s %s\n' "$(awk -v u="$user" -v s="$system" 'BEGIN { print u + s }')" "$(basename "$exe")" >> "$rows"
done

echo "runs (processor s, test, outcome, cycles)"
awk '$1 == "run"' "$rows" | sort -k2,2 -g -r | awk '{ printf "  %8.1f  %-28s %-8s %s\n", $2, $3, $4, $5 }'
echo "builds (processor s)"
awk '$1 == "build"' "$rows" | sort -k2,2 -g -r | awk '{ printf "  %8.1f  %s\n", $2, $3 }'
awk '$1 == "run" { run += $2; n++ } $1 == "build" { bld += $2; b++ }
  END { printf "%d runs %.0f s, %d builds %.0f s, together %.1f processor minutes\n", n, run, b, bld, (run + bld) / 60 }' "$rows"
