`verilator_config
// Coverage exclusions for make coverage BLOCK=bceq. Each names a file and
// carries its reason on the line above.

// Generated twiddle table of the shared FFTs. Every case item is one table
// entry, so which lines a test reaches depends on the FFT size and the data
// and not on the logic. The shared unit testbench tb_twiddle_rom checks all
// 2,048 entries.
coverage_off -file "rtl/shared/bcpr_twiddle_rom.v"
