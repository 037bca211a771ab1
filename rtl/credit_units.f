rtl/icrd/rdg_icrd_pkg.sv
rtl/csr/rdg_csr_pkg.sv
rtl/icrd/rdg_icrd_rr.sv
rtl/icrd/rdg_icrd_input.sv
rtl/icrd/rdg_icrd_grant.sv
rtl/icrd/rdg_icrd.sv
rtl/fcx/rdg_fcx.sv
rtl/csr/rdg_csr_counter.sv
rtl/csr/rdg_csr_counters.sv
rtl/csr/rdg_csr_shadow.sv
rtl/csr/rdg_csr_shape.sv
rtl/csr/rdg_csr_mark.sv
rtl/csr/rdg_csr_config.sv
rtl/csr/rdg_csr_events.sv
rtl/csr/rdg_csr_drain.sv
rtl/csr/rdg_csr.sv
