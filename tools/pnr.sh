#!/usr/bin/env bash
# Lay out one unit with gatesyn, laypnr and eqcheck, and record PASS only when every step ran and every figure is clean.
set -u
unit=$1 top=$2 flists=$3
[ -n "$unit" ] || { echo "pnr: no unit named" >&2; exit 1; }
dir=$BUILD/pnr/$unit
flow_results=$dir/flow/results/asap7/$unit/base
flow_reports=$dir/flow/reports/asap7/$unit/base
flow_logs=$dir/flow/logs/asap7/$unit/base
summary=$dir/summary.txt
mkdir -p "$BUILD/pnr/results"
# PNR_REUSE=1 keeps the netlist and layout of the last run and redoes the
# figures and the proofs.
reuse=${PNR_REUSE:-0}
if [ "$reuse" = 1 ]; then
  rm -rf "$dir/eq"
else
  rm -rf "$dir"
fi
mkdir -p "$dir/synth" "$dir/flow" "$dir/eq"
rm -f "$BUILD/pnr/results/$unit"
started=$(date +%s)

figure() {
  echo "$1 $2" >> "$summary"
}
lookup() {
  awk -v key="$1" '$1 == key { print $2; exit }' "$2" 2>/dev/null
}
finish() {
  local verdict=$1 reason=${2:-}
  figure result "$verdict"
  [ -n "$reason" ] && echo "reason $reason" >> "$summary"
  figure run_time_s $(($(date +%s) - started))
  echo "$verdict" > "$BUILD/pnr/results/$unit"
  printf '%-28s %s\n' "pnr $unit" "$verdict${reason:+ ($reason)}"
  [ "$verdict" = PASS ]
  exit
}
previous_commit=$(lookup rtl_commit "$summary")
: > "$summary"
figure unit "$unit"
figure top "$top"
# A reused netlist and its reference are those of the RTL that the last run read.
if [ "$reuse" = 1 ] && [ -n "$previous_commit" ]; then
  figure rtl_commit "$previous_commit"
else
  figure rtl_commit "$(git -C "$ROOT" log -1 --format=%h -- rtl)$(git -C "$ROOT" diff --quiet HEAD -- rtl || echo +changes)"
fi
[ -n "$top" ] && [ -n "$flists" ] || finish FAIL "no top module or file list registered"

# SOURCES
# Macro models stay out, and every modeled macro is read from its Liberty file
# after the standard cells, whose time unit counts.
cd "$ROOT"
model_pattern="^[[:space:]]*module[[:space:]]+($MACRO_PATTERN)([^A-Za-z0-9_]|$)"
"$ROOT/dv/scripts/flist.sh" $flists > "$dir/synth/files.txt" 2> "$dir/synth/flist.log" \
  || finish FAIL "file lists, see $dir/synth/flist.log"
: > "$dir/synth/sources.txt"
: > "$dir/synth/includes.txt"
while read -r word; do
  case $word in
    +incdir+*) echo "${word#+incdir+}" >> "$dir/synth/includes.txt" ;;
    [-+]*) finish FAIL "option $word in a file list" ;;
    *) grep -qE "$model_pattern" "$word" || echo "$word" >> "$dir/synth/sources.txt" ;;
  esac
done < "$dir/synth/files.txt"
libs=$SYNTH_LIBS
for module in $(grep -rhoE --include='*.sv' --include='*.v' "$model_pattern" rtl \
                | sed -E 's/.*module[[:space:]]+([A-Za-z0-9_]+).*/\1/' | sort -u); do
  [ -f "$ASAP7_LIB_DIR/$module.lib" ] || finish FAIL "no Liberty file for macro $module"
  libs="$libs $ASAP7_LIB_DIR/$module.lib"
done

# SYNTHESIS
step_start=$(date +%s)
if [ "$reuse" != 1 ]; then
  PNR_TOP=$top PNR_SYNTH_DIR=$dir/synth PNR_SYNTH_LIBS=$libs PNR_THREADS=$PNR_CORES TMPDIR=/tmp \
    timeout "$PNR_SYNTH_TIMEOUT" "$GATESYN" "$ROOT/tools/pnr_synth.tcl" > "$dir/synth/synth.log" 2>&1 \
    || finish FAIL "synthesis, see $dir/synth/synth.log"
  figure synth_time_s $(($(date +%s) - step_start))
