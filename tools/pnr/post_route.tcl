# Flow hook after detailed route: hold and setup repaired on extracted wires,
# which the flow's own repairs before routing only estimate
repair_routed_timing -hold_margin 5 -extract_args [list -ext_model_file $::env(RCX_RULES)]
