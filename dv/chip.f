+define+RDG_SIZE_CHIPTEST
-f rtl/macros.f
-f rtl/rdg_chip.f
+incdir+dv/env
dv/env/rdg_chip_if.sv
dv/env/rdg_tb_pkg.sv
dv/tests/rdg_chip_test_pkg.sv
dv/tests/rdg_review_test_pkg.sv
dv/tests/rdg_class_test_pkg.sv
dv/tests/rdg_drain_test_pkg.sv
dv/tests/rdg_mc_test_pkg.sv
dv/tests/rdg_cover_test_pkg.sv
dv/tests/rdg_shape_test_pkg.sv
dv/tests/rdg_shape_drain_test_pkg.sv
dv/tests/rdg_mark_test_pkg.sv
dv/tests/rdg_mark_drain_test_pkg.sv
dv/tests/rdg_strobe_test_pkg.sv
dv/tests/rdg_share_test_pkg.sv
dv/tests/rdg_plane_test_pkg.sv
dv/tests/rdg_walk_test_pkg.sv
dv/env/rdg_chip_dut.sv
dv/tests/rdg_chip_tb.sv
