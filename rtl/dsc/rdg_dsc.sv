// Data-slice command unit
//
// Store commands from the queue manager are registered from phase 0 into phase 1 of the
// same slot. A departure of slot u is held from the end of phase 7 and leaves as a retrieve
// command during phase 3 of slot u + 1. A cell discarded by a flush gives no command. Both
// outputs are zero in every other clock.

`include "rdg_assert.svh"

module rdg_dsc
  import rdg_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [SLOT_CYCLES-1:0] phase_i,
    input  logic                            aligned_i,
    input  store_cmd_t    [ NUM_INPUTS-1:0] store_i,
    // Class and sub-port of a departure do not reach the data slices.
    // verilator lint_off UNUSEDSIGNAL
    input  dequeue_t      [NUM_OUTPUTS-1:0] dequeue_i,
    // verilator lint_on UNUSEDSIGNAL
    output store_cmd_t    [ NUM_INPUTS-1:0] store_cmd_o,
    output retrieve_cmd_t [NUM_OUTPUTS-1:0] retrieve_cmd_o
);

  logic                            store_load;
  logic                            departure_load;
  logic                            retrieve_load;
  store_cmd_t    [ NUM_INPUTS-1:0] store_d;
  store_cmd_t    [ NUM_INPUTS-1:0] store_q;
  retrieve_cmd_t [NUM_OUTPUTS-1:0] departure_d;
  retrieve_cmd_t [NUM_OUTPUTS-1:0] departure_q;
  retrieve_cmd_t [NUM_OUTPUTS-1:0] retrieve_q;

  assign store_load = aligned_i && phase_i[PH_STORE-1];
  assign departure_load = aligned_i && phase_i[PH_DEQUEUE];
  assign retrieve_load = aligned_i && phase_i[PH_EGRESS-1];

  // Store commands
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_store
    assign store_d[i] = store_i[i].valid ? store_i[i] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
    end else if (store_load) begin
      store_q <= store_d;
    end else begin
      store_q <= '0;
    end
  end

  // Departures held until the retrieve phase
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_departure
    always_comb begin
      departure_d[o] = '0;
      if (dequeue_i[o].valid && !dequeue_i[o].discard) begin
        departure_d[o].valid     = 1'b1;
        departure_d[o].cell_type = dequeue_i[o].cell_type;
        departure_d[o].row       = dequeue_i[o].row;
        departure_d[o].addr      = dequeue_i[o].addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departure_q <= '0;
    end else if (departure_load) begin
      departure_q <= departure_d;
    end
  end

  // Retrieve commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrieve_q <= '0;
    end else if (retrieve_load) begin
      retrieve_q <= departure_q;
    end else begin
      retrieve_q <= '0;
    end
  end

  assign store_cmd_o = store_q;
  assign retrieve_cmd_o = retrieve_q;

  // Assertions
  logic [ NUM_INPUTS-1:0] store_valid;
  logic [NUM_OUTPUTS-1:0] retrieve_valid;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_store_valid
    assign store_valid[i] = store_q[i].valid;
    `RDG_ASSERT(a_store_zero_when_idle, !store_valid[i] |-> store_q[i] == '0, clk_i, rst_ni)
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_retrieve_valid
    assign retrieve_valid[o] = retrieve_q[o].valid;
    `RDG_ASSERT(a_retrieve_zero_when_idle, !retrieve_valid[o] |-> retrieve_q[o] == '0, clk_i,
                rst_ni)
  end

  `RDG_ASSERT(a_store_after_phase0, store_valid != '0 |-> $past(store_load), clk_i, rst_ni)
  `RDG_ASSERT(a_retrieve_after_phase2, retrieve_valid != '0 |-> $past(retrieve_load), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_outputs_known, {store_q, retrieve_q}, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_store_known, store_i, phase_i[PH_STORE-1] && aligned_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_dequeue_known, dequeue_i, phase_i[PH_DEQUEUE] && aligned_i, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_store_phase, PH_STORE >= 1)
  `RDG_ASSERT_INIT(a_retrieve_phase, PH_EGRESS >= 1)

endmodule
