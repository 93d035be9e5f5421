# Register unit admitting through the input unit, with the segment cut to 4
# beats (SMALL_NFFT 8 at LANES 1, 32 at LANES 4 in prove4), the full credit
# pool (4,096 beats at LANES 1, 1,024 at LANES 4), resets at any time and at
# most 4 segments between admission and the equalizer. Unbounded by
# k-induction with the harness invariants.
[tasks]
prove
prove4
cover

[options]
prove: mode prove
prove: depth 8
prove4: mode prove
prove4: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
prove4: smtbmc yices
cover: smtbmc yices

[script]
~prove4: read_slang --single-unit -D FORMAL -D SMALL_NFFT=8 -I . bceq_defines_small.vh bceq_in.v bceq_regs.v bceq_regs_formal.sv --top bceq_regs_formal
prove4: read_slang --single-unit -D FORMAL -D SMALL_NFFT=32 -G LANES=4 -I . bceq_defines_small.vh bceq_in.v bceq_regs.v bceq_regs_formal.sv --top bceq_regs_formal
prep -top bceq_regs_formal

[files]
../../rtl/bceq/bceq_defines.vh
bceq_defines_small.vh
../../rtl/bceq/bceq_in.v
../../rtl/bceq/bceq_regs.v
bceq_regs_formal.sv
