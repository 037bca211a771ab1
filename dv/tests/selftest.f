+define+RDG_SIZE_CHIPTEST
rtl/common/rdg_pkg.sv
+incdir+dv/env
dv/env/rdg_chip_if.sv
dv/env/rdg_tb_pkg.sv
dv/tests/rdg_tb_selftest.sv
