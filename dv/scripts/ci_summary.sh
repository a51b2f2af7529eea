#!/usr/bin/env bash
# Sum the counts of the CI stages and fail if any stage failed. A stage that
# failed without a failed count (nothing to check, a crash) counts as one failure.
set -u
pass=0 fail=0 known=0
for stage in "$@"; do
  stage_known=$(grep -oE '[0-9]+ known failures' "$BUILD/ci/$stage.log" 2>/dev/null | tail -n 1 | cut -d' ' -f1)
  known=$((known + ${stage_known:-0}))
  counts=$(grep -oE '[0-9]+ passed, [0-9]+ failed$' "$BUILD/ci/$stage.log" 2>/dev/null | tail -n 1)
  read -r stage_pass _ stage_fail _ <<< "${counts:-0 passed, 0 failed}"
  if grep -qx "$stage FAILED" "$BUILD/ci/status" && [ "$stage_fail" -eq 0 ]; then
    stage_fail=1
  fi
  pass=$((pass + stage_pass)) fail=$((fail + stage_fail))
done
echo "=== stages"
while read -r stage result; do
  seconds=$(awk -v stage="$stage" '$1 == stage { print $2 }' "$BUILD/ci/seconds" 2> /dev/null)
  printf '%-10s %-8s %6s s\n' "$stage" "$result" "${seconds:-?}"
done < "$BUILD/ci/status"
echo "$known known failures, listed in doc/known_issues.rst"
echo "$pass passed, $fail failed"
! grep -q FAILED "$BUILD/ci/status"
