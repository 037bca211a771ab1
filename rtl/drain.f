rtl/drain/rdg_drain_pkg.sv
rtl/drain/rdg_drain_queue.sv
rtl/drain/rdg_drain_empty.sv
rtl/drain/rdg_drain_seq.sv
rtl/drain/rdg_drain.sv
