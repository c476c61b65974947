# Synthesis of one Yuma-LDPC block with gatesyn

# Take the settings from the environment, as tools/synth.mk sets them
foreach name {SYN_TOP SYN_PARAMS SYN_FILELIST SYN_SDC SYN_LIBS SYN_LEFS SYN_DONT_USE SYN_THREADS SYN_OUT} {
  if {![info exists ::env($name)]} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
  set $name $::env($name)
}
file mkdir $SYN_OUT

# Read the file list, one path a line
set sources {}
set list_file [open $SYN_FILELIST r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

puts "synth: $SYN_TOP with $SYN_PARAMS, [llength $sources] sources"
set_thread_count $SYN_THREADS

# Load the slow corner and the macros' views
foreach lib $SYN_LIBS {
  read_liberty $lib
}
read_lef $SYN_LEFS
set_dont_use $SYN_DONT_USE

# Keep arrays in flops as the design writes them. The APP array and the
# in-flight layer state are flops by design and exceed the 4,096-bit limit of
# the stock flow, while every RAM goes through the wrappers to macros.
set_memory_limit 4194304

# Keep each register's polarity so that the equivalence check can pair them
set_design_rules -same_polarity
set_reset_inputs i_rst_n

# Keep the named modules as blocks of their own, with the ports of the text
# and no logic moved across them, so that they can be checked apart
if {[info exists ::env(SYN_KEEP)] && $::env(SYN_KEEP) ne ""} {
  puts "synth: keeping $::env(SYN_KEEP) apart"
  set_keep_hierarchy -ports {*}$::env(SYN_KEEP)
}

set rtl_options [list -top $SYN_TOP]
foreach param $SYN_PARAMS {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}$sources
link_design $SYN_TOP
read_sdc $SYN_SDC

puts "synth: building"
synthesize -stages $SYN_OUT/stages
write_netlist $SYN_OUT/$SYN_TOP.v

puts "synth: writing reports"
report_cell_usage > $SYN_OUT/cells.rpt
report_design_area > $SYN_OUT/area.rpt
report_memories > $SYN_OUT/memories.rpt
report_estimate -path_count 4 > $SYN_OUT/estimate.rpt
report_checks -path_delay max -group_path_count 10 -format full > $SYN_OUT/setup.rpt
report_checks -path_delay max -group_path_count 200 -format end > $SYN_OUT/setup_ends.rpt
report_worst_slack -max > $SYN_OUT/wns.rpt
report_tns -max > $SYN_OUT/tns.rpt
report_check_types -max_slew -max_capacitance -violators > $SYN_OUT/drv.rpt

# Write the reference for the equivalence check from the same sources
puts "synth: writing the reference"
write_reference -findings $SYN_OUT/ref.findings $SYN_OUT/ref.v
puts "synth: done"
