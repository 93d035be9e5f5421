dv/bceq/bind/bceq_fft_checker.sv
dv/bceq/bind/bceq_cd_checker.sv
dv/bceq/bind/bceq_ifft_checker.sv
dv/bceq/bind/bceq_mimo_checker.sv
dv/bceq/bind/bceq_adapt_checker.sv
dv/bceq/bind/bceq_in_checker.sv
dv/bceq/bind/bceq_out_checker.sv
dv/bceq/bind/bceq_regs_checker.sv
dv/bceq/bind/bceq_regs_timing_checker.sv
