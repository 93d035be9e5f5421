# Hold repair after the clock tree, with a larger buffer budget than the
# flow's own pass. Every port of a unit has a hold check against the
# neighbours' tree, and the macros need 50 ps, so the default budget of
# hold buffers runs out on the small units.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