fi
netlist=$dir/synth/$top.v
estimate=$(grep -m 1 'FLOW-040' "$dir/synth/synth.log" || true)
cells=$(sed -nE 's/.*FLOW-040\] ([0-9]+) cells.*/\1/p' <<< "$estimate")
[ -f "$netlist" ] && [ -n "$cells" ] || finish FAIL "no netlist or cell count, see $dir/synth/synth.log"
figure synth_cells "$cells"
figure synth_estimate "$(sed -nE 's/.*; (the clock .*), by an estimate.*/\1/p' <<< "$estimate" | tr ' ' '_')"
grep -q 'FLOW-042' "$dir/synth/synth.log" && figure synth_relaxed yes
area=$(sed -nE 's/.*FLOW-040\] .* area ([0-9.]+);.*/\1/p' <<< "$estimate")
figure synth_area_um2 "$area"
ports=$(awk -v top="$top" '
  $1 == "module" && index($2, top "(") == 1 { inside = 1 }
  inside && ($1 == "input" || $1 == "output" || $1 == "inout") {
    width = 1
    if ($2 ~ /^\[/) { split(substr($2, 2, length($2) - 2), range, ":"); width = range[1] - range[2]; if (width < 0) width = -width; width++ }
    bits += width
  }
  inside && $1 == "endmodule" { exit }
  END { print bits + 0 }' "$netlist")
figure port_bits "$ports"
macros=$(grep -oE "^[[:space:]]*($MACRO_PATTERN)[[:space:]]" "$netlist" | tr -d ' ' | sort -u | tr '\n' ' ')
figure macros "${macros:-none}"
figure macro_count "$(grep -cE "^[[:space:]]*($MACRO_PATTERN)[[:space:]]" "$netlist")"

# EQUIVALENCE
# Two proofs: the RTL against the synthesized netlist, guided by the stages of
# synthesis, and that netlist against the routed one, register by register.
# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below.
macro_libs=
for macro in $macros; do
  macro_libs="$macro_libs $ASAP7_LIB_DIR/$macro.lib"
done
liberty="[$(printf "'%s', " $SYNTH_LIBS $macro_libs | sed 's/, $//')]"

prove() {
  local name=$1 golden=$2 candidate=$3 claim=$4 work=$dir/eq/$1 status
  mkdir -p "$work/in"
  cp $(printf "%s\n" $golden $candidate | sort -u) "$work/in/"
  [ "$name" = rtl ] && cp -r "$dir/synth/stages" "$work/in/stages"
  {
    echo "input_paths:"
    echo "  - [$(for f in $golden; do printf "'in/%s', " "$(basename "$f")"; done | sed 's/, $//')]"
    echo "  - [$(for f in $candidate; do printf "'in/%s', " "$(basename "$f")"; done | sed 's/, $//')]"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: $liberty"
    echo "clock: ['clk']"
    echo "threads: $PNR_CORES"
    echo "budget_wall_s: $PNR_EQUIV_BUDGET"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "$claim"
  } > "$work/job.yaml"
  local step_start=$(date +%s)
  (cd "$work" && timeout $((PNR_EQUIV_BUDGET + 300)) "$EQCHECK" --config job.yaml) > "$work/run.log" 2>&1
  status=$?
  figure "equiv_${name}_time_s" $(($(date +%s) - step_start))
  figure "equiv_${name}_exit" "$status"
  return $status
}

prove_rtl() {
  prove rtl "$dir/synth/ref.v $dir/synth/ref.v.boxes" "$netlist $dir/synth/ref.v.boxes" \
    "$(printf '%s\n' "mode: replace" "golden_x: free" "coarse_cells: true" "reset: {$SYNTH_RESET: 0}" \
       "reset_cycles: 2" "hints: ['in/stages']")"
}

# PNR_LAYOUT=0 stops after synthesis and the proof of its netlist, as a failure.
if [ "${PNR_LAYOUT:-1}" = 0 ]; then
  prove_rtl
  rtl_status=$?
  figure equivalence "netlist only, exit $rtl_status"
  finish FAIL "layout not run (PNR_LAYOUT=0), RTL proof exit $rtl_status, see $dir/eq/rtl/run.log"
fi

# LAYOUT
# The flow copies the netlist and runs every stage through the final report,
# whose hook writes signoff.txt.
step_start=$(date +%s)
if [ "$reuse" != 1 ]; then
  (cd "$dir" && timeout "$PNR_FLOW_TIMEOUT" make -f "$FLOW_HOME/Makefile" \
     DESIGN_CONFIG="$ROOT/syn/pnr/config.mk" WORK_HOME="$dir/flow" \
     OPENROAD_EXE="$(command -v "$LAYPNR")" NUM_CORES="$PNR_CORES" \
     PNR_UNIT="$unit" PNR_TOP="$top" PNR_NETLIST="$netlist" PNR_CELLS="$cells" PNR_AREA="$area" PNR_PORTS="$ports" PNR_MACROS="$macros" \
     finish) > "$dir/flow.log" 2>&1
  status=$?
  figure layout_time_s $(($(date +%s) - step_start))
else
  [ -f "$flow_results/6_final.v" ] && status=0 || status=1
fi

# ROUTER DRC
# The router's count after its last iteration, checked against its report
# file. It is recorded also when a later stage stopped the flow.
drc_log=$(sed -nE 's/.*Number of violations = ([0-9]+).*/\1/p' "$flow_logs/5_2_route.log" 2>/dev/null | tail -n 1)
drc_report=$(grep -ciE 'violation type' "$flow_reports/5_route_drc.rpt" 2>/dev/null || true)
if [ -n "$drc_log" ]; then
  figure drc_violations $((drc_log > ${drc_report:-0} ? drc_log : ${drc_report:-0}))
fi

[ $status -eq 124 ] && finish FAIL "layout time-out after $PNR_FLOW_TIMEOUT s, see $dir/flow.log"
if [ $status -ne 0 ]; then
  stage=$(ls -t "$flow_logs"/*.log 2>/dev/null | head -n 1 | xargs -r basename | sed 's/\.log$//')
  finish FAIL "layout stopped in ${stage:-its first stage}${drc_log:+ with $drc_log DRC violations}, see $dir/flow.log"
fi
[ -n "$drc_log" ] || finish FAIL "no violation count in $flow_logs/5_2_route.log"
signoff=$flow_reports/signoff.txt
[ -f "$signoff" ] && [ -f "$flow_results/6_final.v" ] || finish FAIL "no sign-off report or routed netlist"
cat "$signoff" >> "$summary"

if [ "${PNR_EQUIV:-1}" = 0 ]; then
  figure equivalence "not run"
  finish FAIL "equivalence not run (PNR_EQUIV=0); PNR_REUSE=1 runs it on this layout"
fi
prove_rtl
rtl_status=$?
cp "$flow_results/6_final.v" "$dir/eq/routed.v"
prove routed "$netlist $dir/synth/ref.v.boxes" "$dir/eq/routed.v $dir/synth/ref.v.boxes" "registers: paired"
routed_status=$?
status=$((rtl_status > routed_status ? rtl_status : routed_status))
case "$rtl_status/$routed_status" in
  0/0) figure equivalence pass ;;
  1/*|*/1) figure equivalence "not equivalent" ;;
  2/*|*/2) figure equivalence "no answer" ;;
  *) figure equivalence "not run (exit $rtl_status and $routed_status)" ;;
