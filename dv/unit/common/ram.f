rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/macros.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/common/rdg_ram_1r1w_test.sv
dv/unit/common/tb_ram.sv
