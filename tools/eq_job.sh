#!/usr/bin/env bash
# Writes the eqcheck job that compares in/net.v with the reference in/ref.v,
# guided by the synthesis stages in in/stages.
# Usage: tools/eq_job.sh TOP LIBERTY.. > job.yaml (run from the check's folder)
set -euo pipefail

top=$1
shift
libs=""
for lib in "$@"; do
  libs+="${libs:+, }'$lib'"
done

cat <<YAML
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 1200
report_json: 'report.json'
log_file: 'eqcheck.log'
YAML
