[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 64
cover: mode cover
cover: depth 48
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_CHIPTEST -I . --top formal_oarb rdg_pkg.sv rdg_find_first.sv rdg_rr_arb.sv rdg_popcount.sv rdg_ram_1r1w.sv rdg_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rdg_oarb_pkg.sv rdg_oarb_max4.sv rdg_oarb_wrr.sv rdg_oarb_class.sv rdg_oarb_sched.sv rdg_oarb_dest.sv rdg_oarb_shaper.sv rdg_oarb_drained.sv rdg_oarb.sv rdg_oarb_props.sv harness.sv
prep -top formal_oarb

[files]
../../rtl/common/rdg_assert.svh
../../rtl/common/rdg_pkg.sv
../../rtl/common/rdg_find_first.sv
../../rtl/common/rdg_rr_arb.sv
../../rtl/common/rdg_popcount.sv
../../rtl/common/rdg_ram_1r1w.sv
../common/rdg_regfile_model.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/oarb/rdg_oarb_pkg.sv
../../rtl/oarb/rdg_oarb_max4.sv
../../rtl/oarb/rdg_oarb_wrr.sv
../../rtl/oarb/rdg_oarb_class.sv
../../rtl/oarb/rdg_oarb_sched.sv
../../rtl/oarb/rdg_oarb_dest.sv
../../rtl/oarb/rdg_oarb_shaper.sv
../../rtl/oarb/rdg_oarb_drained.sv
../../rtl/oarb/rdg_oarb.sv
../../dv/unit/oarb/rdg_oarb_props.sv
harness.sv
