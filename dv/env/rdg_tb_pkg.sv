// Testbench classes of the chip-level tests

package rdg_tb_pkg;
  import rdg_pkg::*;

  `include "rdg_tb_util.svh"
  `include "rdg_ingress_model.svh"
  `include "rdg_egress_model.svh"
  `include "rdg_data_slice_model.svh"
  `include "rdg_coverage.svh"
  `include "rdg_apb_bfm.svh"
  `include "rdg_ref_model.svh"
  `include "rdg_env.svh"
endpackage
