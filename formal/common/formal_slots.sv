// Reset and slot phases of a proof harness
//
// Reset is held in the first clock only, then the slots run aligned from phase 0. After
// phase 7 the free input wait_i may hold the counter in waiting clocks with no phase, for as
// long as it asks. A bounded proof with a wait after every slot does not reach its depth in
// time, so with FORMAL_FEW_WAITS it may wait up to three clocks after the first and the
// third slot only.

module formal_slots
  import rdg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   wait_i,
    output logic                   first_o,
    output logic                   rst_no,
    output logic [SLOT_CYCLES-1:0] phase_o,
    output logic [SLOT_CYCLES-1:0] phase_next_o,
    output logic                   waiting_o
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  logic [PHASE_W-1:0] phase_count_q;
  logic waiting_q;
  logic wait_allowed;

`ifdef FORMAL_FEW_WAITS
  logic [2:0] slots_q;
  logic [1:0] wait_length_q;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      slots_q       <= '0;
      wait_length_q <= '0;
    end else begin
      if (phase_o[LastPhase] && slots_q != '1) slots_q <= slots_q + 3'd1;
      wait_length_q <= waiting_q ? wait_length_q + 2'd1 : '0;
    end
  end

  assign wait_allowed = (slots_q == 3'd1 || slots_q == 3'd3) && wait_length_q < 2'd2;
`else
  assign wait_allowed = 1'b1;
`endif

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      phase_count_q <= '0;
      waiting_q <= 1'b0;
    end else if (wait_i && wait_allowed && phase_count_q == PHASE_W'(LastPhase)) begin
      waiting_q <= 1'b1;
    end else begin
      phase_count_q <= phase_count_q + PHASE_W'(1);
      waiting_q <= 1'b0;
    end
  end

  assign first_o = first_q;
  assign rst_no = !first_q;
  assign phase_o = waiting_q ? '0 : SLOT_CYCLES'(1) << phase_count_q;

  // Phase of the next clock, for the phase copies of a queue bank
  logic [PHASE_W-1:0] next_count;
  logic next_waiting;

  always_comb begin
    next_count = phase_count_q + PHASE_W'(1);
    next_waiting = 1'b0;
    if (first_q) begin
      next_count = '0;
    end else if (wait_i && wait_allowed && phase_count_q == PHASE_W'(LastPhase)) begin
      next_count = phase_count_q;
      next_waiting = 1'b1;
    end
  end

  assign phase_next_o = next_waiting ? '0 : SLOT_CYCLES'(1) << next_count;
  assign waiting_o = waiting_q;

endmodule
