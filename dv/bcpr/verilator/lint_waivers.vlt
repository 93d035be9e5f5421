`verilator_config
// Lint waivers for rtl/bcpr.f. Each waiver names the file and the signal and
// carries its reason on the line above.

// PPROT is a port of the APB4 slave that the specification ignores
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcpr/bcpr_top.v" -match "*'s_apb_pprot'*"

// the descriptor travels whole with the window; bcpr_out reads START and BANK only
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcpr/bcpr_out.v" -match "*'z_desc'*"

// only the lane bits of START select the realignment, and none at LANES 1
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcpr/bcpr_out.v" -match "*'desc_start'*"

// the descriptor travels whole with the intensities; the capture reads ABORTED only
lint_off -rule UNUSEDSIGNAL -file "*rtl/bcpr/bcpr_capture.v" -match "*'int_desc'*"
