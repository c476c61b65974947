# Port-to-port paths of ym_top with gatesyn

# Take the report file, the file lists, the parameters and the port prefixes
if {[llength $argv] != 4} {
  puts stderr "usage: gatesyn port_paths.tcl REPORT FILELISTS PARAMETERS PREFIXES"
  exit 1
}
lassign $argv report_path file_lists parameters prefixes

# Read the file lists, one path a line
set sources {}
foreach file_list $file_lists {
  set handle [open $file_list r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend sources $line
  }
  close $handle
}

set rtl_options [list -top ym_top -ignore_assertions]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources
link_design ym_top

# Name every input bit of the checked ports by its port
set inputs [dict create]
set outputs {}
set groups {}
foreach prefix $prefixes {
  set input_bits [get_ports -quiet -filter "direction == input" i_${prefix}_*]
  set output_bits [get_ports -quiet -filter "direction == output" o_${prefix}_*]
  lappend groups "group $prefix [llength $output_bits] [llength $input_bits]"
  foreach bit $input_bits {
    set name [get_full_name $bit]
    dict set inputs $name [regsub {\[[0-9]+\]$} $name ""]
  }
  lappend outputs {*}$output_bits
}

# Trace each output bit back to its registers and ports. The trace follows the
# source text, so it can only find more paths than the netlist holds.
set starts [dict create]
set paths [dict create]
foreach bit $outputs {
  set port [regsub {\[[0-9]+\]$} [get_full_name $bit] ""]
  dict lappend paths $port
  dict incr starts $port 0
  foreach start [get_fanin -to $bit -startpoints_only] {
    dict incr starts $port
    set name [get_full_name $start]
    if {[dict exists $inputs $name]} {
      dict lappend paths $port [dict get $inputs $name]
    }
  }
}

# Write one line per output port and close with the count
set handle [open $report_path w]
foreach line $groups {
  puts $handle $line
}
dict for {port reached} $paths {
  puts $handle [join [list output $port [dict get $starts $port] {*}[lsort -unique $reached]]]
}
puts $handle "end [dict size $paths]"
close $handle
