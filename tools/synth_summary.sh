#!/usr/bin/env bash
# Collects the figures of one synthesis run (gatesyn log and reports, laypnr
# timing at WC and BC) into RUN_DIR/summary.txt. Any missing figure fails.
# Usage: tools/synth_summary.sh RUN_DIR
set -euo pipefail

run_dir=$1
log=$run_dir/synth.log
results=$run_dir/results.txt

fail() {
  echo "synth_summary: $run_dir: $*" >&2
  exit 1
}

for file in "$log" "$results" "$run_dir/sta_WC.txt" "$run_dir/sta_BC.txt"; do
  [[ -s $file ]] || fail "missing $file"
done
if grep -q '^ERROR' "$log"; then
  fail "synthesis reported errors"
fi

result_line=$(grep '\[FLOW-040\]' "$log" | tail -1)
[[ -n $result_line ]] || fail "no FLOW-040 result line in $log"
if [[ $result_line =~ met\ with\ ([0-9.]+)\ ps\ to\ spare ]]; then
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $result_line =~ missed\ by\ ([0-9.]+)\ ps ]]; then
  estimate_slack=-${BASH_REMATCH[1]}
else
  fail "cannot read the slack of: $result_line"
fi

field() {
  local value
  value=$(awk -v key="$1" '$0 ~ "^"key" " { print $NF }' "$2")
  [[ -n $value ]] || fail "no '$1' in $2"
  echo "$value"
}

cells=$(field cells "$results")
registers=$(field registers "$results")
area=$(field area "$results")
netlist=$(ls "$run_dir"/*.v)
macros=$(grep -cE '^\s*fake(ram|regfile)[0-9a-z_]+ ' "$netlist" || true)

{
  echo "cells $cells"
  echo "registers $registers"
  echo "macros $macros"
  echo "area_um2 $area"
  echo "estimate_setup_slack_WC $estimate_slack"
  for corner in WC BC; do
    for key in setup_wns setup_tns hold_wns hold_tns; do
      echo "${key}_$corner $(field "$key" "$run_dir/sta_$corner.txt")"
    done
  done
} > "$run_dir/summary.txt"
cat "$run_dir/summary.txt"
