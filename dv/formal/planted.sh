#!/usr/bin/env bash
# Run each proof of planted_bugs.tsv on a copy of the RTL with one deliberate bug and expect it
# to fail on the named property. The product files are never touched. An argument limits the
# run to one design.
set -u
only=${1:-}
list=$ROOT/dv/formal/planted_bugs.tsv
base=$BUILD/formal/planted
mkdir -p "$base"
failures=0
number=0
while IFS=$'\t' read -r design task file edit expected; do
  case "$design" in '' | '#'*) continue ;; esac
  number=$((number + 1))
  [ -z "$only" ] || [ "$design" = "$only" ] || continue
  copy=$base/$number
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$ROOT/rtl" "$copy/rtl"
  cp -r "$ROOT/dv/formal" "$copy/dv/formal"
  sed -i "$edit" "$copy/$file"
  if cmp -s "$ROOT/$file" "$copy/$file"; then
    printf '%-3s %-28s NOT APPLIED (%s)\n' "$number" "$design-$task" "$edit"
    failures=$((failures + 1))
    continue
  fi
  start=$(date +%s)
  (cd "$copy/dv/formal" && TMPDIR=/tmp timeout "${FORMAL_TIMEOUT:-600}" "${SBY:-sby}" -f -d work \
    "$design.sby" "$task") > "$copy/sby.log" 2>&1
  seconds=$(( $(date +%s) - start ))
  verdict=$(cut -d' ' -f1 "$copy/dv/formal/work/status" 2>/dev/null)
  failed=$(grep -o 'failed assertion [^ ]*' "$copy/sby.log" | sed 's/.*\.//' | sort -u | tr '\n' ' ')
  if [ "$verdict" = FAIL ] && [[ " $failed" == *" $expected "* ]]; then
    printf '%-3s %-28s caught by %s(%s s)\n' "$number" "$design-$task" "$failed" "$seconds"
  else
    printf '%-3s %-28s MISSED: %s, failed %s(%s s)\n' "$number" "$design-$task" "${verdict:-no verdict}" \
      "$failed" "$seconds"
    failures=$((failures + 1))
  fi
done < "$list"
[ $failures -eq 0 ]
