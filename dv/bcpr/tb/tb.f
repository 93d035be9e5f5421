+incdir+rtl/shared
+incdir+rtl/bcpr
dv/bcpr/tb/bcpr_tb_axis_source.sv
dv/shared/tb/tb_axis_sink.sv
dv/shared/tb/tb_apb_master.sv
dv/bcpr/tb/bcpr_tb_scoreboard.sv
dv/bcpr/bind/bcpr_apb_checker.sv
dv/bcpr/bind/bcpr_fd_mimo_checker.sv
dv/shared/bind/bcpr_fft_checker.sv
dv/shared/bind/bcpr_fft_inv_checker.sv
dv/shared/bind/bcpr_fifo_pr_checker.sv
dv/bcpr/bind/bcpr_out_checker.sv
dv/bcpr/bind/bcpr_out_latency_checker.sv
dv/bcpr/bind/bcpr_pilot_checker.sv
dv/bcpr/bind/bcpr_regs_checker.sv
dv/bcpr/bind/bcpr_regs_timing_checker.sv
dv/bcpr/bind/bcpr_seg_buf_checker.sv
dv/bcpr/bind/bcpr_seg_buf_latency_checker.sv
dv/shared/bind/bcpr_skid_checker.sv
dv/bcpr/bind/bcpr_theta_checker.sv
dv/bcpr/bind/bcpr_wiener_checker.sv
dv/bcpr/bind/bcpr_top_checker.sv
dv/bcpr/tb/tb_top.sv
