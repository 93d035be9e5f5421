# Adaptation unit at full size with the gradient products cut free, so the
# tap updates take any value. Unbounded by k-induction. LANES 1 unless
# named 4.
# update, update4: the update pulse against a model of the window beats.
# held, held4: the tap state against the update pulse and the load.
[tasks]
update
update4
held
held4
cover

[options]
update: mode prove
update: depth 20
update4: mode prove
update4: depth 20
held: mode prove
held: depth 2
held4: mode prove
held4: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
update: read_slang --single-unit -D FORMAL -D CHECK_UPDATE -I . bcpr_cmul3_cut.v bceq_mimo_round.v bceq_mimo_csa.v bceq_adapt_error.v bceq_adapt_tap.v bceq_adapt_power.v bceq_adapt.v bceq_adapt_formal.sv --top bceq_adapt_formal
update4: read_slang --single-unit -D FORMAL -D CHECK_UPDATE -G LANES=4 -I . bcpr_cmul3_cut.v bceq_mimo_round.v bceq_mimo_csa.v bceq_adapt_error.v bceq_adapt_tap.v bceq_adapt_power.v bceq_adapt.v bceq_adapt_formal.sv --top bceq_adapt_formal
held: read_slang --single-unit -D FORMAL -D CHECK_HELD -I . bcpr_cmul3_cut.v bceq_mimo_round.v bceq_mimo_csa.v bceq_adapt_error.v bceq_adapt_tap.v bceq_adapt_power.v bceq_adapt.v bceq_adapt_formal.sv --top bceq_adapt_formal
held4: read_slang --single-unit -D FORMAL -D CHECK_HELD -G LANES=4 -I . bcpr_cmul3_cut.v bceq_mimo_round.v bceq_mimo_csa.v bceq_adapt_error.v bceq_adapt_tap.v bceq_adapt_power.v bceq_adapt.v bceq_adapt_formal.sv --top bceq_adapt_formal
cover: read_slang --single-unit -D FORMAL -I . bcpr_cmul3_cut.v bceq_mimo_round.v bceq_mimo_csa.v bceq_adapt_error.v bceq_adapt_tap.v bceq_adapt_power.v bceq_adapt.v bceq_adapt_formal.sv --top bceq_adapt_formal
prep -flatten -top bceq_adapt_formal
memory_map
setundef -undriven -anyseq
opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bceq/bceq_defines.vh
bcpr_cmul3_cut.v
../../rtl/bceq/bceq_mimo_round.v
../../rtl/bceq/bceq_mimo_csa.v
../../rtl/bceq/bceq_adapt_error.v
../../rtl/bceq/bceq_adapt_tap.v
../../rtl/bceq/bceq_adapt_power.v
../../rtl/bceq/bceq_adapt.v
bceq_adapt_formal.sv
