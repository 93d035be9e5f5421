# Input unit with the segment cut to 4 beats (SMALL_NFFT 8 at LANES 1, 32 at
# LANES 4 in prove4), a pool of 31 credits and resets at any time. Unbounded
# by PDR. In release and release4 the credits are always free.
[tasks]
prove
prove4
release
release4
cover

[options]
prove: mode prove
prove4: mode prove
release: mode prove
release4: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
prove4: abc pdr
release: abc pdr
release4: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --single-unit -D FORMAL -D SMALL_NFFT=8 -I . bceq_defines_small.vh bceq_in.v bceq_in_formal.sv --top bceq_in_formal
prove4: read_slang --single-unit -D FORMAL -D SMALL_NFFT=32 -G LANES=4 -I . bceq_defines_small.vh bceq_in.v bceq_in_formal.sv --top bceq_in_formal
release: read_slang --single-unit -D FORMAL -D CHECK_RELEASE -D SMALL_NFFT=8 -I . bceq_defines_small.vh bceq_in.v bceq_in_formal.sv --top bceq_in_formal
release4: read_slang --single-unit -D FORMAL -D CHECK_RELEASE -D SMALL_NFFT=32 -G LANES=4 -I . bceq_defines_small.vh bceq_in.v bceq_in_formal.sv --top bceq_in_formal
cover: read_slang --single-unit -D FORMAL -D SMALL_NFFT=8 -I . bceq_defines_small.vh bceq_in.v bceq_in_formal.sv --top bceq_in_formal
prep -top bceq_in_formal

[files]
../../rtl/bceq/bceq_defines.vh
bceq_defines_small.vh
../../rtl/bceq/bceq_in.v
bceq_in_formal.sv
