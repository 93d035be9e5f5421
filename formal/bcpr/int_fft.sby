# Fixed fft_in to bin latency of the intensity FFT unit at LANES 4. The
# transform is cut to 128 points, which keeps the 2,048-point stage structure
# (a full radix-2^4 group with its W8, W16 and twiddle stages, then a group of
# three stages that spans 8 points, the last two inside the beat), so a block
# is 32 beats and the latency 61 cycles. The bin data takes no part, so only
# the control remains. The last bin leaves exactly 61 cycles after every
# block's last beat, for any gaps in the input, proved by k-induction with
# the block positions of the stages tied along the chain. At 2,048 points the
# same stages give 558 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 66
cover: mode cover
cover: depth 100

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=7 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fft_round.v bcpr_fft_delay.v bcpr_fft_dif_ctrl.v bcpr_twiddle_rom.v bcpr_cmul3.v bcpr_fft_rotate.v bcpr_fft_dif_rotate.v bcpr_fft_dif_twiddle.v bcpr_fft_dif_stage.v bcpr_fft_dif_lanes.v bcpr_fft_fwd.v bcpr_int_fft.v bcpr_int_fft_formal.sv --top bcpr_int_fft_formal
prep -flatten -top bcpr_int_fft_formal
memory_map
opt_clean
setundef -undriven -anyseq
opt -fast
opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
bcpr_defines_small.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/shared/bcpr_fifo_pr.v
../../rtl/shared/bcpr_fft_round.v
../../rtl/shared/bcpr_fft_delay.v
../../rtl/shared/bcpr_fft_dif_ctrl.v
../../rtl/shared/bcpr_twiddle_rom.v
../../rtl/shared/bcpr_cmul3.v
../../rtl/shared/bcpr_fft_rotate.v
../../rtl/shared/bcpr_fft_dif_rotate.v
../../rtl/shared/bcpr_fft_dif_twiddle.v
../../rtl/shared/bcpr_fft_dif_stage.v
../../rtl/shared/bcpr_fft_dif_lanes.v
../../rtl/shared/bcpr_fft_fwd.v
../../rtl/bcpr/bcpr_int_fft.v
bcpr_int_fft_formal.sv
