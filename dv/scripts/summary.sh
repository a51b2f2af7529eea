#!/usr/bin/env bash
# Count check results. Tests named in dv/known_failures.txt may fail without failing the run.
# RESULTS_DIR, KNOWN_FAILURES and SUMMARY_LABEL let lint and elab count their own results.
set -u
results=${RESULTS_DIR:-$BUILD/results}
known_list=${KNOWN_FAILURES:-$ROOT/dv/known_failures.txt}
label=${SUMMARY_LABEL:+$SUMMARY_LABEL: }
if [ $# -eq 0 ]; then
  echo "${label}nothing was checked"
  echo "${label}0 passed, 0 failed"
  exit 1
fi
pass=0 fail=0 bad=()
for t in "$@"; do
  r=$(cat "$results/$t" 2>/dev/null || echo MISSING)
  if [ "$r" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    if grep -qx "$t" "$known_list" 2>/dev/null; then
      echo "known failure: $t"
    else
      bad+=("$t")
    fi
  fi
done
for t in "${bad[@]}"; do echo "FAILED: $t"; done
echo "${label}$pass passed, $fail failed"
[ ${#bad[@]} -eq 0 ]
