[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 120
prove: mode prove
cover: mode cover
cover: depth 80
vcd_sim on

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL_SCOPE_ONLY -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_drain rdg_pkg.sv rdg_find_first.sv rdg_rr_arb.sv rdg_icrd_pkg.sv rdg_drain_pkg.sv rdg_drain_queue.sv rdg_drain_empty.sv rdg_drain_seq.sv rdg_drain.sv rdg_drain_props.sv harness.sv
bmc: read_slang -D FORMAL_PHASES_IN_ORDER -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_drain rdg_pkg.sv rdg_find_first.sv rdg_rr_arb.sv rdg_icrd_pkg.sv rdg_drain_pkg.sv rdg_drain_queue.sv rdg_drain_empty.sv rdg_drain_seq.sv rdg_drain.sv rdg_drain_props.sv harness.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_drain rdg_pkg.sv rdg_find_first.sv rdg_rr_arb.sv rdg_icrd_pkg.sv rdg_drain_pkg.sv rdg_drain_queue.sv rdg_drain_empty.sv rdg_drain_seq.sv rdg_drain.sv rdg_drain_props.sv harness.sv
prep -top formal_drain

[files]
../../rtl/common/rdg_assert.svh
../../rtl/common/rdg_pkg.sv
../../rtl/common/rdg_find_first.sv
../../rtl/common/rdg_rr_arb.sv
../../rtl/icrd/rdg_icrd_pkg.sv
../../rtl/drain/rdg_drain_pkg.sv
../../rtl/drain/rdg_drain_queue.sv
../../rtl/drain/rdg_drain_empty.sv
../../rtl/drain/rdg_drain_seq.sv
../../rtl/drain/rdg_drain.sv
../../dv/unit/drain/rdg_drain_props.sv
harness.sv
