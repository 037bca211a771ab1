// Drained rule of one output
//
// We keep our own copy of the column at the phase 0 sample and of the enables that the header
// receiver applies in phase 6, and compare the drained bit with the rule after every aligned
// phase 7. Between those updates, and from reset to the first one, the bit must hold.

module rdg_oarb_drained_props
  import rdg_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [SLOT_CYCLES-1:0]                phase_i,
    input logic                                  aligned_i,
    input logic [ NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input logic [ NUM_INPUTS-1:0]                fence_i,
    input logic [ NUM_INPUTS-1:0]                input_enable_i,
    input logic [ NUM_INPUTS-1:0]                left_i,
    input logic                                  drained_i
);

  // Cells of unfenced rows at the sample
  logic queued;

  always_comb begin
    queued = 1'b0;
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      if (!fence_i[row] && nonempty_i[row] != '0) queued = 1'b1;
    end
  end

  logic                  enabled_not_left;
  logic                  absent;
  logic                  queued_q;
  logic [NUM_INPUTS-1:0] enable_q;
  logic                  updated_q;
  logic                  expected_q;
  logic                  last_q;
  logic                  fenced_cells_q;
  logic                  absent_q;

  assign enabled_not_left = |(enable_q & ~left_i);
  assign absent = |(~enable_q & ~left_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q       <= 1'b0;
      enable_q       <= '0;
      updated_q      <= 1'b0;
      expected_q     <= 1'b1;
      last_q         <= 1'b1;
      fenced_cells_q <= 1'b0;
      absent_q       <= 1'b0;
    end else begin
      if (aligned_i && phase_i[PH_DECIDE_START]) begin
        queued_q <= queued;
        fenced_cells_q <= 1'b0;
        for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
          if (fence_i[row] && nonempty_i[row] != '0) fenced_cells_q <= 1'b1;
        end
      end
      if (aligned_i && phase_i[PH_ARRIVAL-1]) enable_q <= input_enable_i;
      updated_q <= aligned_i && phase_i[SLOT_CYCLES-1];
      if (aligned_i && phase_i[SLOT_CYCLES-1]) begin
        expected_q <= !queued_q && !enabled_not_left;
        absent_q <= absent;
      end
      last_q <= drained_i;
    end
  end

  logic rule_kept;
  logic held;

  assign rule_kept = !updated_q || drained_i == expected_q;
  assign held = updated_q || drained_i == last_q;

`ifdef FORMAL
  a_drained_rule : assert property (@(posedge clk_i) !rst_ni || rule_kept);
  a_drained_held : assert property (@(posedge clk_i) !rst_ni || held);

  c_drained_fenced_cells :
  cover property (@(posedge clk_i) rst_ni && updated_q && drained_i && fenced_cells_q);
  c_drained_disabled_not_left :
  cover property (@(posedge clk_i) rst_ni && updated_q && drained_i && absent_q);
  c_drained_falls : cover property (@(posedge clk_i) rst_ni && updated_q && last_q && !drained_i);
  c_drained_rises : cover property (@(posedge clk_i) rst_ni && updated_q && !last_q && drained_i);
`else
  a_drained_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) updated_q |-> drained_i == expected_q)
  else $error("drained %b after phase 7, the rule gives %b", drained_i, expected_q);
  a_drained_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !updated_q |-> drained_i == last_q)
  else $error("drained moved from %b outside the end of phase 7", last_q);
`endif

endmodule
