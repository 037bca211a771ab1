[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
vcd_sim on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_slot_timer rdg_pkg.sv rdg_slot_timer.sv harness.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_COVER -D RDG_SIZE_FORMAL -I . --top formal_slot_timer rdg_pkg.sv rdg_slot_timer.sv harness.sv
prep -top formal_slot_timer

[files]
../../rtl/common/rdg_assert.svh
../../rtl/common/rdg_pkg.sv
../../rtl/hdr_rx/rdg_slot_timer.sv
harness.sv
