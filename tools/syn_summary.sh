#!/usr/bin/env bash
# Results of synthesis and layout runs
# Usage: syn_summary.sh synth DIR TOP | synth-total DIRS.. | pnr DIR TOP | total RESETX_DIR DIRS..
set -uo pipefail
mode=$1
shift

# Print cells, area and slack of one synthesis; fail on a missing or unparsed figure
synth_figures() {
  local dir=$1
  local line cells registers area est_slack wns runtime
  line=$(grep -h "\[FLOW-040\]" "$dir/synth.log" 2>/dev/null | tail -n 1)
  cells=$(sed -nE 's/.*\] ([0-9]+) cells.*/\1/p' <<< "$line")
  registers=$(sed -nE 's/.*, ([0-9]+) of them registers.*/\1/p' <<< "$line")
  est_slack=$(sed -nE 's/.*met with ([0-9-]+) ps to spare.*/\1/p; s/.*missed by ([0-9.]+) ps.*/-\1/p' <<< "$line")
  area=$(awk '$1 == "area" && NF == 2 {print $2}' "$dir/area.rpt" 2>/dev/null)
  wns=$(awk '$1 == "worst" && $2 == "slack" && NF == 3 {print $3}' "$dir/wns.rpt" 2>/dev/null)
  runtime=$(sed -nE 's/^synth: ([0-9.]+) s.*/\1/p' "$dir/synth.log" 2>/dev/null)
  printf 'cells %s registers %s area_um2 %s wns_ps %s est_slack_ps %s runtime_s %s\n' \
    "${cells:-none}" "${registers:-none}" "${area:-none}" "${wns:-none}" "${est_slack:-none}" "${runtime:-none}"
  local value
  for value in "$cells" "$registers" "$area" "$wns" "$est_slack" "$runtime"; do
    [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || return 1
  done
  awk -v w="$wns" -v e="$est_slack" 'BEGIN {exit !(w >= 0 && e >= 0)}'
}

case $mode in
  synth)
    dir=$1
    top=$2
    if figures=$(synth_figures "$dir"); then
      echo "synth pass $top $figures"
    else
      echo "synth FAIL $top $figures (see $dir/setup.rpt)"
      exit 1
    fi
    ;;

  pnr)
    dir=$1
    top=$2
    verdict=pass
    notes=""
    for step in synth layout signoff eqcheck; do
      if [ ! -f "$dir/$step.status" ]; then
        verdict=FAIL
        notes="$notes $step:fail"
      fi
    done
    if [ -f "$dir/signoff.log" ]; then
      for key in setup_ws_WC setup_ws_BC hold_ws_WC hold_ws_BC; do
        value=$(awk -v k="$key" '$1 == "signoff" && $2 == k {print $3}' "$dir/signoff.log")
        notes="$notes $key:${value:-none}"
        if [ -z "$value" ] || awk -v v="$value" 'BEGIN {exit !(v < 0)}'; then
          verdict=FAIL
        fi
      done
      for key in unrouted_nets drc_violations; do
        value=$(awk -v k="$key" '$1 == "signoff" && $2 == k {print $3}' "$dir/signoff.log")
        notes="$notes $key:${value:-none}"
        [ "$value" = 0 ] || verdict=FAIL
      done
      for key in cells macros area_um2; do
        notes="$notes $key:$(awk -v k="$key" '$1 == "signoff" && $2 == k {print $3}' "$dir/signoff.log")"
      done
    fi
    if [ -f "$dir/eq/tables.result" ]; then
      notes="$notes tables:$(sed -nE 's/^tables: ([0-9]+) of ([0-9]+) pass/\1\/\2/p' "$dir/eq/tables.result")"
    fi
    runtime=$(sed -nE 's/^layout: ([0-9.]+) s.*/\1/p' "$dir/layout.log" 2>/dev/null)
    eq_runtime=$(sed -nE 's/^eqcheck: ([0-9.]+) s.*/\1/p' "$dir/eq/eqcheck.log" 2>/dev/null)
    echo "pnr $verdict $top$notes layout_s:${runtime:-none} eqcheck_s:${eq_runtime:-none}"
    ;;

  synth-total)
    fail=0
    for dir in "$@"; do
      cat "$dir/synth.result" 2>/dev/null || echo "synth FAIL $(basename "$dir") no result"
      grep -q "^synth pass" "$dir/synth.result" 2>/dev/null || fail=1
    done
    exit $fail
    ;;

  total)
    resetx_dir=$1
    shift
    fail=0
    for dir in "$@"; do
      cat "$dir/pnr.result" 2>/dev/null || echo "pnr FAIL $(basename "$dir") no result"
      grep -q "^pnr pass" "$dir/pnr.result" 2>/dev/null || fail=1
    done
    if [ -f "$resetx_dir/resetx.status" ]; then
      echo "resetx pass ym_top"
    else
      echo "resetx FAIL ym_top"
      fail=1
    fi
    exit $fail
    ;;
esac
