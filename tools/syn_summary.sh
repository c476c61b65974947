#!/usr/bin/env bash
# Results of synthesis and layout runs
# Usage: syn_summary.sh synth DIR TOP | pnr DIR TOP | total RESETX_DIR DIRS..
set -uo pipefail
mode=$1
shift

# Print cells, area and estimated slack of one synthesis
synth_figures() {
  local dir=$1
  local line
  line=$(grep -h "\[FLOW-040\]" "$dir/synth.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "synth no result"
    return 1
  fi
  local cells registers area slack runtime
  cells=$(sed -nE 's/.*\] ([0-9]+) cells.*/\1/p' <<< "$line")
  registers=$(sed -nE 's/.*, ([0-9]+) of them registers.*/\1/p' <<< "$line")
  area=$(sed -nE 's/.*area ([0-9.]+);.*/\1/p' <<< "$line")
  slack=$(sed -nE 's/.*met with ([0-9-]+) ps to spare.*/\1/p' <<< "$line")
  [ -n "$slack" ] || slack=missed
  runtime=$(sed -nE 's/^synth: ([0-9.]+) s.*/\1/p' "$dir/synth.log")
  printf 'cells %s registers %s area_um2 %s est_slack_ps %s sta_wns_ps %s runtime_s %s\n' \
    "$cells" "$registers" "$area" "$slack" "$(awk '{print $3}' "$dir/wns.rpt" 2>/dev/null)" "$runtime"
  grep -q "met with" <<< "$line"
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
    runtime=$(sed -nE 's/^layout: ([0-9.]+) s.*/\1/p' "$dir/layout.log" 2>/dev/null)
    eq_runtime=$(sed -nE 's/^eqcheck: ([0-9.]+) s.*/\1/p' "$dir/eq/eqcheck.log" 2>/dev/null)
    echo "pnr $verdict $top$notes layout_s:${runtime:-none} eqcheck_s:${eq_runtime:-none}"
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
