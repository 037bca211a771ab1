+incdir+rtl/common
rtl/common/rdg_find_first.sv
rtl/common/rdg_rr_arb.sv
rtl/common/rdg_popcount.sv
rtl/common/rdg_crc.sv
rtl/common/rdg_crc8.sv
rtl/common/rdg_crc4.sv
rtl/common/rdg_secded_enc.sv
rtl/common/rdg_secded_dec.sv
rtl/common/rdg_ram_1r1w.sv
