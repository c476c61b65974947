#!/usr/bin/env bash
# Job file of eqcheck: routed netlist against the RTL reference
# Usage: eq_job.sh TOP "LIBS" BUDGET_S
set -euo pipefail
top=$1
libs=$2
budget=$3

list=""
for lib in $libs; do
  list="$list${list:+, }'$lib'"
done

cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
JOB
