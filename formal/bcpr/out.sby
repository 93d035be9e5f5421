# Output unit at LANES 1. The credit proof is unbounded at the full output
# FIFO (1,548 beats). The watched-beat and drain checks are bounded to depths
# 18 and 24 with the FIFO cut to 8 beats, and the watched-beat check also
# with 2-bit samples, since the solvers stop converging beyond these.
[tasks]
watch
drain
credit
cover

[options]
watch: mode bmc
watch: depth 18
drain: mode bmc
drain: depth 24
credit: mode prove
credit: depth 12
cover: mode cover
cover: depth 24

[engines]
watch: abc bmc3
drain: abc bmc3
credit: smtbmc yices
cover: smtbmc yices

[script]
watch: read_slang --single-unit -D FORMAL -D CHECK_WATCH -D SMALL_MAX_WINDOW=8 -D SMALL_SAMPLE_W=2 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_formal.sv --top bcpr_out_formal
drain: read_slang --single-unit -D FORMAL -D CHECK_DRAIN -D SMALL_MAX_WINDOW=8 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_formal.sv --top bcpr_out_formal
credit: read_slang --single-unit -D FORMAL -D CHECK_CREDIT -D SMALL_MAX_WINDOW=1548 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_formal.sv --top bcpr_out_formal
cover: read_slang --single-unit -D FORMAL -D SMALL_MAX_WINDOW=8 -D SMALL_SAMPLE_W=2 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_formal.sv --top bcpr_out_formal
prep -top bcpr_out_formal
watch: memory_map
drain: memory_map
watch: opt_clean
drain: opt_clean
watch: setundef -undriven -anyseq
drain: setundef -undriven -anyseq
watch: techmap
drain: techmap
watch: opt -fast
drain: opt -fast
watch: setundef -anyseq
drain: setundef -anyseq
watch: opt_clean
drain: opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
bcpr_defines_small.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/shared/bcpr_fifo_pr.v
../../rtl/shared/bcpr_skid.v
../../rtl/bcpr/bcpr_out.v
bcpr_out_formal.sv
