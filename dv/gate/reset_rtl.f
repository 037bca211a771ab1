-f rtl/macros.f
-f rtl/rdg_chip.f
dv/gate/rdg_gate_reset_tb.sv
