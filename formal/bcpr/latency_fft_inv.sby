# Block latency of the inverse FFT core at LANES 4 and full size (2,048
# points, 512 beats a block, two transforms), with the data cut away so that
# only the control remains. The last output beat of every block leaves
# exactly 558 cycles after its last input beat, for any gaps in the input
# (prove). When the beats of a block arrive without gaps, as the theta
# control reads them, the block also leaves without gaps and its first output
# beat follows its first input beat by exactly 558 cycles (gapless). Both are
# proved by k-induction, with the beat positions of the units tied along the
# chain and each block's timers tied to the unit that holds its first or last
# beat. A gap inside a block delays the second operands, so the first beat
# then has no fixed latency. The cover reaches a block's last output beat
# from a steady stream of beats, in step 1,071.
[tasks]
prove
gapless
cover

[options]
prove: mode prove
prove: depth 4
gapless: mode prove
gapless: depth 4
cover: mode cover
cover: depth 1075
cover: skip 1064
cover: vcd off

[engines]
smtbmc yices

[script]
prove: read_slang --single-unit -D FORMAL -I . bcpr_defines.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fft_round.v bcpr_fft_delay.v bcpr_twiddle_rom.v bcpr_cmul3.v bcpr_fft_dit_ctrl.v bcpr_fft_dit_lanes.v bcpr_fft_dit_stage.v bcpr_fft_rotate.v bcpr_fft_dit_rotate.v bcpr_fft_inv_twiddle.v bcpr_fft_inv.v bcpr_fft_inv_latency_formal.sv --top bcpr_fft_inv_latency_formal
cover: read_slang --single-unit -D FORMAL -D STEADY_STREAM -I . bcpr_defines.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fft_round.v bcpr_fft_delay.v bcpr_twiddle_rom.v bcpr_cmul3.v bcpr_fft_dit_ctrl.v bcpr_fft_dit_lanes.v bcpr_fft_dit_stage.v bcpr_fft_rotate.v bcpr_fft_dit_rotate.v bcpr_fft_inv_twiddle.v bcpr_fft_inv.v bcpr_fft_inv_latency_formal.sv --top bcpr_fft_inv_latency_formal
gapless: read_slang --single-unit -D FORMAL -D GAPLESS_BLOCKS -I . bcpr_defines.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fft_round.v bcpr_fft_delay.v bcpr_twiddle_rom.v bcpr_cmul3.v bcpr_fft_dit_ctrl.v bcpr_fft_dit_lanes.v bcpr_fft_dit_stage.v bcpr_fft_rotate.v bcpr_fft_dit_rotate.v bcpr_fft_inv_twiddle.v bcpr_fft_inv.v bcpr_fft_inv_latency_formal.sv --top bcpr_fft_inv_latency_formal
prep -flatten -top bcpr_fft_inv_latency_formal
memory_map
opt_clean
setundef -undriven -anyseq
opt -fast
opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/shared/bcpr_fifo_pr.v
../../rtl/shared/bcpr_fft_round.v
../../rtl/shared/bcpr_fft_delay.v
../../rtl/shared/bcpr_twiddle_rom.v
../../rtl/shared/bcpr_cmul3.v
../../rtl/shared/bcpr_fft_dit_ctrl.v
../../rtl/shared/bcpr_fft_dit_lanes.v
../../rtl/shared/bcpr_fft_dit_stage.v
../../rtl/shared/bcpr_fft_rotate.v
../../rtl/shared/bcpr_fft_dit_rotate.v
../../rtl/shared/bcpr_fft_inv_twiddle.v
../../rtl/shared/bcpr_fft_inv.v
bcpr_fft_inv_latency_formal.sv
