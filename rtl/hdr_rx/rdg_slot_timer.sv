// Slot phase counter
//
// The rising edge of slot_sync_i sets the slot grid, with phase 0 eight clocks after it. We
// count the clocks since the last edge modulo eight, and phase 0 starts when that count
// wraps. An edge never cuts a slot: the running slot goes on to its phase 7, and the counter
// then shows no phase until the count wraps. The first edge after reset aligns the counter
// silently, and every later edge that finds it away from phase 0 raises phase_error_o. The
// next phase and aligned flag leave as ports too, so that the queue manager's copies load
// them in the same clock as our own registers.

`include "rdg_assert.svh"

module rdg_slot_timer
  import rdg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   slot_sync_i,
    output logic [SLOT_CYCLES-1:0] phase_o,
    output logic [SLOT_CYCLES-1:0] phase_next_o,
    output logic                   aligned_o,
    output logic                   aligned_next_o,
    output logic                   phase_error_o
);

  localparam logic [SLOT_CYCLES-1:0] Phase0 = SLOT_CYCLES'(1);
  localparam logic [PHASE_W-1:0] LastCount = PHASE_W'(SLOT_CYCLES - 1);

  logic                   sync_q;
  logic                   rise;
  logic [    PHASE_W-1:0] count_d;
  logic [    PHASE_W-1:0] count_q;
  logic                   start;
  logic [SLOT_CYCLES-1:0] phase_d;
  logic [SLOT_CYCLES-1:0] phase_q;
  logic                   synced_q;
  logic                   aligned_q;
  logic                   error_d;
  logic                   error_q;

  assign rise = slot_sync_i && !sync_q;

  // Clocks since the last edge
  // The edge clock counts as 0, so the count wraps to 0 eight clocks after it.
  assign count_d = rise ? PHASE_W'(1) : count_q + PHASE_W'(1);
  assign start = (count_q == LastCount) && !rise;

  // Next phase
  // The count only wraps while the counter is in phase 7 or waiting, so shifting phase 7
  // out and the start bit in gives either the next phase, phase 0 or a waiting clock.
  assign phase_d = {phase_q[SLOT_CYCLES-2:0], start};

  assign error_d = rise && synced_q && !phase_q[0];

  // A strobe high in the first clock after reset is an edge, so the strobe register
  // resets low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q    <= 1'b0;
      count_q   <= '0;
      phase_q   <= Phase0;
      synced_q  <= 1'b0;
      aligned_q <= 1'b0;
      error_q   <= 1'b0;
    end else begin
      sync_q    <= slot_sync_i;
      count_q   <= count_d;
      phase_q   <= phase_d;
      synced_q  <= synced_q || rise;
      aligned_q <= aligned_q || (synced_q && start);
      error_q   <= error_d;
    end
  end

  assign phase_o = phase_q;
  assign phase_next_o = phase_d;
  assign aligned_o = aligned_q;
  assign aligned_next_o = aligned_q || (synced_q && start);
  assign phase_error_o = error_q;

  // Assertions
`ifndef SYNTHESIS
  logic [SLOT_CYCLES-2:0] rise_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_history_q <= '0;
    end else begin
      rise_history_q <= {rise_history_q[SLOT_CYCLES-3:0], rise};
    end
  end
`endif

  for (genvar k = 0; k < SLOT_CYCLES - 1; k++) begin : g_order
    `RDG_ASSERT(a_next_phase, phase_q[k] |=> phase_q == Phase0 << (k + 1), clk_i, rst_ni)
  end

  `RDG_ASSERT(a_phase_onehot0, $onehot0(phase_q), clk_i, rst_ni)
  `RDG_ASSERT(a_after_phase_7, phase_q[SLOT_CYCLES-1] |=> phase_q == Phase0 || phase_q == '0,
              clk_i, rst_ni)
  `RDG_ASSERT(a_wait_ends_in_phase_0, phase_q == '0 |=> phase_q == Phase0 || phase_q == '0,
              clk_i, rst_ni)
  `RDG_ASSERT(a_wait_after_edge, phase_q == '0 |-> rise_history_q != '0, clk_i, rst_ni)
  `RDG_ASSERT(a_phase_0_eight_after_edge, rise ##1 !rise [* SLOT_CYCLES - 1] |=> phase_q[0],
              clk_i, rst_ni)
  `RDG_ASSERT(a_no_phase_0_before, rise |=> !phase_q[0] [* SLOT_CYCLES - 1], clk_i, rst_ni)
  `RDG_ASSERT(a_aligned_stays, aligned_q |=> aligned_q, clk_i, rst_ni)
  `RDG_ASSERT(a_aligned_at_phase_0, aligned_q && !$past(aligned_q) |-> phase_q[0], clk_i, rst_ni)
  `RDG_ASSERT(a_phase_from_next, $past(rst_ni) |-> phase_q == $past(phase_next_o), clk_i, rst_ni)
  `RDG_ASSERT(a_aligned_from_next, $past(rst_ni) |-> aligned_q == $past(aligned_next_o), clk_i,
              rst_ni)
  `RDG_ASSERT(a_error_when_synced, error_q |-> synced_q, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_sync_known, slot_sync_i, clk_i, rst_ni)
  `RDG_COVER(c_longest_wait, phase_q == '0 [* SLOT_CYCLES - 1] ##1 phase_q[0], clk_i, rst_ni)
  `RDG_COVER(c_error_in_wait, phase_q == '0 && rise, clk_i, rst_ni)

endmodule
