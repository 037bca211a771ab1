-f rtl/rdg_cicq.f
rtl/top/rdg_chip.sv
