#!/usr/bin/env bash
# Run the mutants of the active units, each on its own copy of the tree, and report
# killed, survived or no-build. Only a failing test kills; a build error or a
# wall-clock time-out does not.
set -u
ROOT=${ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
BUILD=${BUILD:-$ROOT/build}
JOBS=${JOBS:-$(nproc)}
PYTHON=${PYTHON:-python3}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-300}
MUTANT_BASELINE=${MUTANT_BASELINE:-run}
CCACHE_DIR=${CCACHE_DIR:-$BUILD/ccache}
export ROOT BUILD JOBS PYTHON MUTANT_TIMEOUT CCACHE_DIR
table=$ROOT/dv/mutants/mutants.tsv
out=$BUILD/mutants

row_field() {
  awk -F '\t' -v id="$1" -v col="$2" '$1 == id { print $col; exit }' "$table"
}

# Child makes run on their own, apart from the jobserver of the caller.
child_make() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory "$@"
}

# ONE MUTANT
if [ "${1:-}" = --one ]; then
  id=$2
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  file=$(row_field "$id" 3) line=$(row_field "$id" 4) old=$(row_field "$id" 6)
  new=$(row_field "$id" 7) test=$(row_field "$id" 8)
  tar -C "$ROOT" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir/tree" -xf -

  # Apply the row: its line must still hold the old text, or the text must
  # stand exactly once elsewhere in the file.
  if ! "$PYTHON" - "$dir/tree/$file" "$line" "$old" "$new" > "$dir/apply.log" 2>&1 <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit(f"{path} is gone")
places = [index for index, text in enumerate(lines) if text.strip() == old]
if number - 1 < len(lines) and lines[number - 1].strip() == old:
    index = number - 1
elif len(places) == 1:
    index = places[0]
    print(f"line moved from {number} to {index + 1}")
else:
    sys.exit(f"line {number} no longer reads: {old}")
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
EOF
    echo gone > "$dir/result"
    exit 0
  fi
  (cd "$dir/tree" && diff -u "$ROOT/$file" "$file" > "$dir/mutant.diff")

  # The case folder of the passing run on the product is copied in, since no
  # generator reads the RTL. The build options are those of make test, so that
  # the compiler cache holds every object that the mutant leaves unchanged.
  case_dir=$(cat "$out/case-$test" 2> /dev/null)
  reuse=0
  if [ -n "$case_dir" ] && [ -d "$case_dir" ]; then
    mkdir -p "$dir/build/tests/$test"
    tar -C "$case_dir" --exclude=run.log --exclude=run.time --exclude=times --exclude=outcome \
      --exclude=coverage.dat --exclude=build.log -cf - . | tar -C "$dir/build/tests/$test" -xf - && reuse=1
  fi
  (cd "$dir/tree" && timeout $((MUTANT_TIMEOUT * 3)) env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    TEST_TIMEOUT="$MUTANT_TIMEOUT" JOBS=1 make --no-print-directory "test-$test" BUILD="$dir/build" REUSE_CASES=$reuse) \
    > "$dir/make.log" 2>&1
  status=$?
  outcome=$(cat "$dir/build/tests/$test/outcome" 2>/dev/null || echo none)
  case $outcome in
    fail) result=killed ;;
    pass) result=survived ;;
    timeout) result=timeout ;;
    *) [ $status -eq 124 ] && result=timeout || result=no-build ;;
  esac
  echo "$result" > "$dir/result"
  rm -rf "$dir/tree" "$dir/build/exe"
  exit 0
fi

# SELECT ROWS
units=$(sed -e 's/#.*//' "$ROOT/dv/mutants/active.txt" 2>/dev/null | awk 'NF { print $1 }')
rm -rf "$out"
mkdir -p "$out"
if [ -z "$units" ]; then
  echo "mutants: no active units"
  echo "mutants: 0 passed, 0 failed"
  exit 0
fi
rows=$(awk -F '\t' -v units=" $(echo $units) " \
  '!/^#/ && $1 != "id" && index(units, " " $2 " ") { print $1 }' "$table")
if [ -z "$rows" ]; then
  echo "mutants: active units ($(echo $units)) have no rows in the table"
  echo "mutants: 0 passed, 1 failed"
  exit 1
fi

# A row marked "eqy" in the waiver column is proved equivalent instead of waived.
waivers=$(awk -F '\t' '!/^#/ && $1 != "id" && $9 != "" && $9 != "eqy" { n++ } END { print n + 0 }' "$table")
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers waivers in the table, at most 2 are allowed"
  echo "mutants: 0 passed, 1 failed"
  exit 1
fi
if command -v git > /dev/null && git -C "$ROOT" rev-parse --git-dir > /dev/null 2>&1 \
   && ! git -C "$ROOT" diff --quiet HEAD -- dv/mutants/mutants.tsv 2> /dev/null; then
  echo "mutants: note: the table differs from the last commit"
fi

# BASELINE
# Every test must pass on the product before its mutants count.
bad_tests=()
for test in $(for id in $rows; do row_field "$id" 8; done | sort -u); do
  if [ "$MUTANT_BASELINE" = reuse ] && [ "$(cat "$BUILD/results/$test" 2>/dev/null)" = PASS ]; then
    echo "$BUILD/tests/$test" > "$out/case-$test"
    continue
  fi
  if ! child_make -C "$ROOT" "test-$test" BUILD="$out/baseline" > "$out/baseline-$test.log" 2>&1 \
     || [ "$(cat "$out/baseline/results/$test" 2>/dev/null)" != PASS ]; then
    echo "mutants: test $test fails on the product, see $out/baseline-$test.log"
    bad_tests+=("$test")
  else
    echo "$out/baseline/tests/$test" > "$out/case-$test"
  fi
done

# RUN
echo "$rows" | xargs -P "$JOBS" -I '{}' "$0" --one '{}'

# REPORT
pass=0 fail=0
printf '%-5s %-12s %-9s %-24s %s\n' id unit class test result | tee "$out/report.txt"
for id in $rows; do
  test=$(row_field "$id" 8) waiver=$(row_field "$id" 9)
  result=$(cat "$out/$id/result" 2>/dev/null || echo missing)
  if printf '%s\n' "${bad_tests[@]}" | grep -qx "$test"; then
    result="invalid (test fails on the product)"
  fi
  case $result in
    killed) pass=$((pass + 1)) ;;
    survived | timeout)
      if [ "$waiver" = eqy ] && [ "$result" = survived ]; then
        if "$ROOT/dv/mutants/equiv.sh" "$id" > "$out/$id/equiv.txt" 2>&1; then
          result="survived, proved equivalent by eqy"
          pass=$((pass + 1))
        else
          result="survived, equivalence not proved (see $out/$id/equiv.txt)"
          fail=$((fail + 1))
        fi
      elif [ -n "$waiver" ] && [ "$waiver" != eqy ]; then
        result="$result, waived: $waiver"
        pass=$((pass + 1))
      else
        fail=$((fail + 1))
      fi
      ;;
    gone) result="gone (remove the row)"; fail=$((fail + 1)) ;;
    no-build) result="no-build (remove the row, see $out/$id/make.log)"; fail=$((fail + 1)) ;;
    *) fail=$((fail + 1)) ;;
  esac
  printf '%-5s %-12s %-9s %-24s %s\n' "$id" "$(row_field "$id" 2)" "$(row_field "$id" 5)" "$test" "$result" \
    | tee -a "$out/report.txt"
done
echo "mutants: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
