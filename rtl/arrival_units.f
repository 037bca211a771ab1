rtl/hdr_rx/rdg_slot_timer.sv
rtl/hdr_rx/rdg_hdr_check.sv
rtl/hdr_rx/rdg_ecf_check.sv
rtl/hdr_rx/rdg_hdr_rx.sv
rtl/dsc/rdg_dsc.sv
rtl/ehb/rdg_ehb.sv
