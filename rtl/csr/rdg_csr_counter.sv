// Saturating event counter, cleared by a register write

`include "rdg_assert.svh"

module rdg_csr_counter
  import rdg_csr_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic [COUNTER_INC_W-1:0] inc_i,
  input  logic                     clear_i,
  output logic [    COUNTER_W-1:0] count_o
);

  localparam int unsigned HighW = COUNTER_W - COUNTER_INC_W;

  // The increment is added to the low half only; the high half is incremented ahead and
  // picked by the carry, so the long carry chain never follows the increment.
  logic [COUNTER_INC_W:0] low_sum;
  logic [  HighW-1:0]     high;
  logic [  HighW-1:0]     high_next;
  logic                   high_full;
  logic [COUNTER_W-1:0]   sum;

  assign low_sum = {1'b0, count_o[COUNTER_INC_W-1:0]} + (COUNTER_INC_W + 1)'(inc_i);
  assign high = count_o[COUNTER_W-1:COUNTER_INC_W];
  assign high_next = high + 1'b1;
  assign high_full = &high;

  always_comb begin
    if (!low_sum[COUNTER_INC_W]) begin
      sum = {high, low_sum[COUNTER_INC_W-1:0]};
    end else if (high_full) begin
      sum = '1;
    end else begin
      sum = {high_next, low_sum[COUNTER_INC_W-1:0]};
    end
  end

  // A clear keeps the events of its own clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else if (clear_i) begin
      count_o <= COUNTER_W'(inc_i);
    end else if (inc_i != '0) begin
      count_o <= sum;
    end
  end

  `RDG_ASSERT_KNOWN(a_count_known, count_o, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_split_fits, COUNTER_INC_W < COUNTER_W)

endmodule
