+incdir+rtl/shared
+incdir+rtl/bceq
rtl/shared/bcpr_cmul3.v
rtl/shared/bcpr_fft_delay.v
rtl/shared/bcpr_fft_dif_ctrl.v
rtl/shared/bcpr_fft_dif_lanes.v
rtl/shared/bcpr_fft_dif_rotate.v
rtl/shared/bcpr_fft_dif_stage.v
rtl/shared/bcpr_fft_dif_twiddle.v
rtl/shared/bcpr_fft_dit_ctrl.v
rtl/shared/bcpr_fft_dit_lanes.v
rtl/shared/bcpr_fft_dit_rotate.v
rtl/shared/bcpr_fft_dit_stage.v
rtl/shared/bcpr_fft_fwd.v
rtl/shared/bcpr_fft_inv.v
rtl/shared/bcpr_fft_inv_twiddle.v
rtl/shared/bcpr_fft_rotate.v
rtl/shared/bcpr_fft_round.v
rtl/shared/bcpr_fifo_pr.v
rtl/shared/bcpr_ram_sp.v
rtl/shared/bcpr_skid.v
rtl/shared/bcpr_twiddle_rom.v
rtl/bceq/bceq_in.v
rtl/bceq/bceq_fft.v
rtl/bceq/bceq_cd.v
rtl/bceq/bceq_cd_table.v
rtl/bceq/bceq_ifft.v
rtl/bceq/bceq_mimo.v
rtl/bceq/bceq_mimo_csa.v
rtl/bceq/bceq_mimo_round.v
rtl/bceq/bceq_mimo_fir.v
rtl/bceq/bceq_adapt.v
rtl/bceq/bceq_adapt_error.v
rtl/bceq/bceq_adapt_tap.v
rtl/bceq/bceq_adapt_power.v
rtl/bceq/bceq_out.v
rtl/bceq/bceq_regs.v
rtl/bceq/bceq_top.v
