// Drain request queue and pending hardware resyncs
//
// Software requests wait in a small FIFO in the order of their DRAIN_REQ writes. A header
// CRC error marks a resync of its input as pending, unless one is pending or running for
// it already. We offer the sequencer two candidates: the pending resync that comes next in
// round-robin order after the input served last, and the oldest software request. Both see
// the events of the current clock, so a request or error that arrives in phase 7 can start
// in the next slot.

`include "rdg_assert.svh"

module rdg_drain_queue
  import rdg_pkg::*;
  import rdg_drain_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  drain_req_t                     push_i,
    input  logic       [   NUM_INPUTS-1:0] crc_error_i,
    input  logic       [   NUM_INPUTS-1:0] suppress_i,
    input  logic                           pop_hw_i,
    input  logic                           pop_sw_i,
    input  logic                           restore_hw_i,
    output logic                           hw_valid_o,
    output logic       [      INPUT_W-1:0] hw_row_o,
    output drain_req_t                     sw_o,
    output logic       [DRAIN_COUNT_W-1:0] count_o,
    output logic                           full_o,
    output logic                           pending_o
);

  // Pending resyncs
  logic [NUM_INPUTS-1:0] pending_q;
  logic [NUM_INPUTS-1:0] raised;
  logic [NUM_INPUTS-1:0] candidates;
  logic [NUM_INPUTS-1:0] pick_onehot;

  logic [NUM_INPUTS-1:0] back_q;
  logic [NUM_INPUTS-1:0] popped_q;
  logic [NUM_INPUTS-1:0] waiting;

  // Registers first, so that a CRC error of phase 7 meets one OR
  assign waiting = pending_q | back_q;
  assign raised = crc_error_i & ~suppress_i;
  assign candidates = waiting | raised;

  // Round-robin pointer
  // We keep the input served last and derive the pointer from it, so the increment stays
  // off the CRC error path. The reset value puts input 0 first.
  localparam logic [INPUT_W-1:0] LastInput = INPUT_W'(NUM_INPUTS - 1);

  logic [INPUT_W-1:0] served_q;
  logic [INPUT_W-1:0] served_before_q;
  logic [INPUT_W-1:0] pointer;

  assign pointer = (served_q == LastInput) ? '0 : served_q + 1'b1;

  rdg_rr_arb #(
      .N(NUM_INPUTS)
  ) u_pick (
      .req_i        (candidates),
      .pointer_i    (pointer),
      .valid_o      (hw_valid_o),
      .grant_o      (pick_onehot),
      .grant_index_o(hw_row_o)
  );

  // A recall that takes the slot of a resync started at the boundary hands the resync back
  // in the phase 0 clock after it. The input and the pointer are put back as they were, so
  // the resync is next again. The input comes from a copy of the pick rather than from
  // served_q, and waits a clock in back_q, so that neither loads the pick path into
  // pending_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      back_q          <= '0;
      popped_q        <= '0;
      served_q        <= LastInput;
      served_before_q <= LastInput;
    end else begin
      pending_q <= candidates & ~(pop_hw_i ? pick_onehot : '0);
      back_q    <= restore_hw_i ? popped_q : '0;
      if (pop_hw_i) begin
        popped_q        <= pick_onehot;
        served_q        <= hw_row_o;
        served_before_q <= served_q;
      end else if (restore_hw_i) begin
        served_q <= served_before_q;
      end
    end
  end

  // Software FIFO
  // A request that finds the FIFO empty is offered in the clock it arrives, so that the
  // sequencer can judge it before it is stored.
  drain_req_t [DRAIN_QUEUE_DEPTH-1:0] entry_q;
  logic       [     DRAIN_SLOT_W-1:0] head_q;
  logic       [     DRAIN_SLOT_W-1:0] tail_q;
  logic       [    DRAIN_COUNT_W-1:0] count_q;
  logic                               empty;
  logic                               push;
  logic                               take;

  assign empty = count_q == '0;
  assign push  = push_i.valid;
  assign sw_o  = empty ? push_i : entry_q[head_q];
  assign take  = pop_sw_i && !empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        entry_q[tail_q] <= push_i;
        tail_q          <= tail_q + 1'b1;
      end
      if (take) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + DRAIN_COUNT_W'(push) - DRAIN_COUNT_W'(take);
    end
  end

  assign count_o = count_q;
  assign full_o = count_q == DRAIN_COUNT_W'(DRAIN_QUEUE_DEPTH);
  assign pending_o = |(pending_q | back_q);

  // Assertions
  `RDG_ASSERT(a_no_push_when_full, full_o |-> !push, clk_i, rst_ni)
  `RDG_ASSERT(a_pop_sw_has_request, pop_sw_i |-> !empty, clk_i, rst_ni)
  `RDG_ASSERT(a_pop_hw_has_resync, pop_hw_i |-> hw_valid_o, clk_i, rst_ni)
  `RDG_ASSERT(a_one_pop, !(pop_hw_i && pop_sw_i), clk_i, rst_ni)
  `RDG_ASSERT(a_restore_after_pop, restore_hw_i |-> !pop_hw_i && (popped_q & pending_q) == '0 &&
              $onehot(popped_q), clk_i, rst_ni)
  `RDG_ASSERT(a_back_not_popped, back_q != '0 |-> !pop_hw_i, clk_i, rst_ni)
  `RDG_ASSERT(a_count_in_range, count_q <= DRAIN_COUNT_W'(DRAIN_QUEUE_DEPTH), clk_i, rst_ni)
  `RDG_ASSERT(a_stored_valid, !empty |-> entry_q[head_q].valid, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_push_known, push_i.valid, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_crc_known, crc_error_i, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_depth_power_of_two, DRAIN_QUEUE_DEPTH == (1 << DRAIN_SLOT_W))

endmodule
