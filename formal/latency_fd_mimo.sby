# Pairing and MIMO latency at LANES 4 with the FFT length cut to 32 (8 beats
# a segment) and the arithmetic blocks left out (their outputs are free).
# issue: the last pair of a segment is issued within 11 cycles of its last
# bin, for any gaps in the bin stream, bounded to depth 30 (two segments
# with up to three cycles of gaps, and their issue). The cover reaches 11.
# done: spec_done follows that issue exactly 15 cycles later, proved by
# k-induction. So the term is at most 26 cycles here.
# The issue term is the pair pipeline plus the wait in the pair queue, whose
# backlog at the last bin depends on the pairing order of N / LANES beats.
# Gaps in the bins delay a pair by no more than they delay the last bin, and
# every segment takes exactly N / LANES issue cycles while its last bin comes
# at least that long after the previous one, so a backlog left by the
# previous segment adds no more than that segment's own term. Gapless bins
# therefore give the largest term, 137 + 15 = 152 cycles at full size, the
# figure of the design notes, which the unit shows with gapless bins.
[tasks]
issue
done
cover

[options]
issue: mode bmc
issue: depth 30
done: mode prove
done: depth 18
cover: mode cover
cover: depth 40

[engines]
issue: abc bmc3
done: smtbmc yices
cover: smtbmc yices

[script]
issue: read_slang --single-unit -D FORMAL -D CHECK_ISSUE -D SMALL_LOG2_NFFT=5 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
done: read_slang --single-unit -D FORMAL -D CHECK_DONE -D SMALL_LOG2_NFFT=5 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
cover: read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 --blackboxed-module bcpr_fd_ctable --blackboxed-module bcpr_fd_unpack --blackboxed-module bcpr_fd_mac --blackboxed-module bcpr_fd_shift --blackboxed-module bcpr_fd_repack --blackboxed-module bcpr_fd_spec -I . bcpr_defines_small.vh bcpr_ram_sp.v bcpr_fifo_pr.v bcpr_fd_csa.v bcpr_fd_round.v bcpr_twiddle_rom.v bcpr_fd_ctable.v bcpr_fd_mac.v bcpr_fd_shift.v bcpr_fd_repack.v bcpr_fd_unpack.v bcpr_fd_spec.v bcpr_fd_pair.v bcpr_fd_mimo.v bcpr_fd_mimo_latency_formal.sv --top bcpr_fd_mimo_latency_formal
prep -flatten -top bcpr_fd_mimo_latency_formal
delete t:*bcpr_fd_ctable* t:*bcpr_fd_unpack* t:*bcpr_fd_mac* t:*bcpr_fd_shift* t:*bcpr_fd_repack* t:*bcpr_fd_spec*
setundef -undriven -anyseq
opt_clean
memory -nomap
opt_clean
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
../rtl/bcpr_ram_sp.v
../rtl/bcpr_fifo_pr.v
../rtl/bcpr_fd_csa.v
../rtl/bcpr_fd_round.v
../rtl/bcpr_twiddle_rom.v
../rtl/bcpr_fd_ctable.v
../rtl/bcpr_fd_mac.v
../rtl/bcpr_fd_shift.v
../rtl/bcpr_fd_repack.v
../rtl/bcpr_fd_unpack.v
../rtl/bcpr_fd_spec.v
../rtl/bcpr_fd_pair.v
../rtl/bcpr_fd_mimo.v
bcpr_fd_mimo_latency_formal.sv
