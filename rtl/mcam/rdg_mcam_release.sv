// Release detection of the multicast pool
//
// The departures of slot u clear their fan-out bits at the end of phase 0 of slot u + 1,
// so an address lost its last copy in slot u exactly when a departure named it and it is
// no longer live afterwards. We look up the live bit of each departure's address in
// phases 1 to 3, a third of the outputs per phase, and the record goes on the lane of the
// lowest output that departed from that address. The records are valid during phase 4. A
// lane that carries no departure's record carries the reinit record offered for it, if any.

`include "rdg_assert.svh"

module rdg_mcam_release
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic          [SLOT_CYCLES-1:0]                  phase_i,
    input  mc_departure_t [NUM_OUTPUTS-1:0]                  departure_i,
    input  logic          [ NUM_INPUTS-1:0][MC_AREA_MAX-1:0] live_i,
    input  mc_record_t    [NUM_OUTPUTS-1:0]                  reinit_record_i,
    output mc_record_t    [NUM_OUTPUTS-1:0]                  release_o
);

  localparam int unsigned LastStep = RELEASE_STEPS - 1;
  localparam int unsigned LastLookup = PH_RELEASE - 1;

  mc_departure_t [RELEASE_MUXES-1:0] select_q;
  mc_departure_t [RELEASE_MUXES-1:0] select_d;
  logic          [RELEASE_STEPS-1:0] step_q;
  logic          [RELEASE_STEPS-1:0] step_d;
  logic          [RELEASE_MUXES-1:0] emptied;
  logic          [  NUM_OUTPUTS-1:0] released_q;
  logic          [  NUM_OUTPUTS-1:0] released_d;
  logic          [  NUM_OUTPUTS-1:0] lowest;
  mc_record_t    [  NUM_OUTPUTS-1:0] record_d;
  mc_record_t    [  NUM_OUTPUTS-1:0] record_q;

  // Lookup schedule
  // Mux k serves output step * RELEASE_MUXES + k in phase RELEASE_FIRST + step. Its select
  // is registered one phase ahead, so the wide mux starts from a register and not from the
  // phase decode. The selects carry the step they were loaded for, because a slot strobe
  // out of phase restarts the phases at 1 and a lookup must then find nothing rather than
  // another output's address.
  always_comb begin
    for (int unsigned step = 0; step <= LastStep; step++) begin
      step_d[step] = phase_i[RELEASE_FIRST+step-1];
    end
  end

  for (genvar k = 0; k < RELEASE_MUXES; k++) begin : g_mux
    always_comb begin
      select_d[k] = select_q[k];
      for (int unsigned step = 0; step <= LastStep; step++) begin
        if (phase_i[RELEASE_FIRST+step-1]) begin
          select_d[k] = (step * RELEASE_MUXES + k < NUM_OUTPUTS)
                      ? departure_i[step*RELEASE_MUXES+k] : '0;
        end
      end
    end

    assign emptied[k] = select_q[k].valid && !live_i[select_q[k].row][select_q[k].addr];
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_lookup
    localparam int unsigned Step = o / RELEASE_MUXES;
    localparam int unsigned Mux = o % RELEASE_MUXES;
    assign released_d[o] = phase_i[RELEASE_FIRST+Step] ? step_q[Step] && emptied[Mux]
                                                       : released_q[o];
  end

  // Lowest output of each address
  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      lowest[o] = 1'b1;
      for (int unsigned lower = 0; lower < o; lower++) begin
        if (departure_i[lower].valid && departure_i[lower].row == departure_i[o].row &&
            departure_i[lower].addr == departure_i[o].addr) begin
          lowest[o] = 1'b0;
        end
      end
    end
  end

  // Records
  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      record_d[o].valid = departure_i[o].valid && lowest[o] && released_d[o];
      record_d[o].row   = record_d[o].valid ? departure_i[o].row : '0;
      if (!record_d[o].valid) begin
        record_d[o] = reinit_record_i[o];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q   <= '0;
      step_q     <= '0;
      released_q <= '0;
      record_q   <= '0;
    end else begin
      select_q   <= select_d;
      step_q     <= step_d;
      released_q <= released_d;
      record_q   <= phase_i[LastLookup] ? record_d : '0;
    end
  end

  assign release_o = record_q;

  // Assertions
  logic [NUM_OUTPUTS-1:0] record_valid;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_record_valid
    assign record_valid[o] = record_q[o].valid;
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_lane_check
    `RDG_ASSERT(a_reinit_on_free_lane,
                phase_i[LastLookup] && reinit_record_i[o].valid |-> !departure_i[o].valid, clk_i,
                rst_ni)
  end

  `RDG_ASSERT(a_records_after_lookups, |record_valid |-> $past(phase_i[LastLookup]), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_records_known, record_q, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_steps_before_record, RELEASE_STEPS * RELEASE_MUXES >= NUM_OUTPUTS)

endmodule
