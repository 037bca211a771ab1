// Destination turns of one output
//
// The turns run SP0, MC, SP1, MC, SP2, MC, SP3, MC and form a priority order: the first turn
// from the pointer whose destination has an eligible queue is served, and the pointer then moves
// to the turn after it. In port mode every even turn belongs to sub-port 0, which gives the
// two-turn rotation SP0, MC.

`include "rdg_assert.svh"

module rdg_oarb_dest
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  port_mode_e                 mode_i,
    input  logic       [NUM_DESTS-1:0] backlog_i,
    output logic                       valid_o,
    output logic       [NUM_DESTS-1:0] dest_o,
    output logic       [   TURN_W-1:0] turn_o,
    input  logic                       advance_i,
    input  logic       [   TURN_W-1:0] served_turn_i
);

  logic [NUM_TURNS-1:0] turn_backlog;
  logic [NUM_TURNS-1:0] grant;
  logic [   TURN_W-1:0] pointer_q;

  // Backlog of each turn
  always_comb begin
    for (int unsigned turn = 0; turn < NUM_TURNS; turn++) begin
      if (turn % 2 == 1) begin
        turn_backlog[turn] = backlog_i[MC_DEST];
      end else if (mode_i == MODE_SUBPORT) begin
        turn_backlog[turn] = backlog_i[turn/2];
      end else begin
        turn_backlog[turn] = backlog_i[0];
      end
    end
  end

  rdg_rr_arb #(
      .N(NUM_TURNS)
  ) u_turn (
      .req_i        (turn_backlog),
      .pointer_i    (pointer_q),
      .valid_o      (valid_o),
      .grant_o      (grant),
      .grant_index_o(turn_o)
  );

  // Destination of the granted turn
  always_comb begin
    dest_o = '0;
    for (int unsigned turn = 0; turn < NUM_TURNS; turn++) begin
      if (turn % 2 == 1) begin
        dest_o[MC_DEST] = dest_o[MC_DEST] | grant[turn];
      end else if (mode_i == MODE_SUBPORT) begin
        dest_o[turn/2] = dest_o[turn/2] | grant[turn];
      end else begin
        dest_o[0] = dest_o[0] | grant[turn];
      end
    end
  end

  // Turn pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (advance_i) begin
      pointer_q <= served_turn_i + TURN_W'(1);
    end
  end

  `RDG_ASSERT_INIT(a_turns, NUM_TURNS == (1 << TURN_W) && MC_DEST == NUM_SUBPORTS)
  `RDG_ASSERT(a_dest_onehot, $onehot0(dest_o), clk_i, rst_ni)
  `RDG_ASSERT(a_dest_valid, valid_o == (|dest_o), clk_i, rst_ni)

endmodule
