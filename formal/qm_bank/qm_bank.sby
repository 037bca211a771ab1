[options]
mode bmc
depth 88
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_qm_bank \
  rdg_pkg.sv rdg_secded_stub.sv rdg_ram_1r1w.sv rdg_regfile_model.sv \
  fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv \
  rdg_qm_pkg.sv rdg_ucam.sv rdg_qm_inject.sv rdg_qm_report.sv rdg_qm_mem.sv \
  rdg_qm_memories.sv rdg_qm_bank.sv rdg_qm_bank_props.sv harness.sv
prep -top formal_qm_bank

[files]
../../rtl/common/rdg_assert.svh
../../rtl/common/rdg_secded.svh
../../rtl/common/rdg_pkg.sv
../common/rdg_secded_stub.sv
../../rtl/common/rdg_ram_1r1w.sv
../common/rdg_regfile_model.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/qm/rdg_qm_pkg.sv
../../rtl/qm/rdg_ucam.sv
../../rtl/qm/rdg_qm_inject.sv
../../rtl/qm/rdg_qm_report.sv
../../rtl/qm/rdg_qm_mem.sv
../../rtl/qm/rdg_qm_memories.sv
../../rtl/qm/rdg_qm_bank.sv
../../dv/unit/qm/rdg_qm_bank_props.sv
harness.sv
