# CLOCK
# ASAP7 libraries are in picoseconds.
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk_i]

# PORT DELAYS
# The SoC side of every port is taken to use 20% of the period. The minimum
# delays are what the surrounding flops and wires give at the fast corner.
set in_max [expr {0.2 * $clk_period}]
set in_min 50
set out_max [expr {0.2 * $clk_period}]
set out_min 0

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk -max $in_max $inputs
set_input_delay -clock clk -min $in_min $inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# RESET
# rst_ni reaches every asynchronous reset pin without buffers until the reset
# tree is built, and its release is synchronized to clk_i outside the block, so
# recovery and removal are closed at the SoC level.
set_false_path -from [get_ports rst_ni]
