// Empty check of the drain sequencer
//
// A crosspoint is busy when one of its queues is non-empty and it is not fenced. At the
// end of phase 0 of every slot we register the busy ORs of every column (unicast queues
// only and all queues), of every row and the unicast idle flags of the egress tracker. At
// the end of phase 1 the sets of the running request are picked out, so the check of a
// slot is known from phase 2 on.

`include "rdg_assert.svh"

module rdg_drain_empty
  import rdg_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // The check runs in phases 0 and 1 only.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [SLOT_CYCLES-1:0]                                phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]                fence_i,
    input  logic [NUM_OUTPUTS-1:0]                                uc_idle_i,
    input  logic                                                  row_cover_i,
    input  logic [    INPUT_W-1:0]                                row_i,
    input  logic                                                  column_cover_i,
    input  logic                                                  column_uc_only_i,
    input  logic [   OUTPUT_W-1:0]                                column_i,
    output logic                                                  pass_o
);

  // Busy crosspoints
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] uc_busy;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] any_busy;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_input
      assign uc_busy[o][i]  = |nonempty_i[o][i][UC_QUEUES-1:0] && !fence_i[o][i];
      assign any_busy[o][i] = |nonempty_i[o][i] && !fence_i[o][i];
    end
  end

  // Column and row ORs at phase 0
  logic [NUM_OUTPUTS-1:0] column_uc_busy_q;
  logic [NUM_OUTPUTS-1:0] column_busy_q;
  logic [ NUM_INPUTS-1:0] row_busy_q;
  logic [NUM_OUTPUTS-1:0] uc_idle_q;
  logic [NUM_OUTPUTS-1:0] column_uc_busy;
  logic [NUM_OUTPUTS-1:0] column_busy;
  logic [ NUM_INPUTS-1:0] row_busy;

  always_comb begin
    column_uc_busy = '0;
    column_busy = '0;
    row_busy = '0;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
        column_uc_busy[o] = column_uc_busy[o] | uc_busy[o][i];
        column_busy[o] = column_busy[o] | any_busy[o][i];
        row_busy[i] = row_busy[i] | any_busy[o][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_uc_busy_q <= '0;
      column_busy_q    <= '0;
      row_busy_q       <= '0;
      uc_idle_q        <= '0;
    end else if (phase_i[0]) begin
      column_uc_busy_q <= column_uc_busy;
      column_busy_q    <= column_busy;
      row_busy_q       <= row_busy;
      uc_idle_q        <= uc_idle_i;
    end
  end

  // Sets of the request at phase 1
  logic row_clear;
  logic column_clear;
  logic pass_q;

  assign row_clear = !row_cover_i || !row_busy_q[row_i];
  assign column_clear = !column_cover_i ||
      (column_uc_only_i ? !column_uc_busy_q[column_i] && uc_idle_q[column_i]
                        : !column_busy_q[column_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else if (phase_i[1]) begin
      pass_q <= row_clear && column_clear;
    end
  end

  assign pass_o = pass_q;

  // Assertions
  `RDG_ASSERT_KNOWN(a_pass_known, pass_q, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_queues_cover_unicast, XP_QUEUES > UC_QUEUES)

endmodule
