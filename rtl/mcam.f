rtl/mcam/rdg_mcam_pkg.sv
rtl/mcam/rdg_mcam_row.sv
rtl/mcam/rdg_mcam_last.sv
rtl/mcam/rdg_mcam_reinit.sv
rtl/mcam/rdg_mcam_occupancy.sv
rtl/mcam/rdg_mcam.sv
