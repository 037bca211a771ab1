// Slot timer and one queue bank
module eq_harness
  import rdg_pkg::*;
(
  input  logic                                                        clk_i,
  input  logic                                                        rst_ni,
  input  logic                                                        slot_sync_i,
  input  arrival_t   [  BANK_ROWS-1:0]                                arrival_i,
  input  mc_alloc_t  [  BANK_ROWS-1:0]                                mc_alloc_i,
  input  port_mode_e                                                  subport_mode_i,
  input  logic       [  BANK_ROWS-1:0][     COUNT_W-1:0]              mc_area_i,
  input  decision_t                                                   decision_i,
  input  pick_t                                                       pick_i,
  input  mark_cfg_t                                                   mark_cfg_i,
  input  logic       [  BANK_ROWS-1:0]                                reinit_i,
  input  share_cfg_t                                                  share_cfg_i,
  input  logic       [    LIMIT_W-1:0]                                uc_limit_i,
  input  ctrl_record_t                                                ctrl_i,
  input  logic                                                        look_i,
  input  logic                                                        scrub_enable_i,
  input  inject_t                                                     inject_i,
  output logic                                                        inject_done_o,
  output logic                                                        init_done_o,
  output logic       [  BANK_ROWS-1:0][   XP_QUEUES-1:0]              nonempty_o,
  output logic       [  BANK_ROWS-1:0]                                fence_o,
  output logic       [  BANK_ROWS-1:0]                                enqueue_o,
  output logic       [  BANK_ROWS-1:0][      ADDR_W-1:0]              enqueue_addr_o,
  output logic       [  BANK_ROWS-1:0]                                violation_o,
  output logic       [  BANK_ROWS-1:0][      AREA_W-1:0]              violation_area_o,
  output logic       [  BANK_ROWS-1:0]                                fence_drop_o,
  output dequeue_t                                                    dequeue_o,
  output mc_head_t   [  BANK_ROWS-1:0]                                mc_head_o,
  output logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_count_o,
  output logic                                                        ram_single_o,
  output ram_error_t                                                  ram_double_o,
  output logic       [    COUNT_W+1:0]                                cells_lost_o,
  output share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              share_flags_o,
  output logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_mark_o,
  output logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_clear_o
);
  logic [SLOT_CYCLES-1:0] phase;
  logic [SLOT_CYCLES-1:0] phase_next;
  logic aligned;
  logic aligned_next;

  rdg_slot_timer u_timer (
    .clk_i(clk_i), .rst_ni(rst_ni), .slot_sync_i(slot_sync_i),
    .phase_o(phase), .phase_next_o(phase_next), .aligned_o(aligned),
    .aligned_next_o(aligned_next), .phase_error_o()
  );

  rdg_qm_bank u_unit (
    .clk_i(clk_i), .rst_ni(rst_ni), .phase_i(phase), .phase_next_i(phase_next),
    .aligned_i(aligned), .aligned_next_i(aligned_next),
    .arrival_i(arrival_i), .mc_alloc_i(mc_alloc_i), .subport_mode_i(subport_mode_i),
    .mc_area_i(mc_area_i), .decision_i(decision_i), .pick_i(pick_i), .mark_cfg_i(mark_cfg_i),
    .reinit_i(reinit_i), .share_cfg_i(share_cfg_i), .uc_limit_i(uc_limit_i), .ctrl_i(ctrl_i),
    .look_i(look_i), .scrub_enable_i(scrub_enable_i), .inject_i(inject_i),
    .inject_done_o(inject_done_o), .init_done_o(init_done_o), .nonempty_o(nonempty_o),
    .fence_o(fence_o), .enqueue_o(enqueue_o), .enqueue_addr_o(enqueue_addr_o),
    .violation_o(violation_o), .violation_area_o(violation_area_o),
    .fence_drop_o(fence_drop_o), .dequeue_o(dequeue_o), .mc_head_o(mc_head_o),
    .area_count_o(area_count_o), .ram_single_o(ram_single_o), .ram_double_o(ram_double_o),
    .cells_lost_o(cells_lost_o), .share_flags_o(share_flags_o), .recall_mark_o(recall_mark_o),
    .recall_clear_o(recall_clear_o)
  );
endmodule
