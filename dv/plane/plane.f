+define+RDG_SIZE_CHIPTEST
-f rtl/macros.f
-f rtl/rdg_chip.f
+incdir+dv/env
+incdir+dv/plane
dv/env/rdg_chip_if.sv
dv/env/rdg_tb_pkg.sv
dv/plane/rdg_plane_pkg.sv
dv/env/rdg_chip_dut.sv
dv/plane/rdg_plane_tb.sv
