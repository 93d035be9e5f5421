# The D table and the tap blocks are synthesized apart and meet the rest of
# the unit at a quarter of the cycle
set clock_period [get_property [get_clocks clk] period]
set boundary [expr 0.25 * $clock_period]
set mac_estimates [get_pins {g_lane*.g_comp*.u_mac/estimates[*]}]
set table_controls [get_pins {g_table_flop.u_dtable/rd_en g_table_flop.u_dtable/rd_bank g_table_flop.u_dtable/rd_rows[*] g_table_flop.u_dtable/rd_phase[*]}]

# Each estimate bit drives the lane's eight blocks, each input holding at most 16 loads
set_load [expr 8 * 13] [get_nets -of_objects $mac_estimates]

# The blocks take the estimates from the boundary time on
set_max_delay $boundary -to $mac_estimates

# Each read control drives one table input of at most 16 loads
set_load 13 [get_nets -of_objects $table_controls]

# The table takes its read controls from the boundary time on
set_max_delay $boundary -to $table_controls

# The blocks deliver their estimates by the boundary time, and their own runs take the clock uncertainty
set_max_delay [expr $clock_period - $boundary] -from [get_pins {g_lane*.g_comp*.u_mac/vhat[*]}]
