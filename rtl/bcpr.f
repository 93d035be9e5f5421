+incdir+rtl
rtl/bcpr_capture.v
rtl/bcpr_cmul3.v
rtl/bcpr_fd_csa.v
rtl/bcpr_fd_ctable.v
rtl/bcpr_fd_mac.v
rtl/bcpr_fd_mimo.v
rtl/bcpr_fd_pair.v
rtl/bcpr_fd_repack.v
rtl/bcpr_fd_round.v
rtl/bcpr_fd_shift.v
rtl/bcpr_fd_spec.v
rtl/bcpr_fd_unpack.v
rtl/bcpr_fft_beat_stage.v
rtl/bcpr_fft_delay.v
rtl/bcpr_fft_dif_ctrl.v
rtl/bcpr_fft_dif_stage.v
rtl/bcpr_fft_dif_twiddle.v
rtl/bcpr_fft_dif_w8.v
rtl/bcpr_fft_dit_ctrl.v
rtl/bcpr_fft_dit_lanes.v
rtl/bcpr_fft_dit_stage.v
rtl/bcpr_fft_dit_w8.v
rtl/bcpr_fft_fwd.v
rtl/bcpr_fft_inv.v
rtl/bcpr_fft_inv_twiddle.v
rtl/bcpr_fft_round.v
rtl/bcpr_fifo_pr.v
rtl/bcpr_int_fft.v
rtl/bcpr_out.v
rtl/bcpr_pilot.v
rtl/bcpr_pilot_delay.v
rtl/bcpr_pilot_table.v
rtl/bcpr_ram_sp.v
rtl/bcpr_regs.v
rtl/bcpr_rsqrt_rom.v
rtl/bcpr_seg_buf.v
rtl/bcpr_seg_store.v
rtl/bcpr_sine_rom.v
rtl/bcpr_skid.v
rtl/bcpr_theta.v
rtl/bcpr_theta_ctrl.v
rtl/bcpr_theta_fifo.v
rtl/bcpr_theta_rot.v
rtl/bcpr_theta_sincos.v
rtl/bcpr_twiddle_rom.v
rtl/bcpr_wiener.v
rtl/bcpr_wiener_add.v
rtl/bcpr_wiener_csa.v
rtl/bcpr_wiener_dtable.v
rtl/bcpr_wiener_dtable_ram.v
rtl/bcpr_wiener_mac.v
rtl/bcpr_wiener_norm.v
rtl/bcpr_wiener_rotate.v
rtl/bcpr_window_check.v
rtl/bcpr_top.v
