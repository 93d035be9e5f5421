# Output unit. The credit proofs run at the full output FIFO (4,096 beats
# at LANES 1, 1,024 at LANES 4). The watched-beat proofs cut the FIFO to 16
# beats, with 2-bit samples at LANES 4, and are unbounded by k-induction with
# the harness invariants, which place every FIFO entry in the leaving order.
# The drain proof cuts the FIFO to 8 beats and the samples to 1 bit and is
# unbounded by PDR.
[tasks]
credit
credit4
watch
watch4
drain
cover

[options]
credit: mode prove
credit: depth 4
credit4: mode prove
credit4: depth 4
watch: mode prove
watch: depth 2
watch4: mode prove
watch4: depth 2
drain: mode prove
cover: mode cover
cover: depth 30

[engines]
credit: smtbmc yices
credit4: smtbmc yices
watch: smtbmc yices
watch4: smtbmc yices
drain: abc pdr
cover: smtbmc yices

[script]
credit: read_slang --single-unit -D FORMAL -D CHECK_CREDIT -I . bceq_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bceq_out.v bceq_out_formal.sv --top bceq_out_formal
credit4: read_slang --single-unit -D FORMAL -D CHECK_CREDIT -G LANES=4 -I . bceq_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bceq_out.v bceq_out_formal.sv --top bceq_out_formal
watch: read_slang --single-unit -D FORMAL -D CHECK_CREDIT -D CHECK_WATCH -D SMALL_OUT_SYMBOLS=16 -I . bceq_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bceq_out.v bceq_out_formal.sv --top bceq_out_formal
watch4: read_slang --single-unit -D FORMAL -D CHECK_CREDIT -D CHECK_WATCH -D SMALL_OUT_SYMBOLS=64 -D SMALL_SAMPLE_W=2 -G LANES=4 -I . bceq_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bceq_out.v bceq_out_formal.sv --top bceq_out_formal
drain: read_slang --single-unit -D FORMAL -D CHECK_DRAIN -D SMALL_OUT_SYMBOLS=8 -D SMALL_SAMPLE_W=1 -I . bceq_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bceq_out.v bceq_out_formal.sv --top bceq_out_formal
cover: read_slang --single-unit -D FORMAL -D SMALL_OUT_SYMBOLS=8 -D SMALL_SAMPLE_W=1 -I . bceq_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bceq_out.v bceq_out_formal.sv --top bceq_out_formal
prep -top bceq_out_formal
drain: memory_map
drain: opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bceq/bceq_defines.vh
bceq_defines_small.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/shared/bcpr_fifo_pr.v
../../rtl/shared/bcpr_skid.v
../../rtl/bceq/bceq_out.v
bceq_out_formal.sv
