# Wiener unit latency at LANES 4 and full size: every w beat leaves as a z
# beat exactly 24 cycles later, with its first and last marks. The figure
# does not depend on the window, P or N_d. The beat timing is the unit's own
# valid chain, so the D table, the tap blocks, the normalization and the
# rotation are left out (their outputs are free). Proved by k-induction.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 26
cover: mode cover
cover: depth 28

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL --blackboxed-module bcpr_wiener_dtable --blackboxed-module bcpr_wiener_mac --blackboxed-module bcpr_wiener_norm --blackboxed-module bcpr_wiener_rotate -I . bcpr_ram_sp.v bcpr_pilot_delay.v bcpr_cmul3.v bcpr_rsqrt_rom.v bcpr_wiener_add.v bcpr_wiener_csa.v bcpr_wiener_dtable.v bcpr_wiener_dtable_ram.v bcpr_wiener_mac.v bcpr_wiener_norm.v bcpr_wiener_rotate.v bcpr_wiener.v bcpr_wiener_latency_formal.sv --top bcpr_wiener_latency_formal
prep -flatten -top bcpr_wiener_latency_formal
delete t:*bcpr_wiener_dtable* t:*bcpr_wiener_mac* t:*bcpr_wiener_norm* t:*bcpr_wiener_rotate*
setundef -undriven -anyseq
opt_clean

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/bcpr/bcpr_pilot_delay.v
../../rtl/shared/bcpr_cmul3.v
../../rtl/bcpr/bcpr_rsqrt_rom.v
../../rtl/bcpr/bcpr_wiener_add.v
../../rtl/bcpr/bcpr_wiener_csa.v
../../rtl/bcpr/bcpr_wiener_dtable.v
../../rtl/bcpr/bcpr_wiener_dtable_ram.v
../../rtl/bcpr/bcpr_wiener_mac.v
../../rtl/bcpr/bcpr_wiener_norm.v
../../rtl/bcpr/bcpr_wiener_rotate.v
../../rtl/bcpr/bcpr_wiener.v
bcpr_wiener_latency_formal.sv
