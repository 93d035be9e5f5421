# Pairing and MIMO latency at LANES 4 with the arithmetic blocks left out
# (their outputs are free), for any gaps in the bin stream.
#
# slot: every segment's spec_done comes at most N / 16 + 24 cycles after its
# last bin, proved by k-induction (depth 4) at N = 256, where the bound is 40.
# The harness states its own inductive invariants: the beat and pair flags
# of every pairing stage, the control state and the item flags of every
# entry of the pair queue, and a reference queue that takes each pushed item
# two cycles after its push. The unit issues no later than that reference,
# and the pairing order bounds the reference's backlog, which gives the
# bound. slot_cover reaches it with gapless bins.
# slot_full is the same proof at full size, where the bound is 152. It takes
# about 20 minutes, so it is not in the formal job list. A cover that deep
# takes too long and too much memory, so slot_full_tight shows instead that
# the bound is reached: with gapless bins and the bound lowered to 151, the
# bounded check must fail, and it does at step 665.
#
# issue, done and cover cut the FFT length to 32 (8 beats a segment). issue
# bounds the last pair of a segment within 11 cycles of its last bin, to
# depth 30, done proves spec_done exactly 15 cycles after that issue, and the
# cover reaches 11.
[tasks]
issue
done
cover
slot
slot_cover
slot_full
slot_full_tight

[options]
issue: mode bmc
issue: depth 30
done: mode prove
done: depth 18
cover: mode cover
cover: depth 40
slot: mode prove
slot: depth 4
slot_cover: mode cover
slot_cover: depth 110
slot_full: mode prove
slot_full: depth 4
slot_full_tight: mode bmc
slot_full_tight: depth 670
slot_full_tight: expect fail
slot_full_tight: aigsmt none

[engines]
issue: abc bmc3
done: smtbmc yices
cover: smtbmc yices
slot: smtbmc bitwuzla
slot_cover: smtbmc bitwuzla
slot_full: smtbmc bitwuzla
slot_full_tight: abc bmc3

[script]
issue: read_slang --single-unit -D FORMAL -D CHECK_ISSUE -D SMALL_LOG2_NFFT=5 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
done: read_slang --single-unit -D FORMAL -D CHECK_DONE -D SMALL_LOG2_NFFT=5 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
cover: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
slot: read_slang --single-unit -D FORMAL -D CHECK_SLOT -D SMALL_LOG2_NFFT=8 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
slot_cover: read_slang --single-unit -D FORMAL -D SLOT_MODEL -D GAPLESS -D SMALL_LOG2_NFFT=8 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
slot_full: read_slang --single-unit -D FORMAL -D CHECK_SLOT --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
slot_full_tight: read_slang --single-unit -D FORMAL -D SLOT_MODEL -D CHECK_SLOT_BOUND -D GAPLESS -G SLOT_LAT=151 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
prep -flatten -top bcpr_fd_mimo_latency_formal
delete t:*bcpr_fd_ctable* t:*bcpr_fd_unpack* t:*bcpr_fd_mac* t:*bcpr_fd_shift* t:*bcpr_fd_repack* t:*bcpr_fd_spec*
setundef -undriven -anyseq
opt_clean
memory -nomap
opt_clean
memory_map
opt_clean
setundef -undriven -anyseq
issue: techmap
done: techmap
cover: techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
bcpr_defines_small.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/shared/bcpr_fifo_pr.v
../../rtl/bcpr/bcpr_fd_csa.v
../../rtl/bcpr/bcpr_fd_round.v
../../rtl/shared/bcpr_twiddle_rom.v
../../rtl/bcpr/bcpr_fd_ctable.v
../../rtl/bcpr/bcpr_fd_mac.v
../../rtl/bcpr/bcpr_fd_shift.v
../../rtl/bcpr/bcpr_fd_repack.v
../../rtl/bcpr/bcpr_fd_unpack.v
../../rtl/bcpr/bcpr_fd_spec.v
../../rtl/bcpr/bcpr_fd_pair.v
../../rtl/bcpr/bcpr_fd_mimo.v
bcpr_fd_mimo_latency_formal.sv
