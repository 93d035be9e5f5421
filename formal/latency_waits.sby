# Waits of the theta control over a stream of segments at LANES 4, with the
# inverse FFTs, s2_idle and the output credit replaced by their contracts.
# The checks are that a slot's spectrum read starts within 5 cycles of
# spec_done and stage 2 within 6 of the segment's first theta, which are the
# figures of a segment alone (latency_theta).
#
# feed: FFT length 32 (8 beats a block), slots complete every 8 cycles,
# which is the specification's admission rate, and spans of one beat, so
# stage 2 never holds a segment back within the depth. It fails: a read
# takes 9 cycles (one beat a cycle, then a cycle with the read enable low),
# so the read start slips by one cycle per segment. The same holds at every
# length, 513 cycles a block at full size.
# feed_slack: the same with slots at least 9 cycles apart (a block and one
# cycle, 513 at full size). Bounded to depth 45, five segments. At this
# length stage 2 takes 13 cycles for a one-beat segment, more than the 9
# between slots, so over many more segments the theta FIFO would fill. Five
# segments cannot fill it, and at full size stage 2 is the faster side.
# stage2: FFT length 16 (4 beats a block), spans and windows up to a block,
# s2_idle back 2 cycles after the last y beat and the credit 1 cycle after,
# slots at least 16 cycles apart. Stage 2 is held for 9 + span +
# max(2, IDLE_TAIL, CREDIT_TAIL + 2) cycles from its start, which is 16
# here, and with slots 15 cycles apart the next start waits (checked once).
# At full size the tails are 28 (pilot unit) and 59 (Wiener and output
# units), and the span is at most 388 beats, so stage 2 is held for at most
# 458 cycles, within the 513 of the read. A slot's theta FIFO reservation is
# held from its read start to its last rotation read, which is at most
# 9 + 554 + 388 cycles at full size and 16 here, less than two slot
# intervals in both, so at most one earlier reservation is held at a read
# start and the room check passes. Bounded to depth 60, three segments.
[tasks]
feed
feed_slack
stage2
cover

[options]
feed: mode bmc
feed: depth 40
feed_slack: mode bmc
feed_slack: depth 45
stage2: mode bmc
stage2: depth 60
cover: mode cover
cover: depth 60

[engines]
feed: abc bmc3
feed_slack: abc bmc3
stage2: abc bmc3
cover: smtbmc yices

[script]
feed: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 -D SMALL_MAX_WINDOW=4 -G GAP=8 -G MAX_SPAN=4 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -G CHECK_START=0 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
feed_slack: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 -D SMALL_MAX_WINDOW=4 -G GAP=9 -G MAX_SPAN=4 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -G CHECK_START=0 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
stage2: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=4 -D SMALL_MAX_WINDOW=16 -G GAP=16 -G IFFT_LAT=2 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
cover: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=4 -D SMALL_MAX_WINDOW=16 -G GAP=16 -G IFFT_LAT=2 -G IDLE_TAIL=2 -G CREDIT_TAIL=1 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_waits_formal.sv --top bcpr_theta_waits_formal
prep -flatten -top bcpr_theta_waits_formal
memory_map
opt_clean
setundef -undriven -anyseq
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl/bcpr_defines.vh
bcpr_defines_small.vh
../rtl/bcpr_theta_ctrl.v
bcpr_theta_waits_formal.sv
