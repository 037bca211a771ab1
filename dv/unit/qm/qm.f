rtl/common/rdg_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/qm.f
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/qm/qm_ref_pkg.sv
dv/unit/qm/rdg_qm_bank_props.sv
dv/unit/qm/tb_qm_bank.sv
dv/unit/qm/tb_qm.sv
