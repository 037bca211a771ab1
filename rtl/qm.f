rtl/qm/rdg_qm_pkg.sv
rtl/qm/rdg_ucam.sv
rtl/qm/rdg_qm_inject.sv
rtl/qm/rdg_qm_report.sv
rtl/qm/rdg_qm_mem.sv
rtl/qm/rdg_qm_memories.sv
rtl/qm/rdg_qm_share.sv
rtl/qm/rdg_qm_occupancy.sv
rtl/qm/rdg_qm_bank.sv
rtl/qm/rdg_qm.sv
rtl/qm/rdg_qm_recall_search.sv
rtl/qm/rdg_qm_recall.sv
