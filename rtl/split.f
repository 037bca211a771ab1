+incdir+rtl/common
rtl/common/rdg_secded_enc.sv
rtl/common/rdg_secded_dec.sv
rtl/split/rdg_split_check.sv
rtl/split/rdg_split_link.sv
