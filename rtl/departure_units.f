rtl/oarb/rdg_oarb_pkg.sv
rtl/oarb/rdg_oarb_max4.sv
rtl/oarb/rdg_oarb_wrr.sv
rtl/oarb/rdg_oarb_class.sv
rtl/oarb/rdg_oarb_sched.sv
rtl/oarb/rdg_oarb_dest.sv
rtl/oarb/rdg_oarb_shaper.sv
rtl/oarb/rdg_oarb_drained.sv
rtl/oarb/rdg_oarb.sv
rtl/ecrd/rdg_ecrd.sv
