+incdir+rtl/shared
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
