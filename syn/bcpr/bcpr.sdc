# Block clock, 444.4 MHz; the PDK's Liberty files time in picoseconds
set clock_period 2250
create_clock -name clk -period $clock_period [get_ports clk]

# The ports are timed against a virtual clock of the same period, which the
# router gives the arrival of this block's own tree, because the neighbours
# that drive and read the ports sit on a tree like it. Against the ideal
# edge every input would miss hold by the whole insertion delay.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# PORT BUDGETS
# The block sits beside other DSP logic, so every port gets 40 percent of the
# cycle outside and at least 20 ps of hold margin.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk_io -max [expr 0.4 * $clock_period] $data_inputs
set_input_delay -clock clk_io -min 20 $data_inputs
set_output_delay -clock clk_io -max [expr 0.4 * $clock_period] [all_outputs]
set_output_delay -clock clk_io -min 20 [all_outputs]

# Reset is synchronous and needs a deep tree to reach every control
# register, so the neighbours get only 20 percent of the cycle for it.
set_input_delay -clock clk_io -max [expr 0.2 * $clock_period] [get_ports rst_n]
set_input_delay -clock clk_io -min 20 [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
