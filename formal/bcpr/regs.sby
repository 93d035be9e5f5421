[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -I . bcpr_ram_sp.v bcpr_capture.v bcpr_regs.v bcpr_regs_formal.sv --top bcpr_regs_formal
cover: read_slang -D FORMAL -I . bcpr_ram_sp.v bcpr_capture.v bcpr_regs.v bcpr_regs_formal.sv --top bcpr_regs_formal
prep -top bcpr_regs_formal

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/bcpr/bcpr_capture.v
../../rtl/bcpr/bcpr_regs.v
bcpr_regs_formal.sv
