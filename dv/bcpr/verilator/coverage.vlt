`verilator_config
// Coverage exclusions for make coverage. Each names a file and carries its
// reason on the line above.

// Generated constant tables: every case item is one table entry, so which
// lines a test reaches depends on the data and not on the logic. Their
// contents are checked bit for bit through the units that read them.
coverage_off -file "rtl/shared/bcpr_twiddle_rom.v"
coverage_off -file "rtl/bcpr/bcpr_sine_rom.v"
coverage_off -file "rtl/bcpr/bcpr_rsqrt_rom.v"
