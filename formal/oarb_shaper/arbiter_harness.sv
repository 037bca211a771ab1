// Proof harness of the arbiter's picks under shaping: the class-0 queues of every destination on
// rows 0 and 1 come and go freely, with free egress credit, and the bucket settings, the mode,
// the flush and the output enable change freely at slot boundaries. Weights are 1, the class
// settings are zero, and nothing is fenced or cleared and no error is injected. The marking
// settings change freely at slot boundaries too.

module formal_oarb_shaped
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
#(
    localparam int unsigned FlagRows = 2
) (
    input logic                                clk_i,
    input logic                                wait_i,
    input logic       [FlagRows-1:0][NUM_AREAS-1:0] nonempty_i,
    input logic       [NUM_AREAS-1:0]          area_credit_i,
    input shape_cfg_t [NUM_BUCKETS-1:0]        shape_i,
    input port_mode_e                          mode_i,
    input logic                                flush_i,
    input logic                                enable_i,
    input mark_cfg_t                           mark_cfg_i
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

  // Settings change only at the end of phase 7
  shape_cfg_t [NUM_BUCKETS-1:0] shape_q;
  port_mode_e mode_q;
  logic flush_q;
  logic enable_q;
  mark_cfg_t mark_cfg_q;

  always_ff @(posedge clk_i) begin
    if (first_q || phase[SLOT_CYCLES-1]) begin
      shape_q <= shape_i;
      mode_q <= mode_i;
      flush_q <= flush_i;
      enable_q <= enable_i;
      mark_cfg_q <= mark_cfg_i;
    end
  end

  logic [NUM_INPUTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) weight[row] = WEIGHT_W'(1);
    nonempty = '0;
    for (int unsigned row = 0; row < FlagRows; row++) begin
      for (int unsigned dest = 0; dest < NUM_AREAS; dest++) begin
        nonempty[row][(dest == MC_AREA_INDEX) ? UC_QUEUES : dest * NUM_CLASSES] =
            nonempty_i[row][dest];
      end
    end
  end

  decision_t decision;

  rdg_oarb u_oarb (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .aligned_i       (1'b1),
      .output_enable_i (enable_q),
      .subport_mode_i  (mode_q),
      .nonempty_i      (nonempty),
      .fence_i         ('0),
      .share_flags_i   ('0),
      .all_left_i      (1'b0),
      .area_credit_i   (area_credit_i),
      .weight_i        (weight),
      .class_mode_i    ('0),
      .class_min_bw_i  ('0),
      .flush_i         (flush_q),
      .clear_i         (1'b0),
      .inject_i        ('0),
      .shape_i         (shape_q),
      .mark_cfg_i      (mark_cfg_q),
      .inject_done_o   (),
      .context_parity_o(),
      .shaped_o        (),
      .pick_o          (),
      .decision_o      (decision),
      .bank_decision_o (),
      .drained_o       ()
  );

  rdg_oarb_shaper_props #(
      .Observed(1'b0)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .aligned_i     (1'b1),
      .subport_mode_i(mode_q),
      .cfg_i         (shape_q),
      .decision_i    (decision),
      .conform_i     ('0),
      .tokens_i      ('0)
  );

  // Contention: the rows whose class-0 queue of the decided destination held a cell at the phase
  // 0 sample
  logic [FlagRows-1:0][NUM_AREAS-1:0] sample_q;
  logic [NUM_AREAS-1:0] decided;

  always_ff @(posedge clk_i) begin
    if (phase[PH_DECIDE_START]) sample_q <= nonempty_i;
  end

  always_comb begin
    decided = '0;
    decided[(decision.cell_type == CELL_MULTICAST) ? MC_AREA_INDEX : 32'(decision.subport)] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_n && decision.valid) begin
      a_contended : assert (decision.contended == (mark_cfg_q.contention != '0 &&
          MARK_THRESHOLD_W'($countones(sample_q[0] & decided) + $countones(sample_q[1] & decided)) >=
          mark_cfg_q.contention));
    end
  end

  // Environment: rates as the register stores them
  always_comb begin
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      assume (32'(shape_i[bucket].rate) <= SHAPE_RATE_MAX);
    end
  end

endmodule
