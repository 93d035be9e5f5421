# Theta control latency for one segment at LANES 4 with the FFT length cut
# to 32 (8 beats a block), the inverse FFTs replaced by their latency contract
# (4 cycles here), the output credit covering any window and stage 2 idle.
# Bounded to depth 48, past the segment's last y beat.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 48

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL -D SMALL_LOG2_NFFT=5 -D SMALL_MAX_WINDOW=32 -I . bcpr_defines_small.vh bcpr_theta_ctrl.v bcpr_theta_latency_formal.sv --top bcpr_theta_latency_formal
prep -top bcpr_theta_latency_formal

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
bcpr_defines_small.vh
../../rtl/bcpr/bcpr_theta_ctrl.v
bcpr_theta_latency_formal.sv
