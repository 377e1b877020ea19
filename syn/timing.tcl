suppress_msg 1212
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SYN_SDC)

# Resets are unbuffered before placement, so recovery and removal wait for the layout.
set sta_recovery_removal_checks_enabled 0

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
puts "cells [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]"
puts "registers [llength [all_registers]]"
puts "macros [llength [get_cells -quiet -hierarchical -filter {ref_name =~ fakeram*} *]]"

