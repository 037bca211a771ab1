// Release records of the addresses that a reinit emptied
//
// A reinit may empty many addresses of a row at once, so we keep per row the count of
// records still to send. Each slot we pick the lowest row with a count at phase 0 and give
// it, at phase 1, every lane whose output is not picked for a multicast decision in this
// slot (such a lane cannot carry a departure's record), up to its count. The records are
// held to phase 4, when they go out beside the departures' releases, and the count drops
// at the end of phase 3. A
// lane's rank counts only the free lanes below it, not the records taken, so no lane waits
// on another lane's choice. Lanes can stay busy for as long as every output departs
// multicast, so at phase 7 every row with a count also sends one record on its own
// immediate bit when no immediate release of the row needs it; a row whose input is
// silent, as during a drain, therefore loses one record per slot at least.

`include "rdg_assert.svh"

module rdg_mcam_reinit
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic       [SLOT_CYCLES-1:0]                 phase_i,
    input  logic       [ NUM_INPUTS-1:0][MC_COUNT_W-1:0] released_i,
    input  logic       [NUM_OUTPUTS-1:0]                 lane_busy_i,
    input  logic       [ NUM_INPUTS-1:0]                 immediate_busy_i,
    output logic       [ NUM_INPUTS-1:0]                 immediate_o,
    output mc_record_t [NUM_OUTPUTS-1:0]                 record_o,
    output logic       [ NUM_INPUTS-1:0][   COUNT_W-1:0] pending_o,
    output logic                                         sent_valid_o,
    output logic       [    INPUT_W-1:0]                 sent_row_o,
    output logic       [     OUTPUT_W:0]                 sent_count_o
);

  localparam int unsigned LaneCountWidth = OUTPUT_W + 1;

  logic       [    NUM_INPUTS-1:0][COUNT_W-1:0] pending_q;
  logic       [    NUM_INPUTS-1:0][COUNT_W-1:0] pending_d;
  logic       [    NUM_INPUTS-1:0]              waiting;
  logic                                         pick_valid;
  logic       [    NUM_INPUTS-1:0]              pick_onehot;
  logic       [       INPUT_W-1:0]              pick_row;
  logic       [       COUNT_W-1:0]              pick_count;
  logic                                         select_valid_q;
  logic       [       INPUT_W-1:0]              select_row_q;
  logic       [       COUNT_W-1:0]              select_count_q;
  logic       [   NUM_OUTPUTS-1:0]              take;
  logic       [LaneCountWidth-1:0]              taken;
  mc_record_t [   NUM_OUTPUTS-1:0]              record_q;
  logic                                         sent_valid_q;
  logic       [LaneCountWidth-1:0]              sent_count_q;

  // Row at phase 0
  for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_waiting
    assign waiting[row] = pending_q[row] != '0;
  end

  rdg_find_first #(
      .N(NUM_INPUTS)
  ) u_pick (
      .in_i    (waiting),
      .valid_o (pick_valid),
      .onehot_o(pick_onehot),
      .index_o (pick_row)
  );

  always_comb begin
    pick_count = '0;
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      pick_count = pick_count | (pick_onehot[row] ? pending_q[row] : '0);
    end
  end

  // Lanes at phase 1, in order of their output
  always_comb begin
    logic [LaneCountWidth-1:0] free_below;
    free_below = '0;
    taken = '0;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      take[o] = select_valid_q && !lane_busy_i[o] && COUNT_W'(free_below) < select_count_q;
      free_below = free_below + LaneCountWidth'(!lane_busy_i[o]);
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      taken = taken + LaneCountWidth'(take[o]);
    end
  end

  // Immediate bits at phase 7
  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      immediate_o[row] = phase_i[PH_ARRIVAL] && waiting[row] && !immediate_busy_i[row];
    end
  end

  // Counts: new releases in, in the clock after their clear, this slot's lane records out
  // at phase 3 and the immediate ones at phase 7
  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      pending_d[row] = pending_q[row] + COUNT_W'(released_i[row]) - COUNT_W'(immediate_o[row]);
      if (phase_i[PH_REINIT] && sent_valid_q && select_row_q == INPUT_W'(row)) begin
        pending_d[row] = pending_d[row] - COUNT_W'(sent_count_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      select_valid_q <= 1'b0;
      select_row_q   <= '0;
      select_count_q <= '0;
      record_q       <= '0;
      sent_valid_q   <= 1'b0;
      sent_count_q   <= '0;
    end else begin
      pending_q <= pending_d;
      if (phase_i[0]) begin
        select_valid_q <= pick_valid;
        select_row_q   <= pick_row;
        select_count_q <= pick_count;
      end
      if (phase_i[1]) begin
        sent_valid_q <= select_valid_q;
        sent_count_q <= taken;
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          record_q[o].valid <= take[o];
          record_q[o].row   <= take[o] ? select_row_q : '0;
        end
      end else if (phase_i[PH_RELEASE]) begin
        record_q <= '0;
      end
    end
  end

  assign record_o     = record_q;
  assign pending_o    = pending_q;
  assign sent_valid_o = sent_valid_q;
  assign sent_row_o   = select_row_q;
  assign sent_count_o = sent_count_q;

  for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_check
    `RDG_ASSERT(a_pending_no_wrap, 32'(pending_q[row]) + 32'(released_i[row]) < (1 << COUNT_W),
                clk_i, rst_ni)
  end

  `RDG_ASSERT(
      a_sent_within_pending,
      phase_i[PH_REINIT] && sent_valid_q |-> COUNT_W'(sent_count_q) <= pending_q[select_row_q],
      clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_records_known, record_q, clk_i, rst_ni)

endmodule
