rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/mcam.f
dv/unit/mcam/tb_mcam.sv
