// Slot timer and multicast address manager
module eq_harness
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         slot_sync_i,
  input  arrival_t   [ NUM_INPUTS-1:0]                 arrival_i,
  input  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence_i,
  input  logic       [ NUM_INPUTS-1:0][   COUNT_W-1:0] mc_area_i,
  input  pick_t      [NUM_OUTPUTS-1:0]                 pick_i,
  input  mc_head_t   [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] mc_head_i,
  input  decision_t  [NUM_OUTPUTS-1:0]                 decision_i,
  input  dequeue_t   [NUM_OUTPUTS-1:0]                 dequeue_i,
  input  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_i,
  input  occ_query_t                                   occ_query_i,
  input  logic       [ NUM_INPUTS-1:0]                 immediate_i,
  input  mark_cfg_t  [NUM_OUTPUTS-1:0]                 mark_cfg_i,
  output mc_alloc_t  [ NUM_INPUTS-1:0]                 mc_alloc_o,
  output violation_t [ NUM_INPUTS-1:0]                 violation_o,
  output logic       [ NUM_INPUTS-1:0]                 fence_release_o,
  output logic       [ NUM_INPUTS-1:0]                 reinit_release_o,
  output logic       [ NUM_INPUTS-1:0]                 records_pending_o,
  output logic       [ NUM_INPUTS-1:0]                 fence_drop_o,
  output mc_record_t [NUM_OUTPUTS-1:0]                 mc_release_o,
  output logic       [   COUNT_W-1:0]                  mc_occupancy_o,
  output logic       [NUM_OUTPUTS-1:0]                 mc_backlog_o
);
  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;

  rdg_slot_timer u_timer (
    .clk_i(clk_i), .rst_ni(rst_ni), .slot_sync_i(slot_sync_i),
    .phase_o(phase), .aligned_o(aligned), .phase_error_o()
  );

  rdg_mcam u_unit (
    .clk_i(clk_i), .rst_ni(rst_ni), .phase_i(phase), .aligned_i(aligned),
    .arrival_i(arrival_i), .fence_i(fence_i), .mc_area_i(mc_area_i), .pick_i(pick_i),
    .mc_head_i(mc_head_i), .decision_i(decision_i), .dequeue_i(dequeue_i),
    .reinit_i(reinit_i), .occ_query_i(occ_query_i), .immediate_i(immediate_i),
    .mark_cfg_i(mark_cfg_i), .mc_alloc_o(mc_alloc_o), .violation_o(violation_o),
    .fence_release_o(fence_release_o), .reinit_release_o(reinit_release_o),
    .records_pending_o(records_pending_o), .fence_drop_o(fence_drop_o),
    .mc_release_o(mc_release_o), .mc_occupancy_o(mc_occupancy_o), .mc_backlog_o(mc_backlog_o)
  );
endmodule
