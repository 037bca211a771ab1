// Occupancy lookup of one row's multicast pool
//
// The query comes at phase 0 and the answer leaves during phase 3. At phase 1 we take the
// row's count of live addresses, before the clears of this slot's departures, and its
// count of reinit and deferred records still to send. At phase 2 we add them and take off
// the records that go out in this slot. A release of this slot's departures from the row
// is deferred, so it counts as live here and goes out after the grant.

`include "rdg_assert.svh"

module rdg_mcam_occupancy
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic       [           2:0]                 phase_i,
    input  logic                                        aligned_i,
    input  occ_query_t                                  query_i,
    input  logic       [NUM_INPUTS-1:0][MC_COUNT_W-1:0] live_count_i,
    input  logic       [NUM_INPUTS-1:0][   COUNT_W-1:0] pending_i,
    input  logic                                        sent_valid_i,
    input  logic       [   INPUT_W-1:0]                 sent_row_i,
    input  logic       [    OUTPUT_W:0]                 sent_count_i,
    output logic                                        lookup_valid_o,
    output logic       [   INPUT_W-1:0]                 lookup_row_o,
    output logic       [   COUNT_W-1:0]                 occupancy_o
);

  occ_query_t                  query_q;
  logic                        row_valid_q;
  logic       [   INPUT_W-1:0] row_q;
  logic       [   COUNT_W-1:0] pending_q;
  logic       [MC_COUNT_W-1:0] live_count_q;
  logic       [   COUNT_W-1:0] sent;
  logic       [   COUNT_W-1:0] occupancy_q;

  assign sent = (sent_valid_i && sent_row_i == row_q) ? COUNT_W'(sent_count_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q      <= '0;
      row_valid_q  <= 1'b0;
      row_q        <= '0;
      live_count_q <= '0;
      pending_q    <= '0;
      occupancy_q  <= '0;
    end else begin
      if (phase_i[0]) begin
        query_q <= aligned_i ? query_i : '0;
      end

      if (phase_i[1]) begin
        row_valid_q  <= query_q.valid;
        row_q        <= query_q.row;
        live_count_q <= live_count_i[query_q.row];
        pending_q    <= pending_i[query_q.row];
      end

      // Valid during phase 3 only
      occupancy_q <= '0;
      if (phase_i[2] && row_valid_q) begin
        occupancy_q <= COUNT_W'(live_count_q) + pending_q - sent;
      end
    end
  end

  // The looked-up row, from phase 2 to the next phase 1, holds back its releases
  assign lookup_valid_o = row_valid_q;
  assign lookup_row_o   = row_q;

  assign occupancy_o = occupancy_q;

  `RDG_ASSERT(a_sent_within_pending, phase_i[2] && row_valid_q |-> sent <= pending_q, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_query_known, query_q, clk_i, rst_ni)

endmodule
