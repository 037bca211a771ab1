// Proof harness of the token buckets: settings, mode and decisions chosen freely, with a decision
// charged only to buckets that conformed at its sample, as the arbiter picks

module formal_oarb_shaper
  import rdg_pkg::*;
(
    input logic                          clk_i,
    input logic                          wait_i,
    input shape_cfg_t [NUM_BUCKETS-1:0]  cfg_i,
    input port_mode_e                    mode_i,
    input decision_t                     decision_i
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

  // Settings and mode change only at the end of phase 7
  shape_cfg_t [NUM_BUCKETS-1:0] cfg_q;
  port_mode_e mode_q;

  always_ff @(posedge clk_i) begin
    if (first_q || phase[SLOT_CYCLES-1]) begin
      cfg_q <= cfg_i;
      mode_q <= mode_i;
    end
  end

  // Decision valid in phase 4 only, from buckets that conformed at the phase 0 sample
  logic [NUM_BUCKETS-1:0] conform;
  logic [NUM_BUCKETS-1:0] conform_sample_q;
  logic [NUM_BUCKETS-1:0][TOKEN_W-1:0] tokens;
  decision_t decision;

  always_ff @(posedge clk_i) begin
    if (phase[PH_DECIDE_START]) conform_sample_q <= conform;
  end

  assign decision = phase[PH_DECISION] ? decision_i : '0;

  rdg_oarb_shaper u_shaper (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .aligned_i     (1'b1),
      .subport_mode_i(mode_q),
      .cfg_i         (cfg_q),
      .decision_i    (decision),
      .conform_o     (conform),
      .tokens_o      (tokens)
  );

  rdg_oarb_shaper_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .aligned_i     (1'b1),
      .subport_mode_i(mode_q),
      .cfg_i         (cfg_q),
      .decision_i    (decision),
      .conform_i     (conform),
      .tokens_i      (tokens)
  );

  // Environment: rates as the register stores them, and picks only from conforming buckets
  always_comb begin
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      assume (32'(cfg_i[bucket].rate) <= SHAPE_RATE_MAX);
    end
    if (decision_i.valid && phase[PH_DECISION]) begin
      assume (mode_q == MODE_SUBPORT || decision_i.cell_type == CELL_MULTICAST ||
              decision_i.subport == '0);
      if (!decision_i.discard) begin
        assume (conform_sample_q[PORT_BUCKET]);
        assume (mode_q == MODE_PORT || decision_i.cell_type == CELL_MULTICAST ||
                conform_sample_q[32'(decision_i.subport)+1]);
      end
    end
  end

endmodule
