#!/usr/bin/env bash
# Writes the eqcheck job that compares in/net.v with the reference in/ref.v,
# guided by the synthesis stages in in/stages.
# Usage: tools/eq_job.sh TOP LIBERTY.. > job.yaml (run from the check's folder)
# EQ_BUDGET_S sets the wall budget in seconds (1200 unless given).
set -euo pipefail

top=$1
shift
budget=${EQ_BUDGET_S:-1200}
[[ $budget =~ ^[1-9][0-9]*$ ]] || { echo "eq_job.sh: bad EQ_BUDGET_S '$budget'" >&2; exit 1; }
libs=""
for lib in "$@"; do
  libs+="${libs:+, }'$lib'"
done

# A synchronous reset of one cycle sets every register that has a reset,
# which is all the interface specification asks of a reset.

# An undriven net of the RTL (such as the unused lanes of the SISO array at
# two decoders) is x in the reference, and any value of the netlist may
# stand for it there. Elsewhere the netlist must match whatever x holds.
[[ -f in/findings.txt ]] || { echo "eq_job.sh: no in/findings.txt" >&2; exit 1; }
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' in/findings.txt; then
  golden_x=dont_care
fi

cat <<YAML
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
reset: {rst_n: 0}
reset_cycles: 1
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
YAML