esac

# VERDICT
faults=()
for corner in WC BC; do
  for kind in setup hold; do
    slack=$(lookup "${kind}_slack_$corner" "$summary")
    if [ -z "$slack" ]; then
      faults+=("no $kind slack at $corner")
    elif awk -v s="$slack" 'BEGIN { exit !(s < 0 || s ~ /^-/) }'; then
      path=$(grep -m 2 -E '^(Startpoint|Endpoint):' "$flow_reports/signoff_${corner}_$kind.rpt" \
             | sed -E 's/^[A-Za-z]+: ([^ ]+).*/\1/' | paste -sd '>' -)
      faults+=("$kind $slack ps at $corner, $path")
    fi
  done
done
[ "$(lookup drc_violations "$summary")" = 0 ] || faults+=("$(lookup drc_violations "$summary") DRC violations")
[ "$(lookup unrouted_nets "$summary")" = 0 ] || faults+=("$(lookup unrouted_nets "$summary") unrouted nets")
[ "$rtl_status" = 0 ] || faults+=("equivalence of the RTL and the netlist exit $rtl_status, see $dir/eq/rtl/run.log")
[ "$routed_status" = 0 ] || faults+=("equivalence of the netlist and the routed netlist exit $routed_status, see $dir/eq/routed/run.log")
if [ ${#faults[@]} -eq 0 ]; then
  finish PASS
else
  finish FAIL "$(IFS=';'; echo "${faults[*]}" | sed 's/;/, /g')"
fi
