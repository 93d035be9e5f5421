# Segment buffer at LANES 4, proved by k-induction over full 512-beat segments.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . bcpr_ram_sp.v bcpr_window_check.v bcpr_seg_store.v bcpr_seg_buf.v bcpr_seg_buf_formal.sv --top bcpr_seg_buf_formal
prep -top bcpr_seg_buf_formal

[files]
../../rtl/shared/bcpr_shared_defines.vh
../../rtl/bcpr/bcpr_defines.vh
../../rtl/shared/bcpr_ram_sp.v
../../rtl/bcpr/bcpr_window_check.v
../../rtl/bcpr/bcpr_seg_store.v
../../rtl/bcpr/bcpr_seg_buf.v
bcpr_seg_buf_formal.sv
