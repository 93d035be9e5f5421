# Pilot unit latency at LANES 4 and full size, with the data cut away. The
# first w beat comes exactly 7 + D cycles after the y beat holding s, where
# D is the y delay of 6, 10, 12 or 20 beats for (P, N_d) = (16, 3), (16, 5),
# (32, 3) and (32, 5). The window beats follow without gaps and s2_idle
# returns the cycle after the last of them. With the window rule of the
# specification s lies at most 20 beats after m, so the first w beat follows
# the first y beat by 47 cycles at most. Proved by k-induction.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 52

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL -I . bcpr_ram_sp.v bcpr_pilot_delay.v bcpr_pilot_table.v bcpr_pilot.v bcpr_pilot_latency_formal.sv --top bcpr_pilot_latency_formal
prep -top bcpr_pilot_latency_formal

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/bcpr/bcpr_pilot_delay.v
../../rtl/bcpr/bcpr_pilot_table.v
../../rtl/bcpr/bcpr_pilot.v
bcpr_pilot_latency_formal.sv
