// Event counters
//
// The event vectors arrive registered. We take the population count of each vector in one
// clock and add it to its 32-bit saturating counter in the next, so an event shows in its
// counter two clocks after the csr block registered it.

`include "rdg_assert.svh"

module rdg_csr_counters
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_csr_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic [ NUM_INPUTS-1:0]                 crc_error_i,
  input  logic [ NUM_INPUTS-1:0]                 disabled_input_i,
  input  logic [ NUM_INPUTS-1:0]                 disabled_output_i,
  input  logic [ NUM_INPUTS-1:0]                 malformed_i,
  input  logic [ NUM_INPUTS-1:0]                 violation_i,
  input  logic [ NUM_INPUTS-1:0]                 fence_drop_i,
  input  logic [NUM_OUTPUTS-1:0]                 ecf_error_i,
  input  logic [NUM_OUTPUTS-1:0]                 egress_overflow_i,
  input  logic [  NUM_BANKS-1:0]                 ram_single_i,
  input  logic [$clog2(NUM_BANKS+1)-1:0]        ram_double_i,
  input  logic [XCH_ERROR_W-1:0]                 xch_single_i,
  input  logic [XCH_ERROR_W-1:0]                 xch_double_i,
  input  logic                                   slot_phase_error_i,
  input  logic [ NUM_INPUTS-1:0]                 mc_empty_i,
  input  logic [CELLS_LOST_W-1:0]                cells_lost_i,
  input  logic                                   drain_abort_i,
  input  logic [ NUM_INPUTS-1:0]                 accepted_i,
  input  logic [NUM_OUTPUTS-1:0]                 departure_i,
  input  logic [NUM_OUTPUTS-1:0]                 context_parity_i,
  input  logic [NUM_COUNTERS-1:0]                clear_i,
  input  logic [ NUM_INPUTS-1:0]                 crc_clear_i,
  input  logic [NUM_OUTPUTS-1:0]                 loan_i,
  input  logic [NUM_OUTPUTS-1:0]                 take_i,
  input  logic [NUM_OUTPUTS-1:0]                 recall_i,
  input  logic [NUM_OUTPUTS-1:0]                 loan_clear_i,
  input  logic [NUM_OUTPUTS-1:0]                 take_clear_i,
  input  logic [NUM_OUTPUTS-1:0]                 recall_clear_i,
  output logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_o,
  output logic [ NUM_INPUTS-1:0][COUNTER_W-1:0]  crc_count_o,
  output logic [NUM_OUTPUTS-1:0][COUNTER_W-1:0]  loan_count_o,
  output logic [NUM_OUTPUTS-1:0][COUNTER_W-1:0]  take_count_o,
  output logic [NUM_OUTPUTS-1:0][COUNTER_W-1:0]  recall_count_o
);

  localparam int unsigned InputCountW = $clog2(NUM_INPUTS + 1);
  localparam int unsigned OutputCountW = $clog2(NUM_OUTPUTS + 1);
  localparam int unsigned BankCountW = $clog2(NUM_BANKS + 1);

  // Population counts
  logic [NUM_COUNTERS-1:0][COUNTER_INC_W-1:0] inc;
  logic [NUM_COUNTERS-1:0][COUNTER_INC_W-1:0] inc_q;
  logic [  NUM_INPUTS-1:0]                    crc_q;
  logic [ NUM_OUTPUTS-1:0]                    loan_q;
  logic [ NUM_OUTPUTS-1:0]                    take_q;
  logic [ NUM_OUTPUTS-1:0]                    recall_q;

  logic [ InputCountW-1:0] crc_count;
  logic [ InputCountW-1:0] disabled_input_count;
  logic [ InputCountW-1:0] disabled_output_count;
  logic [ InputCountW-1:0] malformed_count;
  logic [ InputCountW-1:0] violation_count;
  logic [ InputCountW-1:0] fence_drop_count;
  logic [OutputCountW-1:0] ecf_error_count;
  logic [OutputCountW-1:0] egress_overflow_count;
  logic [  BankCountW-1:0] ram_single_count;
  logic [ InputCountW-1:0] mc_empty_count;
  logic [ InputCountW-1:0] accepted_count;
  logic [OutputCountW-1:0] departure_count;
  logic [OutputCountW-1:0] context_parity_count;

  rdg_popcount #(.N(NUM_INPUTS)) u_crc (.in_i(crc_error_i), .count_o(crc_count));
  rdg_popcount #(.N(NUM_INPUTS)) u_disabled_input (
    .in_i   (disabled_input_i),
    .count_o(disabled_input_count)
  );
  rdg_popcount #(.N(NUM_INPUTS)) u_disabled_output (
    .in_i   (disabled_output_i),
    .count_o(disabled_output_count)
  );
  rdg_popcount #(.N(NUM_INPUTS)) u_malformed (.in_i(malformed_i), .count_o(malformed_count));
  rdg_popcount #(.N(NUM_INPUTS)) u_violation (.in_i(violation_i), .count_o(violation_count));
  rdg_popcount #(.N(NUM_INPUTS)) u_fence_drop (.in_i(fence_drop_i), .count_o(fence_drop_count));
  rdg_popcount #(.N(NUM_OUTPUTS)) u_ecf_error (.in_i(ecf_error_i), .count_o(ecf_error_count));
  rdg_popcount #(.N(NUM_OUTPUTS)) u_egress_overflow (
    .in_i   (egress_overflow_i),
    .count_o(egress_overflow_count)
  );
  rdg_popcount #(.N(NUM_BANKS)) u_ram_single (.in_i(ram_single_i), .count_o(ram_single_count));
  rdg_popcount #(.N(NUM_INPUTS)) u_mc_empty (.in_i(mc_empty_i), .count_o(mc_empty_count));
  rdg_popcount #(.N(NUM_INPUTS)) u_accepted (.in_i(accepted_i), .count_o(accepted_count));
  rdg_popcount #(.N(NUM_OUTPUTS)) u_departure (.in_i(departure_i), .count_o(departure_count));
  rdg_popcount #(.N(NUM_OUTPUTS)) u_context_parity (
    .in_i   (context_parity_i),
    .count_o(context_parity_count)
  );

  always_comb begin
    inc[CNT_CRC_ERROR] = COUNTER_INC_W'(crc_count);
    inc[CNT_DISABLED_INPUT] = COUNTER_INC_W'(disabled_input_count);
    inc[CNT_DISABLED_OUTPUT] = COUNTER_INC_W'(disabled_output_count);
    inc[CNT_MALFORMED] = COUNTER_INC_W'(malformed_count);
    inc[CNT_VIOLATION] = COUNTER_INC_W'(violation_count);
    inc[CNT_FENCE_DROP] = COUNTER_INC_W'(fence_drop_count);
    inc[CNT_ECF_ERROR] = COUNTER_INC_W'(ecf_error_count);
    inc[CNT_EGRESS_OVERFLOW] = COUNTER_INC_W'(egress_overflow_count);
    inc[CNT_RAM_SINGLE] = COUNTER_INC_W'(ram_single_count);
    inc[CNT_RAM_DOUBLE] = COUNTER_INC_W'(ram_double_i);
    inc[CNT_XCH_SINGLE] = COUNTER_INC_W'(xch_single_i);
    inc[CNT_XCH_DOUBLE] = COUNTER_INC_W'(xch_double_i);
    inc[CNT_SLOT_PHASE] = COUNTER_INC_W'(slot_phase_error_i);
    inc[CNT_MC_EMPTY] = COUNTER_INC_W'(mc_empty_count);
    inc[CNT_CELLS_LOST] = COUNTER_INC_W'(cells_lost_i);
    inc[CNT_DRAIN_ABORT] = COUNTER_INC_W'(drain_abort_i);
    inc[CNT_ARRIVALS] = COUNTER_INC_W'(accepted_count);
    inc[CNT_DEPARTURES] = COUNTER_INC_W'(departure_count);
    inc[CNT_CONTEXT_PARITY] = COUNTER_INC_W'(context_parity_count);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q    <= '0;
      crc_q    <= '0;
      loan_q   <= '0;
      take_q   <= '0;
      recall_q <= '0;
    end else begin
      inc_q    <= inc;
      crc_q    <= crc_error_i;
      loan_q   <= loan_i;
      take_q   <= take_i;
      recall_q <= recall_i;
    end
  end

  // Counters
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    rdg_csr_counter u_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (inc_q[c]),
      .clear_i(clear_i[c]),
      .count_o(count_o[c])
    );
  end

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_crc_input
    rdg_csr_counter u_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (COUNTER_INC_W'(crc_q[i])),
      .clear_i(crc_clear_i[i]),
      .count_o(crc_count_o[i])
    );
  end

  // Sharing events of each local output
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_share
    rdg_csr_counter u_loan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (COUNTER_INC_W'(loan_q[o])),
      .clear_i(loan_clear_i[o]),
      .count_o(loan_count_o[o])
    );

    rdg_csr_counter u_take (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (COUNTER_INC_W'(take_q[o])),
      .clear_i(take_clear_i[o]),
      .count_o(take_count_o[o])
    );

    rdg_csr_counter u_recall (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (COUNTER_INC_W'(recall_q[o])),
      .clear_i(recall_clear_i[o]),
      .count_o(recall_count_o[o])
    );
  end

  `RDG_ASSERT_INIT(a_inc_fits, BankCountW <= COUNTER_INC_W && CELLS_LOST_W <= COUNTER_INC_W)

endmodule
