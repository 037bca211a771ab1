// One crosspoint control engine: all input rows by the outputs of one group
//
// The units hand fixed records to each other in fixed slot phases, so this
// top is wiring only.
`include "rdg_assert.svh"

module rdg_cicq
  import rdg_pkg::*;
  import rdg_qm_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_csr_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic            [GROUP_W-1:0]          group_id_i,
  input  logic                                   slot_sync_i,
  input  logic            [NUM_INPUTS-1:0]       hdr_valid_i,
  input  cell_header_t    [NUM_INPUTS-1:0]       hdr_i,
  input  egress_field_t   [NUM_INPUTS-1:0]       egress_field_i,
  output store_cmd_t      [NUM_INPUTS-1:0]       store_cmd_o,
  output retrieve_cmd_t   [NUM_OUTPUTS-1:0]      retrieve_cmd_o,
  output logic            [NUM_OUTPUTS-1:0]      egress_valid_o,
  output egress_header_t  [NUM_OUTPUTS-1:0]      egress_hdr_o,
  output xch_bus_t                               xch_o,
  input  xch_bus_t        [XCH_PEERS-1:0]        xch_i,
  input  logic            [APB_ADDR_W-1:0]       paddr_i,
  input  logic                                   psel_i,
  input  logic                                   penable_i,
  input  logic                                   pwrite_i,
  input  logic            [31:0]                 pwdata_i,
  input  logic            [3:0]                  pstrb_i,
  input  logic            [2:0]                  pprot_i,
  output logic            [31:0]                 prdata_o,
  output logic                                   pready_o,
  output logic                                   pslverr_o,
  output logic                                   irq_o
);

  // Slot timing
  logic [SLOT_CYCLES-1:0] phase;
  logic [SLOT_CYCLES-1:0] phase_next;
  logic aligned;
  logic aligned_next;
  logic phase_error;

  // Configuration
  logic [NUM_INPUTS-1:0] input_enable;
  logic [NUM_OUTPUTS-1:0] output_enable;
  logic [NUM_OUTPUTS-1:0] subport_mode;
  port_mode_e [NUM_OUTPUTS-1:0] port_mode;
  logic [REFRESH_PERIOD_W-1:0] refresh_period;
  logic [DRAIN_TIME_W-1:0] drain_time;
  logic [rdg_drain_pkg::DRAIN_TIMEOUT_W-1:0] drain_timeout;
  logic scrub_enable;
  inject_t err_inject;
  logic [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area;
  logic [NUM_INPUTS-1:0][LIMIT_W-1:0] mc_limit;
  logic [NUM_OUTPUTS-1:0][LIMIT_W-1:0] uc_limit;
  logic [NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0] eg_limit;
  logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0] class_mode;
  logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][WEIGHT_W-1:0] class_min_bw;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][WEIGHT_W-1:0] wrr_weight;
  shape_cfg_t [NUM_OUTPUTS-1:0][NUM_BUCKETS-1:0] shape_cfg;
  mark_cfg_t [NUM_OUTPUTS-1:0] mark_cfg;
  share_cfg_t [NUM_OUTPUTS-1:0] share_cfg;
  logic [NUM_OUTPUTS-1:0] share_pending;
  logic [RECALL_IDLE_W-1:0] recall_idle;
  logic recall_idle_write;

  // Arrival path
  arrival_t [NUM_INPUTS-1:0] arrival;
  logic [NUM_INPUTS-1:0] rx_immediate;
  egress_report_t [NUM_OUTPUTS-1:0] egress_report;
  logic [NUM_INPUTS-1:0] crc_error;
  logic [NUM_INPUTS-1:0] disabled_input;
  logic [NUM_INPUTS-1:0] disabled_output;
  logic [NUM_INPUTS-1:0] malformed;
  logic [NUM_INPUTS-1:0] mc_empty;
  logic [NUM_OUTPUTS-1:0] ecf_error;
  logic [NUM_INPUTS-1:0] plane_left;
  logic all_left;
  mc_alloc_t [NUM_INPUTS-1:0] mc_alloc;
  violation_t [NUM_INPUTS-1:0] mc_violation;
  logic [NUM_INPUTS-1:0] fence_release;
  logic [NUM_INPUTS-1:0] reinit_release;
  logic [NUM_INPUTS-1:0] records_pending;
  logic [NUM_INPUTS-1:0] mc_fence_drop;
  mc_record_t [NUM_OUTPUTS-1:0] mc_release;

  // Queue manager
  logic init_done;
  logic inject_done;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence;
  store_cmd_t [NUM_INPUTS-1:0] store;
  dequeue_t [NUM_OUTPUTS-1:0] dequeue;
  logic [NUM_INPUTS-1:0] accepted;
  violation_t [NUM_INPUTS-1:0] uc_violation;
  violation_t [NUM_INPUTS-1:0] violation;
  logic [NUM_INPUTS-1:0] uc_fence_drop;
  logic [NUM_BANKS-1:0] ram_single;
  ram_error_t [NUM_BANKS-1:0] ram_double;
  logic [NUM_BANKS-1:0][COUNT_W+1:0] cells_lost;
  logic [NUM_SUBPORTS-1:0][COUNT_W-1:0] uc_occupancy;
  share_flags_t [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] share_flags;
  recall_t recall_offer;

  // Departure path and credits
  pick_t [NUM_OUTPUTS-1:0] pick;
  mc_head_t [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] mc_head;
  decision_t [NUM_OUTPUTS-1:0] decision;
  decision_t [NUM_OUTPUTS-1:0][NUM_BANK_GROUPS-1:0] bank_decision;
  logic [NUM_OUTPUTS-1:0] context_parity;
  logic [NUM_OUTPUTS-1:0] context_inject_done;
  logic [NUM_OUTPUTS-1:0][NUM_AREAS-1:0] area_credit;
  logic [NUM_OUTPUTS-1:0] egress_overflow;
  logic [NUM_OUTPUTS-1:0] departure;
  logic [NUM_OUTPUTS-1:0] shaped;
  logic [NUM_OUTPUTS-1:0] mc_backlog;
  logic [NUM_OUTPUTS-1:0] marked;
  xch_records_t own_records;
  xch_records_t [NUM_GROUPS-1:0] records;
  credit_update_t [NUM_OUTPUTS-1:0] credit_update;
  logic grant_busy;
  logic [NUM_INPUTS-1:0][NUM_OUTPUTS*NUM_SUBPORTS:0] granted;
  logic [XCH_ERROR_W-1:0] xch_single;
  logic [XCH_ERROR_W-1:0] xch_double;
  occ_query_t occ_query;
  logic [COUNT_W-1:0] mc_occupancy;
  logic [NUM_OUTPUTS-1:0] loan;
  logic [NUM_OUTPUTS-1:0] take_back;
  logic [NUM_OUTPUTS-1:0] drained;

  // Drain sequencer
  drain_req_t drain_req;
  drain_req_t drain_apply;
  logic drain_done;
  logic drain_abort;
  logic drain_busy;
  logic drain_aborted;
  logic [rdg_drain_pkg::DRAIN_COUNT_W-1:0] drain_queued;
  logic drain_resync_pending;
  logic drain_queue_full;
  drain_scope_t revoke;
  drain_scope_t regrant;
  logic [NUM_OUTPUTS-1:0] ecrd_reload;
  logic [NUM_OUTPUTS-1:0] uc_idle;
  logic [NUM_OUTPUTS-1:0] flush;
  logic [NUM_OUTPUTS-1:0] context_clear;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit;
  logic recall_taken;
  logic [NUM_OUTPUTS-1:0] recall_started;

  rdg_slot_timer u_slot_timer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slot_sync_i   (slot_sync_i),
    .phase_o       (phase),
    .phase_next_o  (phase_next),
    .aligned_o     (aligned),
    .aligned_next_o(aligned_next),
    .phase_error_o (phase_error)
  );

  rdg_csr u_csr (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .group_id_i        (group_id_i),
    .phase_i           (phase),
    .aligned_i         (aligned),
    .paddr_i           (paddr_i),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .prdata_o          (prdata_o),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .irq_o             (irq_o),
    .crc_error_i       (crc_error),
    .disabled_input_i  (disabled_input),
    .disabled_output_i (disabled_output),
    .malformed_i       (malformed),
    .mc_empty_i        (mc_empty),
    .ecf_error_i       (ecf_error),
    .violation_i       (violation),
    .fence_drop_i      (uc_fence_drop | mc_fence_drop),
    .accepted_i        (accepted),
    .departure_i       (departure),
    .egress_overflow_i (egress_overflow),
    .ram_single_i      (ram_single),
    .ram_double_i      (ram_double),
    .xch_single_i      (xch_single),
    .xch_double_i      (xch_double),
    .slot_phase_error_i(phase_error),
    .cells_lost_i      (cells_lost),
    .drain_done_i      (drain_done),
    .drain_abort_i     (drain_abort),
    .err_inject_done_i (inject_done || |context_inject_done),
    .context_parity_i  (context_parity),
    .shaped_i          (shaped),
    .marked_i          (marked),
    .loan_i            (loan),
    .take_i            (take_back),
    .recall_i          (recall_started),
    .plane_left_i      (plane_left),
    .drained_i         (drained),
    .drain_req_o       (drain_req),
    .drain_apply_i     (drain_apply),
    .drain_busy_i      (drain_busy),
    .drain_aborted_i   (drain_aborted),
    .drain_queued_i    (drain_queued),
    .drain_resync_pending_i(drain_resync_pending),
    .drain_queue_full_i(drain_queue_full),
    .init_done_i       (init_done),
    .grant_busy_i      (grant_busy),
    .fence_i           (fence),
    .input_enable_o    (input_enable),
    .output_enable_o   (output_enable),
    .subport_mode_o    (subport_mode),
    .refresh_period_o  (refresh_period),
    .drain_time_o      (drain_time),
    .drain_timeout_o   (drain_timeout),
    .scrub_enable_o    (scrub_enable),
    .err_inject_o      (err_inject),
    .mc_area_o         (mc_area),
    .mc_limit_o        (mc_limit),
    .uc_limit_o        (uc_limit),
    .eg_limit_o        (eg_limit),
    .class_mode_o      (class_mode),
    .class_min_bw_o    (class_min_bw),
    .wrr_weight_o      (wrr_weight),
    .shape_cfg_o       (shape_cfg),
    .mark_cfg_o        (mark_cfg),
    .share_cfg_o       (share_cfg),
    .share_pending_o   (share_pending),
    .recall_idle_o     (recall_idle),
    .recall_idle_write_o(recall_idle_write)
  );

  always_comb begin
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      port_mode[o] = port_mode_e'(subport_mode[o]);
    end
  end

  rdg_hdr_rx u_hdr_rx (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .group_id_i       (group_id_i),
    .phase_i          (phase),
    .aligned_i        (aligned),
    .init_done_i      (init_done),
    .hdr_valid_i      (hdr_valid_i),
    .hdr_i            (hdr_i),
    .egress_field_i   (egress_field_i),
    .input_enable_i   (input_enable),
    .output_enable_i  (output_enable & ~flush),
    .subport_mode_i   (subport_mode),
    .granted_i        (granted),
    .arrival_o        (arrival),
    .immediate_o      (rx_immediate),
    .egress_report_o  (egress_report),
    .crc_error_o      (crc_error),
    .disabled_input_o (disabled_input),
    .disabled_output_o(disabled_output),
    .malformed_o      (malformed),
    .mc_empty_o       (mc_empty),
    .ecf_error_o      (ecf_error),
    .left_o           (plane_left),
    .all_left_o       (all_left)
  );

  rdg_mcam u_mcam (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .phase_i         (phase),
    .aligned_i       (aligned),
    .arrival_i       (arrival),
    .fence_i         (fence),
    .mc_area_i       (mc_area),
    .mark_cfg_i      (mark_cfg),
    .pick_i          (pick),
    .mc_head_i       (mc_head),
    .decision_i      (decision),
    .dequeue_i       (dequeue),
    .reinit_i        (reinit),
    .occ_query_i     (occ_query),
    .immediate_i     (rx_immediate),
    .mc_alloc_o      (mc_alloc),
    .violation_o     (mc_violation),
    .fence_release_o (fence_release),
    .reinit_release_o(reinit_release),
    .records_pending_o(records_pending),
    .fence_drop_o    (mc_fence_drop),
    .mc_release_o    (mc_release),
    .mc_occupancy_o  (mc_occupancy),
    .mc_backlog_o    (mc_backlog)
  );

  rdg_qm u_qm (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .phase_i       (phase),
    .phase_next_i  (phase_next),
    .aligned_i     (aligned),
    .aligned_next_i(aligned_next),
    .arrival_i     (arrival),
    .mc_alloc_i    (mc_alloc),
    .subport_mode_i(port_mode),
    .mc_area_i     (mc_area),
    .mark_cfg_i    (mark_cfg),
    .decision_i    (bank_decision),
    .pick_i        (pick),
    .reinit_i      (reinit),
    .scrub_enable_i(scrub_enable),
    .occ_query_i   (occ_query),
    .share_cfg_i   (share_cfg),
    .uc_limit_i    (uc_limit),
    .recall_idle_i (recall_idle),
    .recall_idle_write_i(recall_idle_write),
    .ctrl_i        (own_records.ctrl),
    .recall_taken_i(recall_taken),
    .inject_i      (err_inject),
    .inject_done_o (inject_done),
    .init_done_o   (init_done),
    .nonempty_o    (nonempty),
    .fence_o       (fence),
    .store_o       (store),
    .dequeue_o     (dequeue),
    .mc_head_o     (mc_head),
    .accepted_o    (accepted),
    .violation_o   (uc_violation),
    .fence_drop_o  (uc_fence_drop),
    .ram_single_o  (ram_single),
    .ram_double_o  (ram_double),
    .cells_lost_o  (cells_lost),
    .uc_occupancy_o(uc_occupancy),
    .share_flags_o (share_flags),
    .recall_o      (recall_offer)
  );

  // Violations of one row come from one manager per slot
  always_comb begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      violation[i] = uc_violation[i].valid ? uc_violation[i] : mc_violation[i];
    end
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : gen_output
    rdg_oarb #(
      .OUTPUT_INDEX(o)
    ) u_oarb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase),
      .aligned_i      (aligned),
      .output_enable_i(output_enable[o]),
      .subport_mode_i (port_mode[o]),
      .nonempty_i     (nonempty[o]),
      .fence_i        (fence[o]),
      .share_flags_i  (share_flags[o]),
      .all_left_i     (all_left),
      .area_credit_i  (area_credit[o]),
      .weight_i       (wrr_weight[o]),
      .class_mode_i   (class_mode[o]),
      .class_min_bw_i (class_min_bw[o]),
      .flush_i        (flush[o]),
      .clear_i        (context_clear[o]),
      .inject_i       (err_inject),
      .shape_i        (shape_cfg[o]),
      .mark_cfg_i     (mark_cfg[o]),
      .inject_done_o  (context_inject_done[o]),
      .context_parity_o(context_parity[o]),
      .shaped_o       (shaped[o]),
      .pick_o         (pick[o]),
      .decision_o     (decision[o]),
      .bank_decision_o(bank_decision[o]),
      .drained_o      (drained[o])
    );

    // A flushed cell gets no retrieve command, so it is no departure
    assign departure[o] = dequeue[o].valid && !dequeue[o].discard;
  end

  rdg_ecrd u_ecrd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_i        (phase),
    .aligned_i      (aligned),
    .output_enable_i(output_enable),
    .subport_mode_i (port_mode),
    .limit_i        (eg_limit),
    .report_i       (egress_report),
    .decision_i     (decision),
    .dequeue_i      (dequeue),
    .reload_i       (ecrd_reload),
    .area_credit_o  (area_credit),
    .uc_idle_o      (uc_idle),
    .overflow_o     (egress_overflow)
  );

  rdg_drain u_drain (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .group_id_i      (group_id_i),
    .phase_i         (phase),
    .aligned_i       (aligned),
    .req_i           (drain_req),
    .crc_error_i     (crc_error),
    .input_enable_i  (input_enable),
    .output_enable_i (output_enable),
    .subport_mode_i  (subport_mode),
    .mc_area_i       (mc_area),
    .drain_time_i    (drain_time),
    .drain_timeout_i (drain_timeout),
    .nonempty_i      (nonempty),
    .fence_i         (fence),
    .uc_idle_i       (uc_idle),
    .grant_busy_i    (grant_busy),
    .records_pending_i(records_pending),
    .recall_i        (recall_offer),
    .share_pending_i (share_pending),
    .recall_taken_o  (recall_taken),
    .recall_o        (recall_started),
    .revoke_o        (revoke),
    .grant_o         (regrant),
    .apply_o         (drain_apply),
    .reload_o        (ecrd_reload),
    .clear_o         (context_clear),
    .flush_o         (flush),
    .reinit_o        (reinit),
    .done_o          (drain_done),
    .abort_o         (drain_abort),
    .busy_o          (drain_busy),
    .aborted_o       (drain_aborted),
    .queued_o        (drain_queued),
    .resync_pending_o(drain_resync_pending),
    .full_o          (drain_queue_full)
  );

  rdg_dsc u_dsc (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .phase_i       (phase),
    .aligned_i     (aligned),
    .store_i       (store),
    .dequeue_i     (dequeue),
    .store_cmd_o   (store_cmd_o),
    .retrieve_cmd_o(retrieve_cmd_o)
  );

  rdg_icrd u_icrd (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .group_id_i      (group_id_i),
    .phase_i         (phase),
    .aligned_i       (aligned),
    .init_done_i     (init_done),
    .input_enable_i  (input_enable),
    .output_enable_i (output_enable),
    .subport_mode_i  (subport_mode),
    .mc_area_i       (mc_area),
    .uc_limit_i      (uc_limit),
    .mc_limit_i      (mc_limit),
    .share_cfg_i     (share_cfg),
    .drain_time_i    (drain_time),
    .refresh_period_i(refresh_period),
    .decision_i      (decision),
    .mc_release_i    (mc_release),
    .immediate_i     (rx_immediate | fence_release | reinit_release),
    .revoke_i        (revoke),
    .grant_i         (regrant),
    .occ_query_o     (occ_query),
    .uc_occupancy_i  (uc_occupancy),
    .mc_occupancy_i  (mc_occupancy),
    .records_o       (own_records),
    .records_i       (records),
    .credit_update_o (credit_update),
    .granted_o       (granted),
    .grant_busy_o    (grant_busy),
    .loan_o          (loan),
    .take_o          (take_back)
  );

  rdg_fcx u_fcx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .phase_i       (phase),
    .aligned_i     (aligned),
    .records_i     (own_records),
    .xch_o         (xch_o),
    .xch_i         (xch_i),
    .records_o     (records),
    .single_error_o(xch_single),
    .double_error_o(xch_double)
  );

  rdg_ehb u_ehb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_i        (phase),
    .aligned_i      (aligned),
    .dequeue_i      (dequeue),
    .mark_cfg_i     (mark_cfg),
    .mc_backlog_i   (mc_backlog),
    .credit_update_i(credit_update),
    .drained_i      (drained),
    .egress_valid_o (egress_valid_o),
    .egress_hdr_o   (egress_hdr_o),
    .marked_o       (marked)
  );

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : gen_row_check
    `RDG_ASSERT(a_one_violation_source,
                !(uc_violation[i].valid && mc_violation[i].valid), clk_i, rst_ni)
  end

endmodule
