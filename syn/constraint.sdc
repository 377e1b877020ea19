# 450 MHz
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Margin for jitter and for the skew that the ideal clock before CTS does not show
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# RAM macro clock pins
# Hold at a macro input is checked with 40 ps more uncertainty than at a flop. The macros ask
# for 50 ps of hold, and after routing their clock pins have arrived about 10 ps after the flops
# that drive them, which left hold at the fast corner short even where the repair after the
# clock tree had met its margin. OpenSTA takes the uncertainty of a check from the clock pin
# only, and a pin value replaces that of the clock, so the setup figure is given again.
set macros [get_cells -quiet -hierarchical -filter "is_memory == 1"]
if {[llength $macros] > 0} {
  set macro_clock_pins [get_pins -of_objects $macros -filter "is_clock == 1"]
  set_clock_uncertainty -setup 50 $macro_clock_pins
  set_clock_uncertainty -hold 50 $macro_clock_pins
}

set data_inputs [all_inputs -no_clocks]

# Port delays are taken from the clock at one flop of this unit (the reference pin). A
# neighbouring unit's flops sit on the same balanced tree, so after the clock tree is built
# the launch and capture at the ports see its insertion delay as well. Without the reference,
# every input and the reset fail hold and removal by that delay. Before the clock tree the
# reference adds nothing.
set reference_flops [get_cells -quiet [all_registers -edge_triggered] -filter "ref_name =~ DFF*"]
set port_reference {}
if {[llength $reference_flops] > 0} {
  set port_reference [list -reference_pin [get_pins [get_full_name [lindex $reference_flops 0]]/CLK]]
}

# Unit inputs come from a flop in a neighbouring unit, so the launch side takes its
# clock-to-output and a wire across the block. The reset input is one of them, driven by
# the synchronizer flop of am_top.
set_input_delay -clock clk {*}$port_reference -max [expr {0.3 * $clk_period}] $data_inputs

# Shortest launch is a fast-corner flop clock-to-output with no wire
set_input_delay -clock clk {*}$port_reference -min 40 $data_inputs

# The capturing unit needs its setup time and the same wire
set_output_delay -clock clk {*}$port_reference -max [expr {0.3 * $clk_period}] [all_outputs]

# The capturing flop holds for less than a clock-to-output, so it asks for nothing back
set_output_delay -clock clk {*}$port_reference -min 0 [all_outputs]

# A small buffer drives every input and each output sees about two flop inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
