[tasks]
bmc
bmc_any_revoke
cover

[options]
bmc: mode bmc
bmc: depth 96
bmc_any_revoke: mode bmc
bmc_any_revoke: depth 64
cover: mode cover
cover: depth 96
vcd_sim on

[engines]
bmc: abc bmc3
bmc_any_revoke: abc bmc3
cover: smtbmc yices

[script]
bmc_any_revoke: read_slang -D FORMAL_ANY_REVOKE -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_icrd rdg_pkg.sv rdg_find_first.sv rdg_icrd_pkg.sv rdg_icrd_rr.sv rdg_icrd_input.sv rdg_icrd_grant.sv rdg_icrd.sv rdg_icrd_credit_props.sv harness.sv
~bmc_any_revoke: read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_icrd rdg_pkg.sv rdg_find_first.sv rdg_icrd_pkg.sv rdg_icrd_rr.sv rdg_icrd_input.sv rdg_icrd_grant.sv rdg_icrd.sv rdg_icrd_credit_props.sv harness.sv
prep -top formal_icrd
# The revoke repeats of the other domains of local input 0 are cut to free values, so the
# coalescer may serve the tracked domain in any slot. After a reset it would otherwise send every
# domain's revoke repeats first, some 70 slots, beyond any unrolling.
flatten
cutpoint w:u_icrd.g_local?0?.u_input.g_domain?*.repeats_q w:u_icrd.g_local?0?.u_input.g_domain?0?.repeats_q %d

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
