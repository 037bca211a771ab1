// Chip testbench around four netlist instances of rdg_cicq at the chip-test size
// The netlist and the cell models are added by the make target.
+define+RDG_SIZE_CHIPTEST
rtl/common/rdg_pkg.sv
-f rtl/macros.f
rtl/top/rdg_chip.sv
+incdir+dv/env
dv/env/rdg_chip_if.sv
dv/env/rdg_tb_pkg.sv
dv/tests/rdg_chip_test_pkg.sv
dv/tests/rdg_review_test_pkg.sv
dv/tests/rdg_class_test_pkg.sv
dv/tests/rdg_drain_test_pkg.sv
dv/env/rdg_chip_dut.sv
dv/tests/rdg_chip_tb.sv
dv/gate/rdg_gate_reset_tb.sv
