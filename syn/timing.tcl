suppress_msg 1212
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SYN_SDC)

# Resets are unbuffered before placement, so recovery and removal wait for the layout.
set sta_recovery_removal_checks_enabled 0

# LEAF CELLS BY UNIT
set unit_cells [dict create]
set unit_registers [dict create]
set unit_macros [dict create]
set leaf_count 0
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  incr leaf_count
  set name [get_full_name $cell]
  set slash [string first / $name]
  if {$slash < 0} {
    continue
  }
  set unit [string range $name 0 [expr {$slash - 1}]]
  dict lappend unit_cells $unit $cell
  if {[string match fakeram* [get_property $cell ref_name]]} {
    dict incr unit_macros $unit
  }
}
foreach register [all_registers] {
  set name [get_full_name $register]
  set slash [string first / $name]
  if {$slash >= 0} {
    dict incr unit_registers [string range $name 0 [expr {$slash - 1}]]
  }
}
puts "== worst setup path"
report_checks -path_delay max -group_path_count 1 -fields {slew cap fanout} -digits 1
puts "== worst register to register path"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -fields {slew cap fanout} -digits 1
puts "== worst hold path, before clock tree and hold repair"
report_checks -path_delay min -group_path_count 1 -digits 1
puts "== totals"
report_wns -digits 1
report_tns -digits 1
puts "cells $leaf_count"
puts "registers [llength [all_registers]]"
puts "macros [llength [get_cells -quiet -hierarchical -filter {ref_name =~ fakeram*} *]]"

# Each top-level instance of a hierarchical netlist gets a path group of its own, so that
# every unit reports its worst endpoint.
if {[dict size $unit_cells] > 0} {
  dict for {unit cells} $unit_cells {
    group_path -name $unit -to $cells
  }
  puts "== units"
  dict for {unit cells} $unit_cells {
    set module [get_property [get_cells $unit] ref_name]
    set registers [expr {[dict exists $unit_registers $unit] ? [dict get $unit_registers $unit] : 0}]
    set macros [expr {[dict exists $unit_macros $unit] ? [dict get $unit_macros $unit] : 0}]
    puts "unit $unit $module cells [llength $cells] registers $registers macros $macros"
  }
  puts "== worst endpoint per unit"
  report_checks -path_delay max -group_path_count 1 -format end -digits 1
  puts "== worst path per unit"
  report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1
  puts "== ten worst endpoints"
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint \
    -sort_by_slack -format summary -digits 1
}

set extra [file join [file dirname [info script]] timing_$::env(DESIGN_NAME).tcl]
if {[file exists $extra]} {
  source $extra
}
