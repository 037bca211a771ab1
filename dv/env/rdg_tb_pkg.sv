// Testbench classes of the chip-level tests

package rdg_tb_pkg;
  import rdg_pkg::*;

  `include "rdg_tb_util.svh"
  `include "rdg_slot_tracker.svh"
  `include "rdg_ingress_model.svh"
  `include "rdg_egress_model.svh"
  `include "rdg_data_slice_model.svh"
  `include "rdg_coverage.svh"
  typedef class rdg_share_model;
  typedef class rdg_plane_model;
  `include "rdg_apb_bfm.svh"
  `include "rdg_shape_model.svh"
  `include "rdg_mark_model.svh"
  `include "rdg_plane_model.svh"
  // A domain held by a running drain waits for its grant
  localparam int GRANT_HOLD = 1 << 30;
  localparam int IRQ_DRAIN_DONE = 7;
  localparam int IRQ_DRAIN_ABORT = 8;
  typedef class rdg_drain_model;
  `include "rdg_ref_model.svh"
  `include "rdg_drain_model.svh"
  `include "rdg_shape_regs.svh"
  `include "rdg_mark_regs.svh"
  `include "rdg_env.svh"
  `include "rdg_bank_fence.svh"
endpackage
