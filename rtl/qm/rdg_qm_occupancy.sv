// Occupancy lookup of one crosspoint's unicast area counters
//
// The query comes at phase 0 and the answer leaves during phase 3. We register the query,
// pick the queried row in every column at phase 1 and the queried column at phase 2, so
// no clock carries more than a 64-way mux. The counters change only at phase 7, so the
// answer holds the counts before the departures of the slot.

`include "rdg_assert.svh"

module rdg_qm_occupancy
  import rdg_pkg::*;
(
    input  logic                                                                         clk_i,
    input  logic                                                                         rst_ni,
    input  logic       [             2:0]                                                phase_i,
    input  logic                                                                         aligned_i,
    input  occ_query_t                                                                   query_i,
    input  logic       [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] count_i,
    output logic       [NUM_SUBPORTS-1:0][   COUNT_W-1:0]                                occupancy_o
);

  occ_query_t                                                   query_q;
  logic                                                         column_valid_q;
  logic       [    OUTPUT_W-1:0]                                column_select_q;
  logic       [ NUM_OUTPUTS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] column_q;
  logic       [NUM_SUBPORTS-1:0][     COUNT_W-1:0]              occupancy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q         <= '0;
      column_valid_q  <= 1'b0;
      column_select_q <= '0;
      column_q        <= '0;
      occupancy_q     <= '0;
    end else begin
      // Query, sampled at phase 0
      if (phase_i[0]) begin
        query_q <= aligned_i ? query_i : '0;
      end

      // Row of every column at phase 1
      if (phase_i[1]) begin
        column_valid_q  <= query_q.valid;
        column_select_q <= query_q.output_index;
        for (int unsigned column = 0; column < NUM_OUTPUTS; column++) begin
          column_q[column] <= count_i[column][query_q.row];
        end
      end

      // Column at phase 2, valid during phase 3 only
      occupancy_q <= '0;
      if (phase_i[2] && column_valid_q) begin
        occupancy_q <= column_q[column_select_q];
      end
    end
  end

  assign occupancy_o = occupancy_q;

  `RDG_ASSERT_KNOWN(a_query_known, query_q, clk_i, rst_ni)

endmodule
