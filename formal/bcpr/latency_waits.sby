# Waits of the theta control over a stream of segments at LANES 4, with the
# inverse FFTs, s2_idle and the output credit replaced by their contracts.
# The checks are that a slot's spectrum read starts within 5 cycles of
# spec_done and stage 2 within 6 of the segment's first theta, which are the
# figures of a segment alone (latency_theta).
#
# prove: full size (N = 2,048, 512 beats a block), slots at least 512 cycles
# apart, which is the specification's admission interval, spans of up to
# 388 beats, windows of up to 387 beats, an inverse FFT latency of 554, the
# pilot unit's tail of 28 and the output tail of 59. Proved by k-induction
# with the phase invariants of the harness, which give every register of the
# control that decides a start as a function of the ages of the last three
# segments. So the read starts exactly 5 cycles after spec_done and stage 2
# exactly 6 after the first theta, for every segment of an unbounded stream.
# prove_small: the same at the sizes of stage2 below.
# The invariants need stage 2 to keep pace with the slots, which it does at
# full size (held at most 458 cycles) and at the stage2 sizes. At the feed
# sizes it does not (13 cycles for a one-beat segment against slots 8 or 9
# apart), so the backlog grows until the theta FIFO fills, and those two
# tasks stay bounded.
#
# feed: FFT length 32 (8 beats a block), slots complete every 8 cycles and
# spans of one beat. A read may start in the cycle of the previous read's
# last address, so back-to-back slots are read every 8 cycles. Bounded to
# depth 40, five segments.
# feed_slack: the same with slots at least 9 cycles apart. Bounded to depth
# 45, five segments.
# stage2: FFT length 16 (4 beats a block), spans and windows up to a block,
# s2_idle back 2 cycles after the last y beat and the credit 1 cycle after,
# slots at least 16 cycles apart. Stage 2 is held for 9 + span +
# max(2, IDLE_TAIL, CREDIT_TAIL + 2) cycles from its start, which is 16
# here, and with slots 15 cycles apart the next start waits (checked once).
# Bounded to depth 60, three segments.
# cover: the stage2 sizes with the phase invariants, reaching the read and
# start bounds and a third stage-2 start.
[tasks]
feed
feed_slack
stage2
cover
prove
prove_small

[options]
feed: mode bmc
feed: depth 40
feed_slack: mode bmc
feed_slack: depth 45
stage2: mode bmc
stage2: depth 60
cover: mode cover
cover: depth 60
prove: mode prove
prove: depth 4
prove_small: mode prove
prove_small: depth 4

[engines]
feed: abc bmc3
feed_slack: abc bmc3
stage2: abc bmc3
cover: smtbmc yices
prove: smtbmc bitwuzla
prove_small: smtbmc yices

[script]
feed: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 -D SMALL_MAX_WINDOW=4 -G GAP=8 -G MAX_SPAN=4 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -G CHECK_START=0 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
feed_slack: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 -D SMALL_MAX_WINDOW=4 -G GAP=9 -G MAX_SPAN=4 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -G CHECK_START=0 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
stage2: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=4 -D SMALL_MAX_WINDOW=16 -G GAP=16 -G IFFT_LAT=2 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
cover: read_slang --single-unit -D FORMAL -D CHECK_PHASE -D SMALL_LOG2_NFFT=4 -D SMALL_MAX_WINDOW=16 -G GAP=16 -G IFFT_LAT=2 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
prove: read_slang --single-unit -D FORMAL -D CHECK_PHASE -D SMALL_MAX_WINDOW=1548 -G GAP=512 -G MAX_SPAN=1552 -G IFFT_LAT=554 -G IDLE_TAIL=28 -G CREDIT_TAIL=59 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
prove_small: read_slang --single-unit -D FORMAL -D CHECK_PHASE -D SMALL_LOG2_NFFT=4 -D SMALL_MAX_WINDOW=16 -G GAP=16 -G IFFT_LAT=2 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
prep -flatten -top bcpr_theta_waits_formal
feed: memory_map
feed_slack: memory_map
stage2: memory_map
cover: memory_map
feed: opt_clean
feed_slack: opt_clean
stage2: opt_clean
cover: opt_clean
feed: setundef -undriven -anyseq
feed_slack: setundef -undriven -anyseq
stage2: setundef -undriven -anyseq
cover: setundef -undriven -anyseq
feed: techmap
feed_slack: techmap
stage2: techmap
cover: techmap
feed: opt -fast
feed_slack: opt -fast
stage2: opt -fast
cover: opt -fast
feed: setundef -anyseq
feed_slack: setundef -anyseq
stage2: setundef -anyseq
cover: setundef -anyseq
feed: opt_clean
feed_slack: opt_clean
stage2: opt_clean
cover: opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
bcpr_defines_small.vh
../../rtl/bcpr/bcpr_theta_ctrl.v
bcpr_theta_waits_formal.sv
