rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/arrival_units.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/ehb/tb_ehb.sv
