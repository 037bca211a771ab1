rtl/common/rdg_pkg.sv
-f rtl/common.f
rtl/qm/rdg_qm_recall_search.sv
rtl/qm/rdg_qm_recall.sv
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/qm/tb_qm_recall.sv
