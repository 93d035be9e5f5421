# Segment buffer latency at LANES 4 with the FFT length cut to 32 (8 beats a
# segment): every last fft_in beat comes exactly 2 cycles after a segment's
# last input beat or its last padding beat, a cut segment's last fft_in beat
# within 9 cycles of the cut, admit 1 cycle after a start beat is taken or
# the held start beat leaves the hold in the first cycle after its padding
# with a slot and a credit free, and the first fft_in beat 1 cycle after
# admit. Bounded to depth 40, five segments; the cover reaches a held start
# beat that waits for a slot or a credit at step 29.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_window_check.v bcpr_seg_store.v bcpr_seg_buf.v bcpr_seg_buf_latency_formal.sv --top bcpr_seg_buf_latency_formal
prep -top bcpr_seg_buf_latency_formal

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
bcpr_defines_small.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/bcpr/bcpr_window_check.v
../../rtl/bcpr/bcpr_seg_store.v
../../rtl/bcpr/bcpr_seg_buf.v
bcpr_seg_buf_latency_formal.sv
