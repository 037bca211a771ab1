rtl/common/rdg_pkg.sv
-f rtl/common.f
rtl/icrd/rdg_icrd_pkg.sv
-f rtl/drain.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/drain/rdg_drain_props.sv
dv/unit/drain/tb_rdg_drain.sv
