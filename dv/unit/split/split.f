rtl/common/rdg_pkg.sv
-f rtl/split.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/split/tb_rdg_split_link.sv
