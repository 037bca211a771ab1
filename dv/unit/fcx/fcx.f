rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/credit_units.f
dv/unit/fcx/tb_rdg_fcx.sv
