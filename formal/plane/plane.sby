[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
vcd_sim on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D RDG_SIZE_FORMAL -I . --top formal_plane rdg_pkg.sv rdg_crc.sv rdg_crc8.sv rdg_crc4.sv rdg_hdr_check.sv rdg_ecf_check.sv rdg_hdr_rx.sv rdg_oarb_drained.sv rdg_oarb_drained_props.sv harness.sv
prep -top formal_plane

[files]
../../rtl/common/rdg_assert.svh
../../rtl/common/rdg_pkg.sv
../../rtl/common/rdg_crc.sv
../../rtl/common/rdg_crc8.sv
../../rtl/common/rdg_crc4.sv
../../rtl/hdr_rx/rdg_hdr_check.sv
../../rtl/hdr_rx/rdg_ecf_check.sv
../../rtl/hdr_rx/rdg_hdr_rx.sv
../../rtl/oarb/rdg_oarb_drained.sv
../../dv/unit/oarb/rdg_oarb_drained_props.sv
harness.sv
