+incdir+rtl
dv/tb/bcpr_tb_axis_source.sv
dv/tb/bcpr_tb_axis_sink.sv
dv/tb/bcpr_tb_apb_master.sv
dv/tb/bcpr_tb_scoreboard.sv
dv/bind/bcpr_top_checker.sv
dv/tb/tb_top.sv
