// Proof harness of the drain sequencer: free requests, CRC errors, queue flags and waiting
// clocks, the live settings as the registers apply them, an ingress credit manager that is
// busy for at most GrantSlots slots after a grant set, and no reinit release records pending

module formal_drain
  import rdg_pkg::*;
  import rdg_drain_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  slot_sync_i,
    input drain_req_t                                            req_i,
    input logic       [ NUM_INPUTS-1:0]                          crc_error_i,
    input logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]          fence_i,
    input logic       [NUM_OUTPUTS-1:0]                          uc_idle_i,
    input logic                                                  grant_busy_i,
    input recall_t                                               recall_i,
    input logic       [NUM_OUTPUTS-1:0]                          share_pending_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;
  localparam int unsigned GrantSlots = 2;

  // Reset in the first clock only, then aligned from phase 0. After phase 7 the slot may
  // wait any number of clocks with no phase active, as a strobe out of phase makes it.
  // The time bound needs 15 slots, which the bounded task cannot reach with free waits in
  // its time, so that task has none.
  logic first_q = 1'b1;
  logic rst_n;
  logic stretch;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = !first_q;

`ifdef FORMAL_PHASES_IN_ORDER
  assign stretch = 1'b0;
`else
  assign stretch = slot_sync_i;
`endif

  logic [PHASE_W-1:0] phase_count_q;
  logic waiting_q;
  logic [SLOT_CYCLES-1:0] phase;
  logic boundary;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      phase_count_q <= '0;
      waiting_q <= 1'b0;
    end else if (waiting_q || phase_count_q == PHASE_W'(LastPhase)) begin
      phase_count_q <= '0;
      waiting_q <= stretch;
    end else begin
      phase_count_q <= phase_count_q + PHASE_W'(1);
    end
  end

  assign phase = waiting_q ? '0 : SLOT_CYCLES'(1) << phase_count_q;
  assign boundary = rst_n && phase[LastPhase];

  // Settings held for the whole run
  logic [GROUP_W-1:0] group_id;
  logic [rdg_icrd_pkg::DRAIN_TIME_W-1:0] drain_time;
  logic [DRAIN_TIMEOUT_W-1:0] drain_timeout;

  always_ff @(posedge clk_i) begin
    group_id <= group_id;
    drain_time <= drain_time;
    drain_timeout <= drain_timeout;
  end

  // Live settings from any start, changed by applied requests at phase 0
  logic [NUM_INPUTS-1:0] input_enable_q;
  logic [NUM_OUTPUTS-1:0] output_enable_q;
  logic [NUM_OUTPUTS-1:0] subport_mode_q;
  logic [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_q;
  drain_req_t apply;

  always_ff @(posedge clk_i) begin
    if (apply.valid) begin
      unique case (apply.op)
        DRAIN_MODE: begin
          if (GROUP_W'(apply.port >> OUTPUT_W) == group_id) begin
            subport_mode_q[OUTPUT_W'(apply.port)] <= apply.value[0];
          end
        end
        DRAIN_RESIZE: begin
          if (32'(apply.port) < NUM_INPUTS) mc_area_q[INPUT_W'(apply.port)] <= COUNT_W'(apply.value);
        end
        DRAIN_ENABLE: begin
          if (32'(apply.port) < NUM_INPUTS) input_enable_q[INPUT_W'(apply.port)] <= apply.value[0];
          if (GROUP_W'(apply.port >> OUTPUT_W) == group_id) begin
            output_enable_q[OUTPUT_W'(apply.port)] <= apply.value[0];
          end
        end
        default: ;
      endcase
    end
  end

  logic busy;
  logic done;
  logic [DRAIN_COUNT_W-1:0] queued;
  logic resync_pending;
  logic full;
  drain_scope_t revoke;
  drain_scope_t grant_set;
  logic [NUM_OUTPUTS-1:0] reload;
  logic [NUM_OUTPUTS-1:0] clear;
  logic abort;
  logic [NUM_OUTPUTS-1:0] flush;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit;
  drain_req_t accepted;
  logic grant_busy;
  recall_t recall_offer;
  logic recall_taken;
  logic [NUM_OUTPUTS-1:0] recall_started;

  // Recall offers come from a register and are valid during phase 0 only
  always_comb begin
    recall_offer = recall_i;
    recall_offer.valid = recall_i.valid && phase[0];
  end

  // DRAIN_REQ takes only valid requests, and none while the queue is full
  always_comb begin
    accepted = req_i;
    accepted.valid = req_i.valid && !full && req_i.op inside {DRAIN_MODE, DRAIN_RESIZE, DRAIN_ENABLE, DRAIN_RESYNC}
                  && 32'(req_i.port) < NUM_PORTS
                  && !(req_i.op == DRAIN_RESIZE && 32'(req_i.value) > MC_AREA_MAX);
  end

  rdg_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .group_id_i      (group_id),
      .phase_i         (phase),
      .aligned_i       (1'b1),
      .req_i           (accepted),
      .crc_error_i     (phase[LastPhase] ? crc_error_i : '0),
      .input_enable_i  (input_enable_q),
      .output_enable_i (output_enable_q),
      .subport_mode_i  (subport_mode_q),
      .mc_area_i       (mc_area_q),
      .drain_time_i    (drain_time),
      .drain_timeout_i (drain_timeout),
      .nonempty_i      (nonempty_i),
      .fence_i         (fence_i),
      .uc_idle_i       (uc_idle_i),
      .grant_busy_i    (grant_busy),
      .records_pending_i('0),
      .recall_i        (recall_offer),
      .share_pending_i (share_pending_i),
      .recall_taken_o  (recall_taken),
      .recall_o        (recall_started),
      .revoke_o        (revoke),
      .grant_o         (grant_set),
      .apply_o         (apply),
      .reload_o        (reload),
      .clear_o         (clear),
      .flush_o         (flush),
      .reinit_o        (reinit),
      .done_o          (done),
      .abort_o         (abort),
      .busy_o          (busy),
      .aborted_o       (),
      .queued_o        (queued),
      .resync_pending_o(resync_pending),
      .full_o          (full)
  );

  // Grants outstanding for at most GrantSlots slot ends after a grant set
  logic [1:0] grant_left_q;

  always_ff @(posedge clk_i) begin
    if (first_q) grant_left_q <= '0;
    else if (grant_set.valid) grant_left_q <= 2'(GrantSlots);
    else if (boundary && grant_left_q != '0) grant_left_q <= grant_left_q - 2'd1;
  end

  assign grant_busy = grant_busy_i && (grant_left_q != '0 || grant_set.valid);

  rdg_drain_props #(
      .SLOT_COUNT_W(6)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (1'b1),
      .drain_time_i   (drain_time),
      .drain_timeout_i(drain_timeout),
      .grant_slots_i  (6'(GrantSlots)),
      .busy_i         (busy),
      .finishing_i    (u_drain.u_seq.finishing),
      .work_i         (queued != '0 || resync_pending),
      .op_i           (u_drain.u_seq.op_q),
      .row_i          (u_drain.u_seq.row_q),
      .column_i       (u_drain.u_seq.column_q),
      .cover_row_i    (u_drain.u_seq.cover_row_q),
      .cover_column_i (u_drain.u_seq.cover_column_q),
      .recall_offer_i (recall_offer),
      .recall_taken_i (recall_taken),
      .revoke_i       (revoke),
      .grant_i        (grant_set),
      .flush_i        (flush),
      .reinit_i       (reinit)
  );

  // Environment
  always_comb begin
    assume (drain_time <= 20'd2);
    assume (drain_timeout <= 24'd3);
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      assume (mc_area_q[row] <= COUNT_W'(MC_AREA_MAX));
    end
  end

  // Phase 0 records only in the first phase 0 after a boundary, flush changes only in the
  // clock after a boundary, and one reinit per apply, in a phase 7 clock
  logic boundary_q;
  logic after_boundary_q;
  logic waited_q;
  logic reinit_q;
  logic [NUM_OUTPUTS-1:0] flush_q;
  logic reinit_seen_q;
  logic records;

  always_ff @(posedge clk_i) begin
    boundary_q <= boundary;
    reinit_q <= reinit != '0;
    flush_q <= flush;
    if (first_q || phase[0]) after_boundary_q <= 1'b0;
    else if (boundary) after_boundary_q <= 1'b1;
    if (first_q || boundary) waited_q <= 1'b0;
    else if (phase == '0) waited_q <= 1'b1;
    if (first_q || boundary) reinit_seen_q <= 1'b0;
    else if (reinit != '0) reinit_seen_q <= 1'b1;
  end

  assign records = revoke.valid || grant_set.valid || apply.valid || reload != '0 || clear != '0 ||
      abort;

  a_records_after_boundary : assert property (@(posedge clk_i) !rst_n || !records || after_boundary_q);
  a_records_in_phase0 : assert property (@(posedge clk_i) !rst_n || !records || phase[0]);
  a_flush_after_boundary : assert property (@(posedge clk_i) first_q || boundary_q || flush == flush_q);
  a_reinit_in_phase7 : assert property (@(posedge clk_i) !rst_n || reinit == '0 || phase[LastPhase]);
  a_one_reinit : assert property (@(posedge clk_i) !rst_n || reinit == '0 || !reinit_seen_q);

  // Reachability
  c_abort_then_grant : cover property (@(posedge clk_i) rst_n && grant_set.valid && u_drain.u_seq.aborting_q);
  c_disable_done : cover property (@(posedge clk_i) rst_n && done && u_drain.u_seq.op_q == DRAIN_ENABLE
                                                    && u_drain.u_seq.cover_row_q && u_drain.u_seq.cover_column_q);
  c_long : cover property (@(posedge clk_i) rst_n && u_props.held_q >= 6'd5);
  c_records_after_wait : cover property (@(posedge clk_i) rst_n && records && waited_q);
  c_reinit_before_wait : cover property (@(posedge clk_i) rst_n && reinit_q && phase == '0);

endmodule
