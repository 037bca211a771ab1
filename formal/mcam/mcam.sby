[tasks]
bmc
prove
cover
count

[options]
bmc: mode bmc
bmc: depth 64
prove: mode prove
count: mode prove
cover: mode cover
cover: depth 60
vcd_sim on

[engines]
bmc: abc bmc3
prove: abc pdr
count: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL_POOL_ONLY -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_mcam rdg_pkg.sv rdg_find_first.sv rdg_popcount.sv rdg_mcam_pkg.sv rdg_mcam_row.sv rdg_mcam_last.sv rdg_mcam_reinit.sv rdg_mcam_occupancy.sv rdg_mcam.sv rdg_mcam_props.sv formal_slots.sv harness.sv
count: read_slang -D FORMAL_POOL_ONLY -D FORMAL_COUNT -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_mcam rdg_pkg.sv rdg_find_first.sv rdg_popcount.sv rdg_mcam_pkg.sv rdg_mcam_row.sv rdg_mcam_last.sv rdg_mcam_reinit.sv rdg_mcam_occupancy.sv rdg_mcam.sv rdg_mcam_props.sv rdg_mcam_count_props.sv formal_slots.sv harness.sv count_bind.sv
bmc: read_slang -D FORMAL_FEW_WAITS -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_mcam rdg_pkg.sv rdg_find_first.sv rdg_popcount.sv rdg_mcam_pkg.sv rdg_mcam_row.sv rdg_mcam_last.sv rdg_mcam_reinit.sv rdg_mcam_occupancy.sv rdg_mcam.sv rdg_mcam_props.sv formal_slots.sv harness.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_mcam rdg_pkg.sv rdg_find_first.sv rdg_popcount.sv rdg_mcam_pkg.sv rdg_mcam_row.sv rdg_mcam_last.sv rdg_mcam_reinit.sv rdg_mcam_occupancy.sv rdg_mcam.sv rdg_mcam_props.sv formal_slots.sv harness.sv
prep -top formal_mcam

[files]
../../rtl/common/rdg_assert.svh
../../rtl/common/rdg_pkg.sv
../../rtl/common/rdg_find_first.sv
../../rtl/common/rdg_popcount.sv
../../rtl/mcam/rdg_mcam_pkg.sv
../../rtl/mcam/rdg_mcam_row.sv
../../rtl/mcam/rdg_mcam_last.sv
../../rtl/mcam/rdg_mcam_reinit.sv
../../rtl/mcam/rdg_mcam_occupancy.sv
../../rtl/mcam/rdg_mcam.sv
../../dv/unit/mcam/rdg_mcam_props.sv
../common/formal_slots.sv
../../dv/unit/mcam/rdg_mcam_count_props.sv
harness.sv
count_bind.sv
