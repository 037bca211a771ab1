[tasks]
bmc bank
prove bank
chiptest_bmc bank
cover bank
unit_prove unit
unit_cover unit

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove
chiptest_bmc: mode bmc
chiptest_bmc: depth 32
cover: mode cover
cover: depth 40
unit_prove: mode prove
unit_prove: depth 2
unit_cover: mode cover
unit_cover: depth 64
vcd_sim on

[engines]
bmc: abc bmc3
prove: abc pdr
chiptest_bmc: abc bmc3
cover: smtbmc yices
unit_prove: smtbmc bitwuzla
unit_cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL_FEW_WAITS -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_qm_share rdg_pkg.sv rdg_secded_stub.sv rdg_ram_1r1w.sv rdg_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rdg_qm_pkg.sv rdg_ucam.sv rdg_qm_inject.sv rdg_qm_report.sv rdg_qm_mem.sv rdg_qm_memories.sv rdg_qm_share.sv rdg_qm_bank.sv formal_slots.sv harness.sv
prove: read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_qm_share rdg_pkg.sv rdg_secded_stub.sv rdg_ram_1r1w.sv rdg_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rdg_qm_pkg.sv rdg_ucam.sv rdg_qm_inject.sv rdg_qm_report.sv rdg_qm_mem.sv rdg_qm_memories.sv rdg_qm_share.sv rdg_qm_bank.sv formal_slots.sv harness.sv
chiptest_bmc: read_slang -D FORMAL_FEW_WAITS -D SYNTHESIS -D FORMAL -D RDG_SIZE_CHIPTEST -I . --top formal_qm_share rdg_pkg.sv rdg_secded_stub.sv rdg_ram_1r1w.sv rdg_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rdg_qm_pkg.sv rdg_ucam.sv rdg_qm_inject.sv rdg_qm_report.sv rdg_qm_mem.sv rdg_qm_memories.sv rdg_qm_share.sv rdg_qm_bank.sv formal_slots.sv harness.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_CHIPTEST -I . --top formal_qm_share rdg_pkg.sv rdg_secded_stub.sv rdg_ram_1r1w.sv rdg_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rdg_qm_pkg.sv rdg_ucam.sv rdg_qm_inject.sv rdg_qm_report.sv rdg_qm_mem.sv rdg_qm_memories.sv rdg_qm_share.sv rdg_qm_bank.sv formal_slots.sv harness.sv
unit_prove: read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_CHIPTEST -I . --top formal_qm_share_unit rdg_pkg.sv rdg_qm_share.sv formal_slots.sv unit_harness.sv
unit_cover: read_slang -D FORMAL_SHARE_COVER -D SYNTHESIS -D FORMAL -D RDG_SIZE_CHIPTEST -I . --top formal_qm_share_unit rdg_pkg.sv rdg_qm_share.sv formal_slots.sv unit_harness.sv
bank: prep -top formal_qm_share
unit: prep -top formal_qm_share_unit
# The init sweep only writes valid code words. We start its counter at the last word, so
# the memories start with any content, which the bank must never read before writing.
bank: flatten
bank: cd formal_qm_share
bank: connect -port $driver$u_bank.init_word_q AD 6'd39
bank: cd ..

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
../../rtl/qm/rdg_qm_share.sv
../../rtl/qm/rdg_qm_bank.sv
../common/formal_slots.sv
harness.sv
unit_harness.sv
