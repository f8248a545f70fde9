#!/usr/bin/env bash
# Writes the eqcheck job that compares in/net.v with the reference in/ref.v,
# guided by the synthesis stages in in/stages.
# Usage: tools/eq_job.sh TOP LIBERTY.. > job.yaml (run from the check's folder)
# EQ_BUDGET_S sets the wall budget in seconds (1200 unless given).
# EQ_GOLDEN_X is free unless given, or dont_care for a unit whose reference
# has undriven or x nets that the netlist cannot match.
set -euo pipefail

top=$1
shift
budget=${EQ_BUDGET_S:-1200}
[[ $budget =~ ^[1-9][0-9]*$ ]] || { echo "eq_job.sh: bad EQ_BUDGET_S '$budget'" >&2; exit 1; }
golden_x=${EQ_GOLDEN_X:-free}
libs=""
for lib in "$@"; do
  libs+="${libs:+, }'$lib'"
done

# A synchronous reset of one cycle sets every register that has a reset,
# which is all the interface specification asks of a reset.

# Under free the netlist must match whatever value an x of the reference
# holds, so x that no reachable state selects costs nothing. dont_care lets
# any value of the netlist stand for an x (such as the unused lanes of the
# SISO array at two decoders) and says nothing about the netlist there, so
# it is refused where the reference has no x at all.
[[ -f in/findings.txt ]] || { echo "eq_job.sh: no in/findings.txt" >&2; exit 1; }
x_findings=$(grep -E '^(x|z|undriven|full_case|parallel_case) ' in/findings.txt || true)
if [[ -n $x_findings ]]; then
  echo "eq_job.sh: x in the reference, checked under golden_x: $golden_x" >&2
  echo "$x_findings" | sed 's/^/  /' >&2
fi
case $golden_x in
  free) ;;
  dont_care)
    [[ -n $x_findings ]] || { echo "eq_job.sh: golden_x: dont_care asked, but the reference has no x" >&2; exit 1; }
    ;;
  *)
    echo "eq_job.sh: bad EQ_GOLDEN_X '$golden_x'" >&2
    exit 1
    ;;
esac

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
