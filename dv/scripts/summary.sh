#!/usr/bin/env bash
# Count test results. Tests named in dv/known_failures.txt may fail without failing the run.
set -u
pass=0 fail=0 known=0 bad=()
for t in "$@"; do
  r=$(cat "$BUILD/results/$t" 2>/dev/null || echo MISSING)
  if [ "$r" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    if grep -qx "$t" "$ROOT/dv/known_failures.txt" 2>/dev/null; then
      known=$((known + 1))
      echo "known failure: $t"
    else
      bad+=("$t")
    fi
  fi
done
for t in "${bad[@]}"; do echo "FAILED: $t"; done
echo "$pass passed, $fail failed"
[ ${#bad[@]} -eq 0 ]
