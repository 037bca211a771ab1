// Slot phase counter
//
// A one-hot counter walks the eight phases of a slot, and slot_sync_i marks phase 0. The
// first strobe after reset aligns the counter without complaint. A later strobe that finds
// the counter away from phase 0 raises phase_error_o for one clock and realigns it.
// boundary_o marks the clock before a phase 0 clock, which a strobe in phase 7 cancels.

`include "rdg_assert.svh"

module rdg_slot_timer
  import rdg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   slot_sync_i,
    output logic [SLOT_CYCLES-1:0] phase_o,
    output logic                   aligned_o,
    output logic                   boundary_o,
    output logic                   phase_error_o
);

  localparam logic [SLOT_CYCLES-1:0] Phase0 = SLOT_CYCLES'(1);
  localparam logic [SLOT_CYCLES-1:0] Phase1 = SLOT_CYCLES'(2);

  logic [SLOT_CYCLES-1:0] phase_d;
  logic [SLOT_CYCLES-1:0] phase_q;
  logic                   aligned_q;
  logic                   error_d;
  logic                   error_q;

  // Next phase
  // The strobe clock is phase 0, so the counter shows phase 1 in the clock after it.
  always_comb begin
    if (slot_sync_i) begin
      phase_d = Phase1;
    end else begin
      phase_d = {phase_q[SLOT_CYCLES-2:0], phase_q[SLOT_CYCLES-1]};
    end
  end

  assign error_d = slot_sync_i && aligned_q && !phase_q[0];

  // The counter runs from reset, before any strobe, so that units which do not wait for
  // alignment still see a legal one-hot phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= Phase0;
      aligned_q <= 1'b0;
      error_q   <= 1'b0;
    end else begin
      phase_q   <= phase_d;
      aligned_q <= aligned_q || slot_sync_i;
      error_q   <= error_d;
    end
  end

  assign phase_o = phase_q;
  assign aligned_o = aligned_q;
  assign boundary_o = aligned_q && phase_q[SLOT_CYCLES-1] && !slot_sync_i;
  assign phase_error_o = error_q;

  // Assertions
  `RDG_ASSERT(a_phase_onehot, $onehot(phase_q), clk_i, rst_ni)
  `RDG_ASSERT(a_aligned_stays, aligned_q |=> aligned_q, clk_i, rst_ni)
  `RDG_ASSERT(a_error_when_aligned, error_q |-> aligned_q, clk_i, rst_ni)
  `RDG_ASSERT(a_boundary_before_phase_0, boundary_o |=> phase_q == Phase0 && aligned_q, clk_i,
              rst_ni)
  `RDG_ASSERT(a_phase_0_after_boundary, aligned_q && phase_q == Phase0 |-> $past(boundary_o),
              clk_i, rst_ni)
  `RDG_ASSERT(a_strobe_realigns, slot_sync_i |=> phase_q == Phase1, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_sync_known, slot_sync_i, clk_i, rst_ni)

endmodule
