rtl/common/rdg_pkg.sv
-f rtl/common.f
rtl/hdr_rx/rdg_slot_timer.sv
dv/unit/common/rdg_unit_check_pkg.sv
dv/unit/hdr_rx/tb_slot_timer.sv
