// Proof harness of the output arbiter: one tracked destination and class whose queues of rows 0
// to 3 come and go freely, with the tracked row's queue non-empty throughout, and every other
// queue empty. Weights are fixed, every area has credit, and nothing is fenced, flushed or
// cleared, and no error is injected. The marking settings change freely at slot boundaries.

module formal_oarb
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
#(
    localparam int unsigned FlagRows = 4
) (
    input logic                                  clk_i,
    input logic                                  wait_i,
    input logic [FlagRows-1:0]                   nonempty_i,
    input mark_cfg_t                             mark_cfg_i
);

  // Reset in the first clock only, then aligned slots from phase 0, each followed by waiting
  // clocks with the phase at zero. With FORMAL_FREE_WAIT the environment chooses them freely.
  // Otherwise the slots wait 0, 2, 0 and 7 clocks in turn, which keeps the phase of each clock
  // a constant and the bounded proofs fast.
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = !first_q;

  logic [PHASE_W-1:0] phase_count_q;
  logic [1:0] slot_count_q;
  logic waiting_q;
  logic [PHASE_W-1:0] wait_left_q;
  logic [PHASE_W-1:0] wait_length;
  logic [SLOT_CYCLES-1:0] phase;

  assign wait_length = (slot_count_q == 2'd1) ? PHASE_W'(2) :
                       (slot_count_q == 2'd3) ? PHASE_W'(7) : '0;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      phase_count_q <= '0;
      slot_count_q <= '0;
      waiting_q <= 1'b0;
      wait_left_q <= '0;
    end else if (waiting_q || phase_count_q == PHASE_W'(SLOT_CYCLES - 1)) begin
      phase_count_q <= '0;
      if (!waiting_q) slot_count_q <= slot_count_q + 2'd1;
`ifdef FORMAL_FREE_WAIT
      waiting_q <= wait_i;
`else
      waiting_q <= waiting_q ? wait_left_q > PHASE_W'(1) : wait_length != '0;
      wait_left_q <= waiting_q ? wait_left_q - PHASE_W'(1) : wait_length;
`endif
    end else begin
      phase_count_q <= phase_count_q + PHASE_W'(1);
    end
  end

  assign phase = waiting_q ? '0 : SLOT_CYCLES'(1) << phase_count_q;

  // Weights 1, 2, 1 and 3 on the rows that hold cells
  logic [NUM_INPUTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_CLASSES-1:0] class_mode;
  logic [NUM_CLASSES-1:0][7:0] class_min_bw;

  always_comb begin
    weight = '0;
    for (int unsigned row = 0; row < NUM_INPUTS; row++) weight[row] = WEIGHT_W'(1);
    weight[1] = WEIGHT_W'(2);
    weight[3] = WEIGHT_W'(3);
  end

  assign class_mode = '0;
  assign class_min_bw = '0;

  // Marking settings, changed only at the end of phase 7
  mark_cfg_t mark_cfg_q;

  always_ff @(posedge clk_i) begin
    if (first_q || phase[SLOT_CYCLES-1]) mark_cfg_q <= mark_cfg_i;
  end

  // Mode and tracked queue, chosen freely and held for the whole run
  port_mode_e mode;
  logic [INPUT_W-1:0] track_row;
  logic [DEST_W-1:0] track_dest;
  logic [CLASS_W-1:0] track_class;

  always_ff @(posedge clk_i) begin
    mode <= mode;
    track_row <= track_row;
    track_dest <= track_dest;
    track_class <= track_class;
  end

  logic [NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty;

  always_comb begin
    nonempty = '0;
    for (int unsigned row = 0; row < FlagRows; row++) begin
      nonempty[row][32'(track_dest)*NUM_CLASSES+32'(track_class)] = nonempty_i[row];
    end
  end

  logic context_parity;
  pick_t pick;
  decision_t decision;
  decision_t [NUM_BANK_GROUPS-1:0] bank_decision;

  rdg_oarb u_oarb (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .aligned_i       (1'b1),
      .output_enable_i (1'b1),
      .subport_mode_i  (mode),
      .nonempty_i      (nonempty),
      .fence_i         ('0),
      .share_flags_i   ('0),
      .all_left_i      (1'b0),
      .area_credit_i   ('1),
      .weight_i        (weight),
      .class_mode_i    (class_mode),
      .class_min_bw_i  (class_min_bw),
      .flush_i         (1'b0),
      .clear_i         (1'b0),
      .inject_i        ('0),
      .shape_i         ('0),
      .mark_cfg_i      (mark_cfg_q),
      .inject_done_o   (),
      .context_parity_o(context_parity),
      .shaped_o        (),
      .pick_o          (pick),
      .decision_o      (decision),
      .bank_decision_o (bank_decision),
      .drained_o       ()
  );

  rdg_oarb_props u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .aligned_i       (1'b1),
      .subport_mode_i  (mode),
      .nonempty_i      (nonempty),
      .fence_i         ('0),
      .area_credit_i   ('1),
      .weight_i        (weight),
      .flush_i         (1'b0),
      .clear_i         (1'b0),
      .context_parity_i(context_parity),
      .decision_i      (decision),
      .track_row_i     (track_row),
      .track_dest_i    (track_dest),
      .track_class_i   (track_class)
  );

  // Contention: the rows whose tracked queue held a cell at the phase 0 sample
  logic [FlagRows-1:0] sample_q;

  always_ff @(posedge clk_i) begin
    if (phase[PH_DECIDE_START]) sample_q <= nonempty_i;
  end

  // Every queue bank's copy equals the decision
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_bank_copies : assert (bank_decision == {NUM_BANK_GROUPS{decision}});
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n && decision.valid) begin
      a_contended : assert (decision.contended == (mark_cfg_q.contention != '0 &&
          MARK_THRESHOLD_W'($countones(sample_q)) >= mark_cfg_q.contention));
      c_contended : cover (decision.contended && mark_cfg_q.contention > MARK_THRESHOLD_W'(1));
    end
  end

  // Environment: a destination that the mode has, and the tracked queue non-empty
  always_comb begin
    assume (32'(track_row) < FlagRows);
    assume (32'(track_dest) < NUM_DESTS);
    assume (mode == MODE_SUBPORT || track_dest == '0 || 32'(track_dest) == MC_DEST);
    assume (nonempty_i[track_row[1:0]]);
  end

endmodule
