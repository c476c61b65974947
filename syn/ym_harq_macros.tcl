# Macro columns of ym_harq

# The register files have all their pins on M4 along one long side. Where two
# such sides face each other, or face the back of another macro, across a
# channel of a few microns, the router cannot clear the spacing faults at the
# pins. The macros therefore stand in three pairs of columns, back to back, so
# that every side with pins looks into a wide channel of standard cells.

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

# List the macros of one array in name order
proc harq_macros {pattern} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] && [string match $pattern [$inst getName]]} {
      lappend found [$inst getName]
    }
  }
  return [lsort $found]
}

set read_buffer [harq_macros {u_rd.u_rdb.*}]
set stored_map [harq_macros {u_stored_map.*}]
set new_map [harq_macros {u_new_map.*}]
set write_buffer [harq_macros {u_wr.u_wb.*}]

# Columns from left to right, with the side that holds the pins
set columns [list \
  left [lrange $read_buffer 0 4] \
  right [concat [lrange $read_buffer 5 end] [lrange $stored_map 0 1]] \
  left [concat [lrange $stored_map 2 end] [lrange $new_map 0 1]] \
  right [lrange $new_map 2 end] \
  left [lrange $write_buffer 0 3] \
  right [lrange $write_buffer 4 end]]

set placed {}
foreach {side names} $columns {
  lappend placed {*}$names
}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [lsearch -exact $placed [$inst getName]] < 0} {
    error "ym_harq_macros.tcl: macro [$inst getName] has no column"
  }
}

# Measure the columns and share the free width among the channels. A channel
# between two sides with pins gets twice the width of one at the core's edge.
set widths {}
set heights {}
foreach {side names} $columns {
  set width 0.0
  set height 0.0
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [expr {max($width, [ord::dbu_to_microns [$master getWidth]])}]
    set height [expr {$height + [ord::dbu_to_microns [$master getHeight]]}]
  }
  lappend widths $width
  lappend heights $height
}
set free [expr {$core_ux - $core_lx - [tcl::mathop::+ {*}$widths]}]
set pairs [expr {[llength $widths] / 2}]
set edge_channel [expr {$free / (2.0 * $pairs)}]
set inner_channel [expr {2.0 * $edge_channel}]

if {[tcl::mathfunc::max {*}$heights] > $core_uy - $core_ly} {
  error "ym_harq_macros.tcl: a macro column is taller than the core"
}

# Pin side of every column at a tested offset from the tracks
# The pins of the 128-word register files are 24 nm wide and end 24 nm from the
# macro's M4 supply rails. At most offsets from the M3 and M5 tracks the router
# drops vias onto the pins and leaves over a thousand spacing faults against
# the rails. Each column therefore moves right to the next x at which its pin
# side lies where a column of its orientation was seen to route cleanly: for
# pins on the left 10 nm past an M3 track and 7 nm past an M5 track, for pins
# on the right 26 and 23 nm past them.
set tech [ord::get_db_tech]
lassign [[$block findTrackGrid [$tech findLayer M3]] getGridPatternX 0] m3_origin m3_count m3_step
lassign [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0] m5_origin m5_count m5_step
set pin_phase [dict create left {0.010 0.007} right {0.026 0.023}]

proc harq_pin_side {x width side} {
  return [expr {$side eq "left" ? $x : $x + $width}]
}

proc harq_on_phase {edge side} {
  lassign [dict get $::pin_phase $side] m3_phase m5_phase
  return [expr {($edge - $::m3_origin) % $::m3_step == [ord::microns_to_dbu $m3_phase]
                && ($edge - $::m5_origin) % $::m5_step == [ord::microns_to_dbu $m5_phase]}]
}

proc harq_column_x {x width side} {
  for {set shift 0} {$shift < $::m3_step * $::m5_step} {incr shift} {
    if {[harq_on_phase [harq_pin_side [expr {$x + $shift}] $width $side] $side]} {
      return [expr {$x + $shift}]
    }
  }
  error "ym_harq_macros.tcl: no x puts the pins of a $side column at their offset"
}

# Stack each column from the bottom, centred in the core's height
set x [expr {$core_lx + $edge_channel}]
set index 0
foreach {side names} $columns {
  set orientation [expr {$side eq "left" ? "R0" : "MY"}]
  set width_dbu [ord::microns_to_dbu [lindex $widths $index]]
  set x [ord::dbu_to_microns [harq_column_x [ord::microns_to_dbu $x] $width_dbu $side]]
  set y [expr {$core_ly + ($core_uy - $core_ly - [lindex $heights $index]) / 2.0}]
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation

    # Check that the placement kept the offset
    set box [[$block findInst $name] getBBox]
    if {![harq_on_phase [harq_pin_side [$box xMin] [$box getDX] $side] $side]} {
      error "ym_harq_macros.tcl: the pins of $name are off their offset"
    }

    # Start the next macro just above this one, because the placement snaps to
    # the pin tracks and may round down
    set top [[[$block findInst $name] getBBox] yMax]
    set y [expr {[ord::dbu_to_microns $top] + 0.05}]
  }
  set x [expr {$x + [lindex $widths $index]}]
  if {$side eq "right"} {
    set x [expr {$x + $inner_channel}]
  }
  incr index
}
