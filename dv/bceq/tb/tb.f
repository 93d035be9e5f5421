+incdir+rtl/shared
+incdir+rtl/bceq
dv/bceq/tb/bceq_tb_axis_source.sv
dv/shared/tb/tb_axis_sink.sv
dv/shared/tb/tb_apb_master.sv
dv/bceq/tb/bceq_tb_scoreboard.sv
-f dv/bceq/bind/bind.f
dv/bceq/bind/bceq_top_checker.sv
dv/bceq/tb/tb_top.sv
