#!/usr/bin/env bash
# Print one row of layout figures for each named unit from its summary.txt.
set -u
columns="result synth_cells macro_count unrouted_nets drc_violations setup_slack_WC setup_tns_WC hold_slack_WC hold_tns_WC setup_slack_BC setup_tns_BC hold_slack_BC hold_tns_BC equivalence rtl_commit run_time_s"
printf '%-12s' unit
for column in $columns; do printf ' %-14s' "$column"; done
echo
for unit in "$@"; do
  summary=$BUILD/pnr/$unit/summary.txt
  printf '%-12s' "$unit"
  for column in $columns; do
    value=$(awk -v key="$column" '$1 == key { $1 = ""; sub(/^ /, ""); print; exit }' "$summary" 2>/dev/null)
    printf ' %-14s' "${value:--}"
  done
  echo
done
