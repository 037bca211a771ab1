+incdir+rtl/common
rtl/common/rdg_secded_enc.sv
rtl/common/rdg_secded_dec.sv
-f rtl/split_units.f
