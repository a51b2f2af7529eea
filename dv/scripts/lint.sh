#!/usr/bin/env bash
# Lint one design with Verilator and slang and record PASS or FAIL.
set -u
name=$1 top=$2 flists=$3
dir=$BUILD/lint/$name
mkdir -p "$dir" "$BUILD/lint/results"
record() {
  echo "$1" > "$BUILD/lint/results/$name"
  printf '%-28s %s\n' "lint $name" "$1${2:+ ($2)}"
}
if [ -z "$top" ] || [ -z "$flists" ]; then
  record FAIL "no top module or file list registered for $name"
  exit 1
fi
fargs=()
for f in $flists; do
  [ -f "$ROOT/$f" ] || { record FAIL "missing file list $f"; exit 1; }
  fargs+=(-f "$f")
done
failed=()
cd "$ROOT"
$VERILATOR $VL_LINT_FLAGS --top-module "$top" "${fargs[@]}" > "$dir/verilator.log" 2>&1 || failed+=("$dir/verilator.log")
$SLANG $SLANG_FLAGS --top "$top" "${fargs[@]}" > "$dir/slang.log" 2>&1 || failed+=("$dir/slang.log")
if [ ${#failed[@]} -eq 0 ]; then
  record PASS
else
  record FAIL "see ${failed[*]}"
  for log in "${failed[@]}"; do grep -m 5 -E '%(Error|Warning)|error:|warning:' "$log" | sed 's/^/  /'; done
  exit 1
fi
