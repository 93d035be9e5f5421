+incdir+rtl/shared
+incdir+rtl/bcpr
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
rtl/bcpr/bcpr_capture.v
rtl/bcpr/bcpr_fd_csa.v
rtl/bcpr/bcpr_fd_ctable.v
rtl/bcpr/bcpr_fd_mac.v
rtl/bcpr/bcpr_fd_mimo.v
rtl/bcpr/bcpr_fd_pair.v
rtl/bcpr/bcpr_fd_repack.v
rtl/bcpr/bcpr_fd_round.v
rtl/bcpr/bcpr_fd_shift.v
rtl/bcpr/bcpr_fd_spec.v
rtl/bcpr/bcpr_fd_unpack.v
rtl/bcpr/bcpr_int_fft.v
rtl/bcpr/bcpr_out.v
rtl/bcpr/bcpr_pilot.v
rtl/bcpr/bcpr_pilot_delay.v
rtl/bcpr/bcpr_pilot_table.v
rtl/bcpr/bcpr_regs.v
rtl/bcpr/bcpr_rsqrt_rom.v
rtl/bcpr/bcpr_seg_buf.v
rtl/bcpr/bcpr_seg_store.v
rtl/bcpr/bcpr_sine_rom.v
rtl/bcpr/bcpr_theta.v
rtl/bcpr/bcpr_theta_ctrl.v
rtl/bcpr/bcpr_theta_fifo.v
rtl/bcpr/bcpr_theta_rot.v
rtl/bcpr/bcpr_theta_sincos.v
rtl/bcpr/bcpr_wiener.v
rtl/bcpr/bcpr_wiener_add.v
rtl/bcpr/bcpr_wiener_csa.v
rtl/bcpr/bcpr_wiener_dtable.v
rtl/bcpr/bcpr_wiener_dtable_ram.v
rtl/bcpr/bcpr_wiener_mac.v
rtl/bcpr/bcpr_wiener_norm.v
rtl/bcpr/bcpr_wiener_rotate.v
rtl/bcpr/bcpr_window_check.v
rtl/bcpr/bcpr_top.v
