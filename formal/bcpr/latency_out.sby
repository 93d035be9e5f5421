# Output unit latency with the sink ready: every z beat is on m_axis at most
# 7 cycles after it arrives at LANES 1 and 8 at LANES 4, and with one cycle
# less both fail. The extra cycle at LANES 4 is that of a window whose start
# s is not a multiple of 4, where lanes s mod 4 and up of a beat wait for the
# next beat.
#
# prove, prove4: full output FIFO (1,548 and 387 beats), data path cut, the
# watched beat followed by counting the output beats ahead of it. Proved by
# k-induction with the harness invariants, which hold with the sink ready:
# at most 7 beats owed, at most 2 FIFO entries not yet fetched and at most 3
# in the head queue or on their way to it.
# bmc, bmc4: the FIFO cut to 8 beats and 1- or 2-bit samples, with the
# watched sample tagged in the data, which checks that it leaves on the beat
# the count gives. Bounded to depth 24, three full windows at LANES 1 and
# more than two at LANES 4.
# cover, cover4: full size, a watched beat that leaves exactly 7 and 8
# cycles after it arrives.
[tasks]
bmc
prove
cover
bmc4
prove4
cover4

[options]
bmc: mode bmc
bmc: depth 24
bmc4: mode bmc
bmc4: depth 24
prove: mode prove
prove: depth 16
prove4: mode prove
prove4: depth 16
cover: mode cover
cover: depth 16
cover4: mode cover
cover4: depth 16

[engines]
bmc: abc bmc3
bmc4: abc bmc3
prove: smtbmc yices
prove4: smtbmc yices
cover: smtbmc yices
cover4: smtbmc yices

[script]
bmc: read_slang --single-unit -D FORMAL -D CHECK_TAG -D SMALL_MAX_WINDOW=8 -D SMALL_SAMPLE_W=2 -G LANES=1 -G OUT_LAT=7 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_latency_formal.sv --top bcpr_out_latency_formal
prove: read_slang --single-unit -D FORMAL -D SMALL_MAX_WINDOW=1548 -G LANES=1 -G OUT_LAT=7 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_latency_formal.sv --top bcpr_out_latency_formal
cover: read_slang --single-unit -D FORMAL -D SMALL_MAX_WINDOW=1548 -G LANES=1 -G OUT_LAT=7 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_latency_formal.sv --top bcpr_out_latency_formal
bmc4: read_slang --single-unit -D FORMAL -D CHECK_TAG -D SMALL_MAX_WINDOW=32 -D SMALL_SAMPLE_W=1 -G LANES=4 -G OUT_LAT=8 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_latency_formal.sv --top bcpr_out_latency_formal
prove4: read_slang --single-unit -D FORMAL -D SMALL_MAX_WINDOW=1548 -G LANES=4 -G OUT_LAT=8 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_latency_formal.sv --top bcpr_out_latency_formal
cover4: read_slang --single-unit -D FORMAL -D SMALL_MAX_WINDOW=1548 -G LANES=4 -G OUT_LAT=8 -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_skid.v bcpr_out.v bcpr_out_latency_formal.sv --top bcpr_out_latency_formal
prep -top bcpr_out_latency_formal
bmc: memory_map
bmc4: memory_map
bmc: opt_clean
bmc4: opt_clean
bmc: setundef -undriven -anyseq
bmc4: setundef -undriven -anyseq
bmc: techmap
bmc4: techmap
bmc: opt -fast
bmc4: opt -fast
bmc: setundef -anyseq
bmc4: setundef -anyseq
bmc: opt_clean
bmc4: opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
bcpr_defines_small.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/shared/bcpr_fifo_pr.v
../../rtl/shared/bcpr_skid.v
../../rtl/bcpr/bcpr_out.v
bcpr_out_latency_formal.sv
