-f rtl/macros.f
dv/unit/common/tb_regfile.sv
