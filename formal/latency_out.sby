# Output unit latency at LANES 1 with the FIFO cut to 8 beats and 2-bit
# samples: with the sink ready, every z beat is on m_axis at most 7 cycles
# after it arrives (it fails at 6). Bounded to depth 24, three full windows;
# depth 40 did not finish in 8 minutes.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --single-unit -D FORMAL -D SMALL_MAX_WINDOW=8 -D SMALL_SAMPLE_W=2 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_latency_formal.sv --top bcpr_out_latency_formal
prep -top bcpr_out_latency_formal
bmc: memory_map
bmc: opt_clean
bmc: setundef -undriven -anyseq
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq
bmc: opt_clean

[files]
../rtl/bcpr_defines.vh
bcpr_defines_small.vh
../rtl/bcpr_ram_sp.v
../rtl/bcpr_fifo_pr.v
../rtl/bcpr_skid.v
../rtl/bcpr_out.v
bcpr_out_latency_formal.sv
