// Drained bit of one output for the plane switch-over
//
// The column is busy when any unfenced crosspoint of it holds a cell at the phase 0 sample.
// The OR over all queue flags is split in two: each group of rows is reduced and registered at
// the sample, and the groups are joined in phase 1. At the end of phase 7 the bit takes the
// header receiver's all_left and the busy bit of the sample, and it holds through waiting
// clocks and unaligned slots.

`include "rdg_assert.svh"

module rdg_oarb_drained
  import rdg_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [SLOT_CYCLES-1:0]                phase_i,
    input  logic                                  aligned_i,
    input  logic [ NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input  logic [ NUM_INPUTS-1:0]                fence_i,
    input  logic                                  all_left_i,
    output logic                                  column_busy_o,
    output logic                                  drained_o
);

  localparam int unsigned GroupRows = (NUM_INPUTS < BANK_ROWS) ? NUM_INPUTS : BANK_ROWS;
  localparam int unsigned NumGroups = NUM_INPUTS / GroupRows;

  logic                 sample;
  logic                 update;
  logic [NUM_INPUTS-1:0] row_busy;
  logic [ NumGroups-1:0] group_busy;
  logic [ NumGroups-1:0] group_busy_q;
  logic                 column_busy_q;
  logic                 drained_q;

  assign sample = aligned_i && phase_i[PH_DECIDE_START];
  assign update = aligned_i && phase_i[SLOT_CYCLES-1];

  // Rows and groups at the sample
  for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_row
    assign row_busy[row] = (|nonempty_i[row]) && !fence_i[row];
  end

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    assign group_busy[group] = |row_busy[group*GroupRows+:GroupRows];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_busy_q  <= '0;
      column_busy_q <= 1'b0;
    end else begin
      if (sample) begin
        group_busy_q <= group_busy;
      end
      if (aligned_i && phase_i[PH_DECIDE_START+1]) begin
        column_busy_q <= |group_busy_q;
      end
    end
  end

  // Drained bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b1;
    end else if (update) begin
      drained_q <= all_left_i && !column_busy_q;
    end
  end

  assign column_busy_o = column_busy_q;
  assign drained_o = drained_q;

  `RDG_ASSERT_INIT(a_groups_cover_rows, NumGroups * GroupRows == NUM_INPUTS)
  `RDG_ASSERT(a_drained_at_phase7, !$stable(drained_q) |-> $past(update), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_drained_known, drained_q, clk_i, rst_ni)

endmodule
