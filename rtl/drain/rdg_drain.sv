// Drain sequencer
//
// Requests from DRAIN_REQ and resyncs raised by header CRC errors wait in
// rdg_drain_queue. rdg_drain_seq runs one at a time through revoke, wait, empty check,
// apply and grant, taking turns with the recalls that the queue manager offers, and
// rdg_drain_empty reduces the queue flags of the covered row and column for its check.

`include "rdg_assert.svh"

module rdg_drain
  import rdg_pkg::*;
  import rdg_drain_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [GROUP_W-1:0] group_id_i,
    input logic [SLOT_CYCLES-1:0] phase_i,
    input logic aligned_i,
    input drain_req_t req_i,
    input logic [NUM_INPUTS-1:0] crc_error_i,
    input logic [NUM_INPUTS-1:0] input_enable_i,
    input logic [NUM_OUTPUTS-1:0] output_enable_i,
    input logic [NUM_OUTPUTS-1:0] subport_mode_i,
    input logic [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_i,
    input logic [rdg_icrd_pkg::DRAIN_TIME_W-1:0] drain_time_i,
    input logic [DRAIN_TIMEOUT_W-1:0] drain_timeout_i,
    input logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence_i,
    input logic [NUM_OUTPUTS-1:0] uc_idle_i,
    input logic grant_busy_i,
    input logic [NUM_INPUTS-1:0] records_pending_i,
    input recall_t recall_i,
    input logic [NUM_OUTPUTS-1:0] share_pending_i,
    output logic recall_taken_o,
    output logic [NUM_OUTPUTS-1:0] recall_o,
    output drain_scope_t revoke_o,
    output drain_scope_t grant_o,
    output drain_req_t apply_o,
    output logic [NUM_OUTPUTS-1:0] reload_o,
    output logic [NUM_OUTPUTS-1:0] clear_o,
    output logic [NUM_OUTPUTS-1:0] flush_o,
    output logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_o,
    output logic done_o,
    output logic abort_o,
    output logic busy_o,
    output logic aborted_o,
    output logic [DRAIN_COUNT_W-1:0] queued_o,
    output logic resync_pending_o,
    output logic full_o
);

  logic                        hw_valid;
  logic       [   INPUT_W-1:0] hw_row;
  drain_req_t                  sw_request;
  logic                        pop_hw;
  logic                        pop_sw;
  logic                        restore_hw;
  logic                        held;
  logic       [DRAIN_COUNT_W-1:0] fifo_count;
  logic                        fifo_full;
  logic       [NUM_INPUTS-1:0] suppress;
  logic                        row_cover;
  logic       [   INPUT_W-1:0] row;
  logic                        column_cover;
  logic                        column_uc_only;
  logic       [  OUTPUT_W-1:0] column;
  logic                        pass;

  rdg_drain_queue u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (req_i),
      .crc_error_i(crc_error_i),
      .suppress_i (suppress),
      .pop_hw_i   (pop_hw),
      .pop_sw_i   (pop_sw),
      .restore_hw_i(restore_hw),
      .hw_valid_o (hw_valid),
      .hw_row_o   (hw_row),
      .sw_o       (sw_request),
      .count_o    (fifo_count),
      .full_o     (fifo_full),
      .pending_o  (resync_pending_o)
  );

  rdg_drain_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .group_id_i      (group_id_i),
      .phase_i         (phase_i),
      .aligned_i       (aligned_i),
      .input_enable_i  (input_enable_i),
      .output_enable_i (output_enable_i),
      .subport_mode_i  (subport_mode_i),
      .mc_area_i       (mc_area_i),
      .drain_time_i    (drain_time_i),
      .drain_timeout_i (drain_timeout_i),
      .hw_valid_i      (hw_valid),
      .hw_row_i        (hw_row),
      .sw_i            (sw_request),
      .recall_i        (recall_i),
      .share_pending_i (share_pending_i),
      .pop_hw_o        (pop_hw),
      .pop_sw_o        (pop_sw),
      .restore_hw_o    (restore_hw),
      .held_o          (held),
      .recall_taken_o  (recall_taken_o),
      .recall_o        (recall_o),
      .suppress_o      (suppress),
      .row_cover_o     (row_cover),
      .row_o           (row),
      .column_cover_o  (column_cover),
      .column_uc_only_o(column_uc_only),
      .column_o        (column),
      .pass_i          (pass),
      .fence_i         (fence_i),
      .grant_busy_i    (grant_busy_i),
      .records_pending_i(records_pending_i),
      .revoke_o        (revoke_o),
      .grant_o         (grant_o),
      .apply_o         (apply_o),
      .reload_o        (reload_o),
      .clear_o         (clear_o),
      .flush_o         (flush_o),
      .reinit_o        (reinit_o),
      .done_o          (done_o),
      .abort_o         (abort_o),
      .busy_o          (busy_o),
      .aborted_o       (aborted_o)
  );

  rdg_drain_empty u_empty (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_i),
      .nonempty_i      (nonempty_i),
      .fence_i         (fence_i),
      .uc_idle_i       (uc_idle_i),
      .row_cover_i     (row_cover),
      .row_i           (row),
      .column_cover_i  (column_cover),
      .column_uc_only_i(column_uc_only),
      .column_i        (column),
      .pass_o          (pass)
  );

  // A request that a recall handed back still counts as queued. A DRAIN_REQ write in a
  // waiting clock before that phase 0 can find the queue one short of full, so the count
  // may pass the depth by one.
  assign queued_o = fifo_count + DRAIN_COUNT_W'(held);
  assign full_o   = fifo_full || queued_o >= DRAIN_COUNT_W'(DRAIN_QUEUE_DEPTH);

  // Assertions
  `RDG_ASSERT(a_records_only_aligned,
              !aligned_i |-> !(revoke_o.valid || grant_o.valid || apply_o.valid || done_o), clk_i,
              rst_ni)
  // The sequencer's late resync guard needs header CRC errors in phase 7 only
  `RDG_ASSERT(a_crc_in_phase7, crc_error_i != '0 |-> phase_i[SLOT_CYCLES-1], clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_request_known, req_i.valid, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_request_fields_known, req_i, req_i.valid, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_recall_known, recall_i.valid, aligned_i && phase_i[0], clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_count_room, DRAIN_QUEUE_DEPTH + 1 < (1 << DRAIN_COUNT_W))

endmodule
