`verilator_config
// Lint waivers for rtl/bcpr.f. Each waiver names the file and line and
// carries its reason on the line above.
