#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the product with eqy, on the module of its file.
# The design is read with the shared package and the unit's own packages.
set -u
ROOT=${ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
BUILD=${BUILD:-$ROOT/build}
PYTHON=${PYTHON:-python3}
table=$ROOT/dv/mutants/mutants.tsv
id=$1
row_field() {
  awk -F '\t' -v id="$1" -v col="$2" '$1 == id { print $col; exit }' "$table"
}
file=$(row_field "$id" 3) line=$(row_field "$id" 4) old=$(row_field "$id" 6) new=$(row_field "$id" 7)
dir=$BUILD/mutants/$id/equiv
rm -rf "$dir"
mkdir -p "$dir/work"

# SOURCES
module=$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$ROOT/$file" | head -n 1)
packages=("$ROOT/rtl/common/pyr_pkg.sv")
for pkg in "$ROOT/$(dirname "$file")"/pyr_*_pkg.sv; do
  [ -f "$pkg" ] && [ "$pkg" != "$ROOT/$file" ] && packages+=("$pkg")
done
# Submodules come from the common folder and the unit's own folder, less checkers.
modules=()
for src in "$ROOT"/rtl/common/pyr_*.sv "$ROOT/$(dirname "$file")"/pyr_*.sv; do
  case "$src" in
    *_pkg.sv | *_chk.sv | "$ROOT/$file") ;;
    *) modules+=("$src") ;;
  esac
done
cp "${packages[@]}" "${modules[@]}" "$dir/work/"
cp "$ROOT/$file" "$dir/work/gold.sv"
if ! "$PYTHON" - "$dir/work/gold.sv" "$line" "$old" "$new" "$dir/work/gate.sv" <<'PY'; then
import sys
path, number, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split("\n")
if old not in lines[number - 1]:
    sys.exit("line %d no longer holds the old text" % number)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(out, "w").write("\n".join(lines))
PY
  echo "equiv $id: could not apply the row"
  exit 1
fi
names=$(for p in "${packages[@]}" "${modules[@]}"; do basename "$p"; done | tr '\n' ' ')

# PROOF
cat > "$dir/work/mutant.eqy" <<EQY
[gold]
read_slang $names gold.sv --top $module
prep -top $module

[gate]
read_slang $names gate.sv --top $module
prep -top $module

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
EQY
if (cd "$dir/work" && TMPDIR=/tmp timeout 900 eqy -f mutant.eqy) > "$dir/eqy.log" 2>&1 \
   && grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
  echo "equiv $id: proved equivalent ($module)"
  exit 0
fi
echo "equiv $id: not proved, see $dir/eqy.log"
exit 1
