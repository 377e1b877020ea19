# 450 MHz
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Margin for jitter and for the skew that the ideal clock before CTS does not show
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# Unit inputs come from a flop in a neighbouring unit, so the launch side takes its
# clock-to-output and a wire across the block.
set_input_delay -clock clk -max [expr {0.3 * $clk_period}] $data_inputs

# Shortest launch is a fast-corner flop clock-to-output with no wire
set_input_delay -clock clk -min 40 $data_inputs

# The capturing unit needs its setup time and the same wire
set_output_delay -clock clk -max [expr {0.3 * $clk_period}] [all_outputs]

# The capturing flop holds for less than a clock-to-output, so it asks for nothing back
set_output_delay -clock clk -min 0 [all_outputs]

# A small buffer drives every input and each output sees about two flop inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
