#!/usr/bin/env bash
# Collects the figures of one layout run (laypnr logs and reports, the
# eqcheck report) into WORK/summary.txt. Any missing figure fails.
# Usage: tools/pnr_summary.sh WORK TOP
set -euo pipefail

work=$1
top=$2
logs=$work/logs/asap7/$top/base
reports=$work/reports/asap7/$top/base

fail() {
  echo "pnr_summary: $work: $*" >&2
  exit 1
}

for file in "$logs/2_1_floorplan.log" "$logs/2_4_floorplan_pdn.log" "$logs/5_1_grt.log" \
  "$logs/6_report.log" "$reports/corner_slack.txt" "$reports/5_route_drc.rpt" \
  "$work/pnr_wiring.log" "$work/eq/report.json"; do
  [[ -f $file ]] || fail "missing $file"
done

# Die and core boxes of the floorplan, in um
bbox() {
  local line
  line=$(grep -m1 "$1" "$logs/2_1_floorplan.log") || fail "no '$1' in the floorplan log"
  read -r -a numbers <<< "$(grep -oE '[0-9]+\.[0-9]+' <<< "$line" | tr '\n' ' ')"
  [[ ${#numbers[@]} -eq 4 ]] || fail "cannot read: $line"
  echo "${numbers[@]}"
}
read -r die_x0 die_y0 die_x1 die_y1 <<< "$(bbox 'Die BBox')"
read -r core_x0 core_y0 core_x1 core_y1 <<< "$(bbox 'Core BBox')"

# Cell type report of the final layout: count and area of each kind
cell_field() {
  local value
  value=$(awk -v kind="$1" -v column="$2" '
    $0 ~ "^  " kind " +[0-9]+ +[0-9.]+$" { print $(NF - 2 + column) }' "$logs/6_report.log")
  [[ -n $value ]] || fail "no '$1' row in the cell type report"
  echo "$value"
}
total_count=$(cell_field Total 1)
total_area=$(cell_field Total 2)
macro_count=$(cell_field Macro 1)
fill_count=$(cell_field 'Fill cell' 1)
fill_area=$(cell_field 'Fill cell' 2)
tap_count=$(cell_field 'Tap cell' 1)

slack() {
  local value
  value=$(awk -v key="$1" '$1 == key { print $2 }' "$reports/corner_slack.txt")
  [[ -n $value ]] || fail "no $1 in corner_slack.txt"
  echo "$value"
}

# Supply grid: vias that pdngen removed (PDN-0195, with their count) and
# crossings where it placed none (PDN-0110)
pdn_log=$logs/2_4_floorplan_pdn.log
grep -q 'LPN-0001\] pdngen:' "$pdn_log" || fail "pdngen did not finish in $pdn_log"
if grep 'PDN-0195' "$pdn_log" | grep -qv 'Removing [0-9][0-9]* via(s) between'; then
  fail "cannot read a PDN-0195 line of $pdn_log"
fi
grid_vias_removed=$(sed -n 's/.*PDN-0195\] Removing \([0-9][0-9]*\) via(s) between.*/\1/p' \
  "$pdn_log" | awk '{ total += $1 } END { print total + 0 }')
grid_via_spots_missing=$(grep -c 'PDN-0110\] No via inserted between' "$pdn_log" || true)

# Nets of the global route, all of which the detailed router wires when
# check_wiring finds no fault
routed_nets=$(sed -n 's/.*GRT-0014\] Routed nets: \([0-9][0-9]*\)$/\1/p' "$logs/5_1_grt.log" |
  tail -1)
[[ -n $routed_nets ]] || fail "no count of routed nets in 5_1_grt.log"

faults=$(sed -n 's/^wiring faults: \([0-9][0-9]*\)$/\1/p' "$work/pnr_wiring.log")
[[ -n $faults ]] || fail "no wiring fault count in pnr_wiring.log"
drc=$(grep -c 'violation type' "$reports/5_route_drc.rpt" || true)

eq=$(python3 -c '
import json, sys
report = json.load(open(sys.argv[1]))
print(report["verdict"], report["exit_code"], round(report["resources"]["wall_s"]))
' "$work/eq/report.json") || fail "cannot read eq/report.json"
read -r eq_verdict eq_exit eq_wall <<< "$eq"

{
  awk -v x0="$die_x0" -v y0="$die_y0" -v x1="$die_x1" -v y1="$die_y1" \
    'BEGIN { printf "die_um %.1f x %.1f\n", x1 - x0, y1 - y0 }'
  echo "standard_cells $((total_count - macro_count - fill_count - tap_count))"
  echo "macros $macro_count"
  awk -v total="$total_area" -v fill="$fill_area" \
    -v x0="$core_x0" -v y0="$core_y0" -v x1="$core_x1" -v y1="$core_y1" \
    'BEGIN { printf "utilization_percent %.1f\n", 100 * (total - fill) / ((x1 - x0) * (y1 - y0)) }'
  for key in setup_wns_WC setup_wns_BC hold_wns_WC hold_wns_BC; do
    echo "$key $(slack $key)"
  done
  echo "grid_vias_removed $grid_vias_removed"
  echo "grid_via_spots_missing $grid_via_spots_missing"
  echo "routed_nets $routed_nets"
  echo "router_drc $drc"
  echo "wiring_faults $faults"
  echo "equivalence $eq_verdict exit $eq_exit"
  echo "equivalence_wall_s $eq_wall"
} > "$work/summary.txt"
cat "$work/summary.txt"
