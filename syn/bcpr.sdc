# Block clock, 444.4 MHz; the PDK's Liberty files time in picoseconds
set clock_period 2250
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT BUDGETS
# The block sits beside other DSP logic, so every port gets 40 percent of the
# cycle outside and at least 20 ps of hold margin.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr 0.4 * $clock_period] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr 0.4 * $clock_period] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# Reset is synchronous but fans out unbuffered before placement, so it gets
# only 20 percent of the cycle until the tree is built.
set_input_delay -clock clk -max [expr 0.2 * $clock_period] [get_ports rst_n]
set_input_delay -clock clk -min 20 [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
