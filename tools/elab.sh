#!/usr/bin/env bash
# Read one design with gatesyn in lint mode and record PASS or FAIL.
# Every macro with a model under rtl/ is a black box, since synthesis takes the
# macros from their libraries.
set -u
name=$1 top=$2 flists=$3
dir=$BUILD/elab/$name
mkdir -p "$dir" "$BUILD/elab/results"
record() {
  echo "$1" > "$BUILD/elab/results/$name"
  printf '%-28s %s\n' "elab $name" "$1${2:+ ($2)}"
}
if [ -z "$top" ] || [ -z "$flists" ]; then
  record FAIL "no top module or file list registered for $name"
  exit 1
fi

cd "$ROOT"
if ! "$ROOT/dv/scripts/flist.sh" $flists > "$dir/files.txt" 2> "$dir/elab.log"; then
  record FAIL "see $dir/elab.log"
  exit 1
fi

# MACRO MODELS
# A port-only copy of each model stands for the macro, so that what the model
# instantiates need not be read.
model_pattern="^[[:space:]]*module[[:space:]]+($MACRO_PATTERN)([^A-Za-z0-9_]|$)"
: > "$dir/macro_ports.sv"
macro_args=(--ours "$dir/macro_ports.sv")
for model in $(grep -rlE --include='*.sv' --include='*.v' "$model_pattern" rtl | sort); do
  awk -v pattern="$model_pattern" '
    $0 ~ pattern { keep = 1 }
    keep { print }
    keep && /(input|output)/ { ports = 1 }
    keep && ports && /^[[:space:]]*\);/ { print "endmodule"; keep = 0; ports = 0 }
  ' "$model" >> "$dir/macro_ports.sv"
  for module in $(grep -ohE "$model_pattern" "$model" | sed -E 's/.*module[[:space:]]+([A-Za-z0-9_]+).*/\1/'); do
    macro_args+=(--blackbox "$module")
  done
done
: > "$dir/sources.f"
while read -r word; do
  if [[ $word == [-+]* ]] || ! grep -qE "$model_pattern" "$word" 2>/dev/null; then
    echo "$word" >> "$dir/sources.f"
  fi
done < "$dir/files.txt"

if $GATESYN lint --top "$top" $ELAB_FLAGS "${macro_args[@]}" -f "$dir/sources.f" >> "$dir/elab.log" 2>&1; then
  record PASS
else
  record FAIL "see $dir/elab.log"
  grep -m 5 -E 'ERROR|Warning' "$dir/elab.log" | sed 's/^/  /'
  exit 1
fi
