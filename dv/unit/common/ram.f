-f rtl/common.f
-f rtl/macros.f
dv/unit/common/rdg_ram_1r1w_test.sv
dv/unit/common/tb_ram.sv
