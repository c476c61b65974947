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

# Stack each column from the bottom, centred in the core's height
set x [expr {$core_lx + $edge_channel}]
set index 0
foreach {side names} $columns {
  set orientation [expr {$side eq "left" ? "R0" : "MY"}]
  set y [expr {$core_ly + ($core_uy - $core_ly - [lindex $heights $index]) / 2.0}]
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation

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
