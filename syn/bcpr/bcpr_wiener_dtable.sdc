# The D table meets the tap blocks and the rest of bcpr_wiener at a quarter of
# the cycle
set clock_period [get_property [get_clocks clk] period]
set boundary [expr 0.25 * $clock_period]

# The read controls come from registers of the rest of the unit
set_input_delay -clock clk -max $boundary [get_ports {rd_en rd_bank rd_rows[*] rd_phase[*]}]

# Each tap bit is read by one multiply-accumulate block
set_output_delay -clock clk -max [expr $clock_period - $boundary] [get_ports {rd_taps[*]}]

# A block input holds at most 16 loads behind it
set_load 13 [get_ports {rd_taps[*]}]
