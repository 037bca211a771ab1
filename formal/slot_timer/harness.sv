// Proof harness of the slot timer: reset in the first clock, then a free strobe

module formal_slot_timer
  import rdg_pkg::*;
(
    input logic clk_i,
    input logic slot_sync_i
);

  localparam logic [SLOT_CYCLES-1:0] Phase0 = SLOT_CYCLES'(1);
  localparam logic [PHASE_W-1:0] LastAge = PHASE_W'(SLOT_CYCLES - 1);

  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = !first_q;

  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;
  logic phase_error;

  rdg_slot_timer u_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .slot_sync_i  (slot_sync_i),
      .phase_o      (phase),
      .aligned_o    (aligned),
      .phase_error_o(phase_error)
  );

  // Edges and the phase 0 they call for, kept apart from the counter
  // While an edge is pending, age counts the clocks since it, and due marks the eighth.
  logic                   sync_q;
  logic                   rise;
  logic                   pending_q;
  logic [    PHASE_W-1:0] age_q;
  logic                   due_q;
  logic                   edge_seen_q;
  logic                   error_q;
  logic [SLOT_CYCLES-1:0] last_phase_q;
  logic                   last_aligned_q;
  logic [    PHASE_W-1:0] wait_run_q;

  assign rise = rst_n && slot_sync_i && !sync_q;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      sync_q         <= 1'b0;
      pending_q      <= 1'b0;
      age_q          <= '0;
      due_q          <= 1'b0;
      edge_seen_q    <= 1'b0;
      error_q        <= 1'b0;
      last_phase_q   <= '0;
      last_aligned_q <= 1'b0;
      wait_run_q     <= '0;
    end else begin
      wait_run_q     <= (phase == '0) ? wait_run_q + PHASE_W'(1) : '0;
      sync_q         <= slot_sync_i;
      due_q          <= pending_q && age_q == LastAge && !rise;
      if (rise) begin
        pending_q <= 1'b1;
        age_q     <= PHASE_W'(1);
      end else if (pending_q && age_q == LastAge) begin
        pending_q <= 1'b0;
      end else if (pending_q) begin
        age_q <= age_q + PHASE_W'(1);
      end
      edge_seen_q    <= edge_seen_q || rise;
      error_q        <= rise && edge_seen_q && !phase[0];
      last_phase_q   <= phase;
      last_aligned_q <= aligned;
    end
  end

  // Properties
  // The reset clock counts as a waiting clock, so the first clock after it is phase 0.
  logic slot_in_order;
  logic after_last_or_wait;

  always_comb begin
    slot_in_order = 1'b1;
    for (int k = 0; k < SLOT_CYCLES - 1; k++) begin
      if (last_phase_q[k] && phase != Phase0 << (k + 1)) slot_in_order = 1'b0;
    end
  end

  assign after_last_or_wait = !(last_phase_q[SLOT_CYCLES-1] || last_phase_q == '0) ||
                              phase == Phase0 || phase == '0;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_onehot0 : assert ((phase & (phase - SLOT_CYCLES'(1))) == '0);
      a_phase_0_when_due : assert (!due_q || phase[0]);
      a_no_phase_0_while_pending : assert (!pending_q || !phase[0]);
      a_wait_only_when_pending : assert (phase != '0 || pending_q);
      a_slot_in_order : assert (slot_in_order);
      a_after_last_or_wait : assert (after_last_or_wait);
      a_aligned_stays : assert (!last_aligned_q || aligned);
      a_aligned_from_phase_0 : assert (last_aligned_q || !aligned || (phase[0] && edge_seen_q));
      a_error_of_counted_edge : assert (phase_error == error_q);
    end
  end

`ifdef FORMAL_COVER
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_longest_wait : cover (phase[0] && wait_run_q == PHASE_W'(SLOT_CYCLES - 1));
      c_edge_in_wait : cover (rise && phase == '0 && aligned);
      c_aligned : cover (aligned && phase_error);
    end
  end
`endif

endmodule
