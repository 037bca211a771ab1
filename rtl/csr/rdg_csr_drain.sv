// DRAIN_REQ and DRAIN_STATUS
//
// A DRAIN_REQ write is checked in its setup phase, where the write data is already valid,
// and the queue is checked in the access phase. An accepted write leaves as a one-clock
// request to the drain sequencer in the clock after the access phase. The sequencer's
// full flag therefore covers that request before the next access phase can look at it,
// since two accesses are at least two clocks apart.

`include "rdg_assert.svh"

module rdg_csr_drain
  import rdg_pkg::*;
  import rdg_csr_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Register access
    input  logic                           setup_i,
    input  logic                           setup_write_i,
    input  logic       [             15:2] setup_addr_i,
    input  logic       [             31:0] wdata_i,
    input  logic       [              3:0] strb_i,
    input  logic                           access_write_i,
    input  logic       [             15:2] read_addr_i,
    output logic                           read_hit_o,
    output logic       [             31:0] read_data_o,
    output logic                           refuse_o,
    // Drain sequencer
    output drain_req_t                     drain_req_o,
    input  logic                           drain_busy_i,
    input  logic                           drain_aborted_i,
    input  logic       [DRAIN_COUNT_W-1:0] drain_queued_i,
    input  logic                           drain_resync_pending_i,
    input  logic                           drain_queue_full_i
);

  // Setup phase
  drain_req_word_t request_q;
  drain_req_word_t written;
  logic            fields_ok;

  assign written = merge(request_q, wdata_i, strb_i) & DRAIN_REQ_MASK;

  always_comb begin
    fields_ok = written.op >= 3'(DRAIN_MODE) && written.op <= 3'(DRAIN_RESYNC) &&
        32'(written.port) < NUM_PORTS;
    if (written.op == 3'(DRAIN_RESIZE) && 32'(written.value) > MC_AREA_MAX) begin
      fields_ok = 1'b0;
    end
  end

  drain_req_word_t candidate_q;
  logic            target_q;
  logic            fields_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      target_q    <= 1'b0;
      fields_ok_q <= 1'b0;
    end else if (setup_i) begin
      candidate_q <= written;
      target_q    <= setup_write_i && setup_addr_i == REG_DRAIN_REQ[15:2];
      fields_ok_q <= fields_ok;
    end
  end

  // Access phase
  logic accept;

  assign accept   = access_write_i && target_q && fields_ok_q && !drain_queue_full_i;
  assign refuse_o = target_q && (!fields_ok_q || drain_queue_full_i);

  drain_req_t request_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= '0;
      request_out_q <= '0;
    end else begin
      request_out_q <= '0;
      if (accept) begin
        request_q           <= candidate_q;
        request_out_q.valid <= 1'b1;
        request_out_q.op    <= drain_op_e'(candidate_q.op);
        request_out_q.port  <= PORT_W'(candidate_q.port);
        request_out_q.value <= candidate_q.value;
      end
    end
  end

  assign drain_req_o = request_out_q;

  // Read
  drain_status_word_t status;

  always_comb begin
    status = '0;
    status.busy = drain_busy_i;
    status.aborted = drain_aborted_i;
    status.queued = 8'(drain_queued_i);
    status.resync_pending = drain_resync_pending_i;
  end

  // The words are disjoint, so the read is an OR of the selected words.
  always_comb begin
    read_hit_o  = 1'b0;
    read_data_o = '0;
    if (read_addr_i == REG_DRAIN_REQ[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | request_q;
    end
    if (read_addr_i == REG_DRAIN_STATUS[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | status;
    end
  end

  // Assertions
  `RDG_ASSERT(a_request_pulse, drain_req_o.valid |=> !drain_req_o.valid, clk_i, rst_ni)
  `RDG_ASSERT(a_request_op,
              drain_req_o.valid |-> drain_req_o.op >= DRAIN_MODE && drain_req_o.op <= DRAIN_RESYNC,
              clk_i, rst_ni)
  `RDG_ASSERT(a_request_port, drain_req_o.valid |-> 32'(drain_req_o.port) < NUM_PORTS, clk_i,
              rst_ni)
  `RDG_ASSERT(a_queued_bound, 32'(drain_queued_i) <= DRAIN_QUEUE_DEPTH, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_full_known, drain_queue_full_i, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_fields_fit, PORT_W <= 6 && DRAIN_COUNT_W <= 8)

endmodule
