# The tap block meets the D table and the rest of bcpr_wiener at a quarter of
# the cycle
set clock_period [get_property [get_clocks clk] period]
set boundary [expr 0.25 * $clock_period]

# Taps and estimates come from registers of the other parts, on the same clock tree
set_input_delay -clock clk -max $boundary [get_ports {taps[*] estimates[*]}]

# Each estimate bit also drives the seven other blocks of its lane, so its edge is slow
set_input_transition 400 [get_ports {estimates[*]}]

# The estimates are read by the normalization of the rest of the unit
set_output_delay -clock clk -max [expr $clock_period - $boundary] [get_ports {vhat[*]}]

# About eight pins of the normalization and the zero check read each bit
set_load 8 [get_ports {vhat[*]}]
