#!/usr/bin/env bash
# Count check results. Tests named in dv/known_failures.txt may fail without failing the run;
# they are counted apart as known failures, and the failed count holds the others.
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
pass=0 known=0 bad=()
for t in "$@"; do
  r=$(cat "$results/$t" 2>/dev/null || echo MISSING)
  if [ "$r" = PASS ]; then
    pass=$((pass + 1))
  else
    if grep -qx "$t" "$known_list" 2>/dev/null; then
      echo "known failure: $t"
      known=$((known + 1))
    else
      bad+=("$t")
    fi
  fi
done
for t in "${bad[@]}"; do echo "FAILED: $t"; done
echo "${label}$known known failures (doc/known_issues.rst)"
echo "${label}$pass passed, ${#bad[@]} failed"
[ ${#bad[@]} -eq 0 ]
