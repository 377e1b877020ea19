suppress_message STA 1111
suppress_message STA 1140
suppress_message STA 1212

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(PNR_RESULTS)/6_final.odb
read_sdc $::env(PNR_RESULTS)/6_final.sdc
set_propagated_clock [all_clocks]

# One extraction from the routed wires serves both corners
read_spef $::env(PNR_RESULTS)/6_final.spef

# CELLS AND AREA
# Fill, decap and tap cells have no signal pins and are left out of the cell count and the
# utilization.
proc has_signal_pins {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {SIGNAL CLOCK}} {
      return 1
    }
  }
  return 0
}

set block [ord::get_db_block]
set micron [expr {double([$block getDbUnitsPerMicron])}]
set cells 0
set macros 0
set used_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] / $micron * [$master getHeight] / $micron}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[has_signal_pins $master]} {
    incr cells
  } else {
    continue
  }
  set used_area [expr {$used_area + $area}]
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] / $micron * [$core dy] / $micron}]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

puts "figure cells $cells"
puts "figure macros $macros"
puts [format "figure core_area_um2 %.1f" $core_area]
puts [format "figure utilization_pct %.1f" [expr {100.0 * $used_area / $core_area}]]
puts "figure unrouted_nets $unrouted"

# TIMING PER CORNER
# Slack is in seconds here, and the figures are printed in picoseconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {1e12 * [sta::worst_slack_scene $scene $min_max]}]
    set total [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene $min_max]}]
    puts [format "figure %s_%s_slack_ps %.1f" $corner $check $worst]
    puts [format "figure %s_%s_tns_ps %.1f" $corner $check $total]
  }
}

foreach corner $::env(CORNERS) {
  puts "== $corner worst setup path"
  report_checks -path_delay max -scenes $corner -fields {slew cap fanout} -digits 1
  puts "== $corner worst hold path"
  report_checks -path_delay min -scenes $corner -fields {slew cap fanout} -digits 1
}
