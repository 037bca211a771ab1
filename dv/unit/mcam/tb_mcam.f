rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/mcam.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/mcam/rdg_mcam_props.sv
dv/unit/mcam/rdg_mcam_count_props.sv
dv/unit/mcam/tb_mcam.sv
