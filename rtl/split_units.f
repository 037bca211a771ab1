rtl/split/rdg_split_check.sv
rtl/split/rdg_split_link.sv
