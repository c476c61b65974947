#!/usr/bin/env bash
# Sequential equivalence of a routed block and its RTL with Yosys and ABC, in
# two steps: the RTL against the synthesized netlist, then that netlist
# against the routed one
# Usage: eq_open.sh TOP "PARAMS" FILELIST SYNTH_NETLIST ROUTED_NETLIST "LIBS" DIR BUDGET_S
set -euo pipefail
top=$1
params=$2
filelist=$3
synth_netlist=$(realpath "$4")
routed_netlist=$(realpath "$5")
libs=$6
dir=$7
budget=$8

mkdir -p "$dir"
sources=$(grep -v '^\s*\(#\|//\|$\)' "$filelist" | xargs realpath | tr '\n' ' ')
overrides=""
for param in $params; do
  overrides="$overrides -G $param"
done
cd "$dir"

# Read the functions of the combinational cells from Liberty. Sequential
# libraries are left out, because their flip-flops are modelled below, and
# macros stay empty boxes, which no proof can pass through.
echo "eq_open: reading the cell libraries"
: > cells.ys
for lib in $libs; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" > "$name" ;;
    *) cp "$lib" "$name" ;;
  esac
  if grep -q '^\s*\(ff\|latch\)\s*(' "$name"; then
    continue
  elif grep -q '^\s*bus\s*(' "$name"; then
    echo "read_liberty -lib $name" >> cells.ys
  else
    echo "read_liberty -ignore_miss_func $name" >> cells.ys
  fi
done

# Model each flip-flop of the netlists as a register behind its inverted
# output. Any other sequential cell stays undefined and stops the check.
: > flops.v
for cell in $(cat "$synth_netlist" "$routed_netlist" | grep -oE '\bDFFHQNx[0-9]+_[A-Za-z0-9_]+' | sort -u); do
  cat >> flops.v <<MODEL
module $cell (output QN, input D, input CLK);
  reg q;
  always @(posedge CLK) q <= D;
  assign QN = ~q;
endmodule
MODEL
done

# Build the reference from the RTL, with its unknown values taken as 0
echo "eq_open: reading the RTL of $top"
cat > gold.ys <<SCRIPT
read_slang -D SYNTHESIS --top $top $overrides $sources
hierarchy -check -top $top
proc
flatten
opt_clean
memory -nomap
memory_map
opt -nodffe -nosdff
setundef -undriven -zero
setundef -zero
rename -top gold
write_rtlil gold.il
SCRIPT
yosys -q -l gold.log gold.ys

# Read a netlist with the cell models: read_netlist FILE NAME
read_netlist() {
  cat > "$2.ys" <<SCRIPT
script cells.ys
read_verilog flops.v
read_verilog $1
hierarchy -check -top $top
proc
flatten
opt_clean
rename -top $2
write_rtlil $2.il
SCRIPT
  yosys -q -l "$2.log" "$2.ys"
}

echo "eq_open: reading the netlists"
read_netlist "$synth_netlist" synth
read_netlist "$routed_netlist" routed

# Compare two designs from the state in which every register holds 0, and
# give the last engine, property-directed reachability, most of the time:
# prove GOLDEN GATE
step_budget=$((budget / 2))
prove() {
  cat > "$1_$2.ys" <<SCRIPT
read_rtlil $1.il
read_rtlil $2.il
miter -equiv -flatten $1 $2 miter
hierarchy -top miter
delete t:\$scopeinfo
techmap
opt -fast -nodffe -nosdff
dffunmap
techmap
opt -fast -nodffe -nosdff
aigmap
opt_clean
setundef -init -zero
stat
write_aiger -zinit $1_$2.aig
SCRIPT
  yosys -q -l "$1_$2.log" "$1_$2.ys"
  echo "eq_open: proving $2 against $1, at most $step_budget s"
  local start
  local status=0
  start=$(date +%s)
  timeout "$step_budget" yosys-abc -c "read_aiger $1_$2.aig; print_stats; dprove -v -T $((step_budget * 3 / 4))" \
    > "$1_$2.prove.log" 2>&1 || status=$?
  echo "equivalence: $2 against $1, $(($(date +%s) - start)) s"
  grep -E "i/o =|Networks are" "$1_$2.prove.log" || true
  [ $status -eq 0 ] && grep -q "Networks are equivalent" "$1_$2.prove.log"
}

if prove gold synth && prove synth routed; then
  echo "eq_open: $top proved equivalent from the all-zero register state"
else
  echo "eq_open: $top not proved"
  exit 1
fi
