# Segment buffer latency at LANES 4 with the FFT length cut to 32 (8 beats a
# segment): the last beat of a complete segment is on fft_in 1 cycle after
# its last input beat, and a cut segment's padding ends within 8 cycles.
# Bounded to depth 40, five segments.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_window_check.v bcpr_seg_store.v bcpr_seg_buf.v bcpr_seg_buf_latency_formal.sv --top bcpr_seg_buf_latency_formal
prep -top bcpr_seg_buf_latency_formal

[files]
../rtl/bcpr_defines.vh
bcpr_defines_small.vh
../rtl/bcpr_ram_sp.v
../rtl/bcpr_window_check.v
../rtl/bcpr_seg_store.v
../rtl/bcpr_seg_buf.v
bcpr_seg_buf_latency_formal.sv
