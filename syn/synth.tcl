suppress_msg 1212
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
set netlists [lsort [glob -directory $::env(SYNTH_NETLISTS) am_*.v]]

# Resets are unbuffered before placement, so recovery and removal wait for the layout.
set sta_recovery_removal_checks_enabled 0

proc path_line {kind path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts "$kind [format %.1f [get_property $path_end slack]] $start $end"
}

# Unit of a leaf pin or port (u_fecd0/u_syn/Y is in u_fecd0, u_sync/Q and clk in am_top)
proc pin_unit {name} {
  if {[regexp {^([^/]+)/[^/]+/} $name -> unit]} {
    return $unit
  }
  return am_top
}

# UNIT INPUT TO OUTPUT PATHS
# Linking drops the netlists read so far, so each unit is read again for its own link.
foreach netlist $netlists {
  set module [file rootname [file tail $netlist]]
  if {$module eq "am_top"} {
    continue
  }
  read_verilog $netlist
  link_design $module
  read_sdc $::env(SYN_SDC)
  puts "== input to output $module"
  foreach path_end [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
                      -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    path_line through $path_end
  }
}

# WHOLE BLOCK
puts "== link"
foreach netlist $netlists {
  read_verilog $netlist
}
link_design am_top
read_sdc $::env(SYN_SDC)

set units [get_cells -filter "is_hierarchical == 1" *]
set top_cells [get_cells -filter "is_hierarchical == 0" *]
set macros [get_cells -quiet -hierarchical -filter {ref_name =~ fakeram*} *]

# Registers and macros (which OpenSTA counts as registers) by unit, with am_top's own under am_top
set sequential [dict create am_top {}]
foreach cell [all_registers] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? "am_top" : [string range $name 0 [expr {$slash - 1}]]}]
  dict lappend sequential $unit $cell
}

# Paths that start and end in one unit go to that unit's group, the block's ports have
# a group of their own, and the default group keeps the paths that cross a unit boundary.
foreach unit [dict keys $sequential] {
  set cells [dict get $sequential $unit]
  if {[llength $cells] == 0} {
    continue
  }
  group_path -name $unit -from $cells -to $cells
}
group_path -name block_ports -from [all_inputs -no_clocks]
group_path -name block_ports -to [all_outputs]

puts "== combinational loops"
check_setup -loops -verbose

puts "== totals"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "cells [expr {[llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]}]"
puts "registers [expr {[llength [all_registers]] - [llength $macros]}]"
puts "macros [llength $macros]"

puts "== units"
puts "unit am_top am_top cells [llength $top_cells] registers [llength [dict get $sequential am_top]] macros 0"
foreach cell $units {
  set unit [get_full_name $cell]
  set module [get_property $cell ref_name]
  set cells [get_cells $unit/*]
  set unit_registers 0
  set unit_macros 0
  foreach cell [dict get $sequential $unit] {
    if {[string match fakeram* [get_property $cell ref_name]]} {
      incr unit_macros
    } else {
      incr unit_registers
    }
  }
  puts "unit $unit $module cells [llength $cells] registers $unit_registers macros $unit_macros"
}

# A path of a unit's group that runs outside the unit is reported as leaving it, and the
# summary fails on it.
puts "== worst path inside each unit"
foreach unit [dict keys $sequential] {
  set path_ends {}
  if {[llength [dict get $sequential $unit]] > 0} {
    set path_ends [find_timing_paths -path_group $unit -group_path_count 1]
  }
  if {[llength $path_ends] == 0} {
    puts "inside $unit none"
    continue
  }
  set path_end [lindex $path_ends 0]
  set kind inside
  set start [get_full_name [get_property $path_end startpoint]]
  foreach pin [[$path_end path] pins] {
    set name [get_full_name $pin]
    if {[pin_unit $name] ne $unit} {
      set kind leaves
    }
    if {$name eq $start} {
      break
    }
  }
  path_line "$kind $unit" $path_end
}

# The worst path from outside into each unit, and the ten worst endpoints of all
puts "== worst paths across unit boundaries"
foreach unit [dict keys $sequential] {
  if {[llength [dict get $sequential $unit]] == 0} {
    continue
  }
  foreach path_end [find_timing_paths -path_group clk -to [dict get $sequential $unit] -group_path_count 1] {
    path_line "into $unit" $path_end
  }
}
foreach path_end [find_timing_paths -path_group clk -group_path_count 10 -endpoint_path_count 1 \
                    -unique_paths_to_endpoint -sort_by_slack] {
  path_line crossing $path_end
}

puts "== worst paths at the block ports"
foreach path_end [find_timing_paths -path_group block_ports -group_path_count 5 -endpoint_path_count 1 \
                    -sort_by_slack] {
  path_line port $path_end
}

puts "== worst crossing path"
report_checks -path_delay max -path_group clk -fields {fanout} -digits 1
puts "== worst hold slack, before clock tree and hold repair"
report_worst_slack -min -digits 1
