#!/usr/bin/env bash
# Synthesize SYNTH_TOP from SYNTH_FLIST into SYNTH_DIR against the slow corner.
set -eu
cd "$ROOT"
mkdir -p "$SYNTH_DIR"
for list in $SYNTH_FLIST; do
  [ -f "$list" ] || { echo "synth: no file list $list" >&2; exit 1; }
done
[ -f "$SYNTH_SDC" ] || { echo "synth: no constraints $SYNTH_SDC" >&2; exit 1; }
"$ROOT/dv/scripts/flist.sh" $SYNTH_FLIST > "$SYNTH_DIR/files.txt"

# MACROS
# Each macro with a model under rtl/ comes from its own Liberty file, and the
# models stay out of the sources.
model_pattern="^[[:space:]]*module[[:space:]]+($MACRO_PATTERN)([^A-Za-z0-9_]|$)"
libs=$SYNTH_LIBS
for module in $(grep -rhoE --include='*.sv' --include='*.v' "$model_pattern" rtl \
                | sed -E 's/.*module[[:space:]]+([A-Za-z0-9_]+).*/\1/' | sort -u); do
  lib=$ASAP7_LIB_DIR/$module.lib
  [ -f "$lib" ] || { echo "synth: no Liberty file for macro $module ($lib)" >&2; exit 1; }
  libs="$libs $lib"
done

# SOURCES
: > "$SYNTH_DIR/sources.txt"
: > "$SYNTH_DIR/includes.txt"
while read -r word; do
  case $word in
    +incdir+*) echo "${word#+incdir+}" >> "$SYNTH_DIR/includes.txt" ;;
    [-+]*) echo "synth: option $word in $SYNTH_FLIST is not passed on" >&2 ;;
    *) grep -qE "$model_pattern" "$word" || echo "$word" >> "$SYNTH_DIR/sources.txt" ;;
  esac
done < "$SYNTH_DIR/files.txt"

# RUN
export SYNTH_LIB_FILES=$libs
export SYNTH_SOURCES=$SYNTH_DIR/sources.txt
export SYNTH_INCLUDES=$SYNTH_DIR/includes.txt
export SYNTH_THREADS=${JOBS:-1}
export SYNTH_ROOT=$ROOT
status=0
TMPDIR=/tmp $GATESYN "$ROOT/tools/synth.tcl" > "$SYNTH_DIR/synth.log" 2>&1 || status=$?
if [ $status -ne 0 ]; then
  grep -E 'ERROR' "$SYNTH_DIR/synth.log" >&2 || true
  echo "synth: failed, see $SYNTH_DIR/synth.log" >&2
  exit $status
fi

# The verdict is the note on the estimate of the layout. The reports time ideal
# clocks and wires by fan-out before repair, so their slack reads lower.
verdict=$(grep -m 1 'FLOW-040' "$SYNTH_DIR/synth.log" || true)
echo "$verdict" >> "$SYNTH_DIR/timing_summary.txt"
cat "$SYNTH_DIR/timing_summary.txt"
case $verdict in
  *" is met "*) ;;
  *)
    echo "synth: the clock is not met, see $SYNTH_DIR/synth.log" >&2
    exit 1
    ;;
esac
