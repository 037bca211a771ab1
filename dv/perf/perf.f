-f rtl/macros.f
-f rtl/rdg_chip.f
+incdir+dv/env
dv/env/rdg_chip_if.sv
dv/env/rdg_tb_pkg.sv
dv/tests/rdg_chip_test_pkg.sv
dv/perf/rdg_perf_test_pkg.sv
dv/env/rdg_chip_dut.sv
dv/perf/rdg_perf_tb.sv
