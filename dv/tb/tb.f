+incdir+rtl
dv/tb/bcpr_tb_axis_source.sv
dv/tb/bcpr_tb_axis_sink.sv
dv/tb/bcpr_tb_apb_master.sv
dv/tb/bcpr_tb_scoreboard.sv
dv/bind/bcpr_apb_checker.sv
dv/bind/bcpr_fd_mimo_checker.sv
dv/bind/bcpr_fft_checker.sv
dv/bind/bcpr_fft_inv_checker.sv
dv/bind/bcpr_fifo_pr_checker.sv
dv/bind/bcpr_out_checker.sv
dv/bind/bcpr_out_latency_checker.sv
dv/bind/bcpr_pilot_checker.sv
dv/bind/bcpr_regs_checker.sv
dv/bind/bcpr_seg_buf_checker.sv
dv/bind/bcpr_seg_buf_latency_checker.sv
dv/bind/bcpr_skid_checker.sv
dv/bind/bcpr_theta_checker.sv
dv/bind/bcpr_wiener_checker.sv
dv/bind/bcpr_top_checker.sv
dv/tb/tb_top.sv
