[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 96
prove: mode prove
cover: mode cover
cover: depth 48
vcd_sim on

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_icrd rdg_pkg.sv rdg_find_first.sv rdg_icrd_pkg.sv rdg_icrd_rr.sv rdg_icrd_input.sv rdg_icrd_grant.sv rdg_icrd.sv rdg_icrd_credit_props.sv harness.sv
prep -top formal_icrd

[files]
../../rtl/common/rdg_assert.svh
../../rtl/common/rdg_pkg.sv
../../rtl/common/rdg_find_first.sv
../../rtl/icrd/rdg_icrd_pkg.sv
../../rtl/icrd/rdg_icrd_rr.sv
../../rtl/icrd/rdg_icrd_input.sv
../../rtl/icrd/rdg_icrd_grant.sv
../../rtl/icrd/rdg_icrd.sv
../../dv/unit/icrd/rdg_icrd_credit_props.sv
harness.sv
