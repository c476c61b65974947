#!/usr/bin/env bash
# Job file of eqcheck: routed netlist against the RTL reference
# Usage: eq_job.sh TOP "LIBS" BUDGET_S FINDINGS THREADS
set -euo pipefail
top=$1
libs=$2
budget=$3
findings=$4
threads=$5

list=""
for lib in $libs; do
  list="$list${list:+, }'$lib'"
done

# Hold the netlist to every value that an unknown of the reference may take.
# Every read past a table end has a defined value, so the x that the findings
# still list, such as the unused tail of a table, never reaches a compared
# point; one that did would fail the proof.
if [ ! -f "$findings" ]; then
  echo "eq_job.sh: no findings file $findings" >&2
  exit 1
fi

# Compare both designs from the synchronous reset, which sets every control
# register; data registers may power up anyhow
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
reset: {i_rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
JOB
