rtl/common/rdg_pkg.sv
-f rtl/common.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/common/tb_crc.sv
