rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/credit_units.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/icrd/rdg_icrd_credit_props.sv
dv/unit/icrd/rdg_icrd_grant_props.sv
dv/unit/icrd/tb_rdg_icrd.sv
