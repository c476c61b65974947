#!/usr/bin/env bash
# Equivalence of a routed block whose tables synthesis kept as modules: the
# block against its RTL with the tables as black boxes in eqcheck, then each
# table of the synthesized and the routed netlist against its RTL at every
# address in Poppy
# Usage: eq_tables.sh TOP "PARAMS" "TABLES" FILELIST SYNTH_NETLIST ROUTED_NETLIST "LIBS" "CELL_MODELS" DIR BUDGET_S THREADS
#        ["TABLE_PARAMS"]
set -uo pipefail
top=$1
params=$2
tables=$3
filelist=$(realpath "$4")
synth_netlist=$5
routed_netlist=$6
libs=$7
cell_models=$8
dir=$9
budget=${10}
threads=${11}
table_extra=${12:-}
root=$(pwd)

rm -rf "$dir"
mkdir -p "$dir/in"
for file in "$filelist" "$synth_netlist" "$routed_netlist"; do
  if [ ! -f "$file" ]; then
    echo "eq_tables: no file $file"
    exit 1
  fi
done
sources=$(grep -v '^\s*\(#\|//\|$\)' "$filelist")

# Write the reference with the tables as black boxes, from the sources that
# synthesis read
overrides=""
for param in $params; do
  overrides="$overrides -G $param"
done
boxes=""
for table in $tables; do
  boxes="$boxes --blackbox $table"
done
# Read the libraries too, so that the macros of the block are boxes
for lib in $libs; do
  boxes="$boxes --lib $lib"
done
echo "eq_tables: reference of $top with $tables as black boxes"
# shellcheck disable=SC2086
"${GATESYN:-gatesyn}" ref --top "$top" $overrides $boxes -o "$dir/in/ref.v" --findings "$dir/ref.findings" $sources \
  > "$dir/ref.log" 2>&1 || { tail -n 3 "$dir/ref.log"; exit 1; }

# Split the tables off both netlists, each with the ports of its box
status=0
for stage in synth routed; do
  netlist=$synth_netlist
  [ $stage = routed ] && netlist=$routed_netlist
  syn/split_tables.py "$dir/in/ref.v.boxes" "$netlist" "$top" "$dir/$stage" $tables || status=1
done
[ $status -eq 0 ] || exit 1
cp "$dir/routed/block.v" "$dir/in/routed.v"

# Prove the block with the tables as black boxes; without the ladder's hints,
# which name the tables' own nets
tools/eq_job.sh "$top" "$libs" "$budget" "$dir/ref.findings" "$threads" | grep -v '^hints:' > "$dir/job.yaml" \
  || exit 1
echo "eqcheck: $top routed netlist against RTL, tables as black boxes"
(cd "$dir" && /usr/bin/time -f "eqcheck: %e s, %M kB" "${EQCHECK:-eqcheck}" --config job.yaml > eqcheck.log 2>&1)
proof=$?
tail -n 2 "$dir/eqcheck.log"
grep -q "^eqcheck: [0-9]" "$dir/eqcheck.log" || proof=1

# Simulate each table of both netlists at every address against its RTL
tables_failed=0
tables_run=0
for stage in synth routed; do
  for netlist in "$dir/$stage"/*__*.v; do
    table=$(basename "$netlist" .v)
    table=${table%__*}
    bench=$root/syn/${table}_tb.sv
    rtl=$(grep -E "(^|/)$table\.sv$" <<< "$sources")
    run=$dir/$stage/$(basename "$netlist" .v)
    tables_run=$((tables_run + 1))

    # A table holds no state, or a sweep of its inputs would not cover it
    if grep -qE '^\s*(DFF|DHL|DLL|SDF|ICG)[A-Za-z0-9_]*\s' "$netlist"; then
      echo "table FAIL $table $stage: holds sequential cells"
      tables_failed=$((tables_failed + 1))
      continue
    fi
    if [ ! -f "$bench" ] || [ -z "$rtl" ]; then
      echo "table FAIL $table $stage: no testbench or RTL"
      tables_failed=$((tables_failed + 1))
      continue
    fi

    # Give the testbench those block and table parameters that it declares
    table_params=""
    for param in $params $table_extra; do
      grep -qE "parameter[^=]*\b${param%%=*}\b" "$bench" && table_params="$table_params -G $param"
    done
    { printf '%s\n' $cell_models; grep '_pkg\.sv$' <<< "$sources"; echo "$rtl"; realpath "$netlist"; echo "$bench"; } \
      > "$run.f"
    # shellcheck disable=SC2086
    "${POPPY:-poppy}" sim --timescale 1ns/1ps -f "$run.f" --top "${table}_tb" --seed 1 -nospecify $table_params \
      > "$run.log" 2>&1
    result=$?
    if [ $result -eq 0 ] && grep -q "^PASS $table:" "$run.log"; then
      echo "table pass $table $stage $(sed -nE "s/^PASS $table: ([0-9]+) addresses.*/\1/p" "$run.log") addresses"
    else
      echo "table FAIL $table $stage"
      grep -E "ERROR|FAIL" "$run.log" | head -n 3
      tables_failed=$((tables_failed + 1))
    fi
  done
done
echo "tables: $((tables_run - tables_failed)) of $tables_run pass" | tee "$dir/tables.result"

if [ $proof -ne 0 ]; then
  echo "eq_tables: $top not proved with the tables as black boxes"
  exit 1
fi
[ $tables_failed -eq 0 ] && [ $tables_run -gt 0 ]
