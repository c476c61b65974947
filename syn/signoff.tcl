# Sign-off figures of a routed block

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set figures {}
proc figure {name value} {
  global figures
  lappend figures $name $value
  puts "signoff $name $value"
}

# Take the port clock over from layout, through the flow's hook
if {[info exists ::env(SIGNOFF_CLOCK_TCL)]} {
  source $::env(SIGNOFF_CLOCK_TCL)
}

# Read the earliest and latest arrival of i_clk at the registers of a corner
proc register_clock_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock i_clk -corner $corner -digits 2
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> early late]} {
      return [list $early $late]
    }
  }
  error "signoff: no clock latency for corner $corner"
}

# Time each corner with the port clock at that corner's tree. The neighbours
# sit on the same tree, and one latency for both corners would pair the fast
# tree's earliest edge with the slow tree's latest one.
foreach corner $::env(CORNERS) {
  lassign [register_clock_latency $corner] early late
  set_clock_latency -source -early $early [get_clocks io_clk]
  set_clock_latency -source -late $late [get_clocks io_clk]
  puts "signoff: corner $corner, port clock latency $early to $late ps"
  figure setup_ws_$corner [format %.1f [sta::worst_slack -max -corner $corner]]
  figure hold_ws_$corner [format %.1f [sta::worst_slack -min -corner $corner]]
  figure setup_tns_$corner [format %.1f [total_negative_slack -max -corner $corner]]
  figure hold_tns_$corner [format %.1f [total_negative_slack -min -corner $corner]]

  # List the worst paths for the record
  report_checks -corner $corner -path_delay max -group_path_count 5 -format end
  report_checks -corner $corner -path_delay min -group_path_count 5 -format end
  report_checks -corner $corner -path_delay max -fields {slew cap fanout}
  report_checks -corner $corner -path_delay min
}

# Count signal nets with pins but no routed wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
figure signal_nets $signal_nets
figure unrouted_nets $unrouted

# Count the router's remaining design-rule violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr violations
    }
  }
  close $handle
} else {
  set violations unknown
}
figure drc_violations $violations

# Count placed cells apart from fillers and taps
set cells 0
set macros 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
figure cells $cells
figure macros $macros
figure area_um2 [format %.1f $area]
