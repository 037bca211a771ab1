// Drain sequencer bounds and scope
//
// A request holds the sequencer busy for at most max(DRAIN_TIME, 1) + DRAIN_TIMEOUT + 3
// slots plus the slots its grants take (grant_slots_i, the time the ingress credit manager
// is given to send a grant set), and a free sequencer starts a waiting request at the next
// slot. Flushes, reinits, revokes and grant sets touch only the row and the column that
// the running request covers, or the one domain of a recall. Each property comes as a
// one-expression assertion for the proof (FORMAL) and as concurrent SVA for the simulator.

module rdg_drain_props
  import rdg_pkg::*;
#(
    parameter int unsigned SLOT_COUNT_W = 26
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic         [SLOT_CYCLES-1:0]           phase_i,
    input logic                                     aligned_i,
    input logic         [rdg_icrd_pkg::DRAIN_TIME_W-1:0] drain_time_i,
    input logic         [rdg_drain_pkg::DRAIN_TIMEOUT_W-1:0] drain_timeout_i,
    input logic         [SLOT_COUNT_W-1:0]          grant_slots_i,
    input logic                                     busy_i,
    input logic                                     finishing_i,
    input logic                                     work_i,
    input drain_op_e                                op_i,
    input logic         [    INPUT_W-1:0]           row_i,
    input logic         [   OUTPUT_W-1:0]           column_i,
    input logic                                     cover_row_i,
    input logic                                     cover_column_i,
    input recall_t                                  recall_offer_i,
    input logic                                     recall_taken_i,
    input drain_scope_t                             revoke_i,
    input drain_scope_t                             grant_i,
    input logic         [NUM_OUTPUTS-1:0]           flush_i,
    input logic         [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_i
);

  // Slots end at the end of an aligned phase 7 clock, so a stretched slot counts once
  logic tick;
  assign tick = aligned_i && phase_i[SLOT_CYCLES-1];

  // The running request or recall ends at a slot end that finds the sequencer finishing. A
  // recall sets no done, so the bound counts from each start of either.
  logic finish;
  assign finish = tick && finishing_i;

  // Slots the running request has held the sequencer, counted at each slot end
  logic [SLOT_COUNT_W-1:0] held_q;
  logic [SLOT_COUNT_W-1:0] bound;

  assign bound = ((drain_time_i == '0) ? SLOT_COUNT_W'(1) : SLOT_COUNT_W'(drain_time_i))
               + SLOT_COUNT_W'(drain_timeout_i) + SLOT_COUNT_W'(3) + grant_slots_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else if (tick) held_q <= (busy_i && !finish) ? held_q + 1'b1 : '0;
  end

  // A request waiting at phase 5 while the sequencer is free starts at that slot's end
  logic waiting_q;
  logic missed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      missed_q <= 1'b0;
    end else begin
      if (aligned_i && phase_i[5]) waiting_q <= work_i;
      missed_q <= tick && waiting_q && !busy_i;
    end
  end

  // Scope of the running request
  logic flush_in_scope;
  logic reinit_in_scope;
  logic revoke_in_scope;
  logic grant_in_scope;

  always_comb begin
    flush_in_scope = 1'b1;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      if (flush_i[o] && !(op_i == DRAIN_ENABLE && cover_column_i && column_i == OUTPUT_W'(o))) begin
        flush_in_scope = 1'b0;
      end
    end
    reinit_in_scope = 1'b1;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
        if (reinit_i[o][i] && !((cover_row_i && row_i == INPUT_W'(i))
                                || (cover_column_i && column_i == OUTPUT_W'(o)))) begin
          reinit_in_scope = 1'b0;
        end
      end
    end
  end

  // Domain of the recall that starts in this clock or runs. A recall starts on an offer
  // that the sequencer takes in phase 0 and runs until the slot end that finishes it.
  drain_scope_t recall_held_q;
  drain_scope_t recall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recall_held_q <= '0;
    end else if (recall_taken_i) begin
      recall_held_q.valid <= 1'b1;
      recall_held_q.scope <= SCOPE_DOMAIN;
      recall_held_q.row <= recall_offer_i.row;
      recall_held_q.output_index <= recall_offer_i.output_index;
      recall_held_q.subport <= recall_offer_i.subport;
    end else if (finish) begin
      recall_held_q <= '0;
    end
  end

  always_comb begin
    recall = recall_held_q;
    if (recall_taken_i) begin
      recall.valid = 1'b1;
      recall.scope = SCOPE_DOMAIN;
      recall.row = recall_offer_i.row;
      recall.output_index = recall_offer_i.output_index;
      recall.subport = recall_offer_i.subport;
    end
  end

  function automatic logic same_domain(drain_scope_t a, drain_scope_t b);
    return a.valid && b.valid && a.scope == SCOPE_DOMAIN && b.scope == SCOPE_DOMAIN &&
        a.row == b.row && a.output_index == b.output_index && a.subport == b.subport;
  endfunction

  assign revoke_in_scope = !revoke_i.valid || same_domain(revoke_i, recall)
      || (revoke_i.scope == SCOPE_INPUT && cover_row_i && revoke_i.row == row_i)
      || (revoke_i.scope == SCOPE_OUTPUT && cover_column_i && revoke_i.output_index == column_i);
  // The output grant set of a disable goes out in the slot after the request finished, and
  // the next request may have started at that slot's beginning, so it may name the request
  // of the slot before.
  logic [INPUT_W-1:0] row_q;
  logic [OUTPUT_W-1:0] column_q;
  logic cover_row_q;
  logic cover_column_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      column_q <= '0;
      cover_row_q <= 1'b0;
      cover_column_q <= 1'b0;
    end else if (tick) begin
      row_q <= row_i;
      column_q <= column_i;
      cover_row_q <= cover_row_i;
      cover_column_q <= cover_column_i;
    end
  end

  assign grant_in_scope = !grant_i.valid || same_domain(grant_i, recall)
      || (grant_i.scope == SCOPE_INPUT && cover_row_i && grant_i.row == row_i)
      || (grant_i.scope == SCOPE_OUTPUT && cover_column_i && grant_i.output_index == column_i)
      || (grant_i.scope == SCOPE_OUTPUT && cover_column_q && grant_i.output_index == column_q);

  logic within_bound;
  assign within_bound = held_q <= bound;

`ifdef FORMAL
`ifndef FORMAL_SCOPE_ONLY
  a_within_bound : assert property (@(posedge clk_i) !rst_ni || within_bound);
`endif
  a_start_when_free : assert property (@(posedge clk_i) !rst_ni || !missed_q || busy_i);
  a_flush_in_scope : assert property (@(posedge clk_i) !rst_ni || flush_in_scope);
  a_reinit_in_scope : assert property (@(posedge clk_i) !rst_ni || reinit_in_scope);
  a_revoke_in_scope : assert property (@(posedge clk_i) !rst_ni || revoke_in_scope);
  a_grant_in_scope : assert property (@(posedge clk_i) !rst_ni || grant_in_scope);
`else
  a_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) within_bound)
  else $error("request busy for %0d slots, bound %0d", held_q, bound);
  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) missed_q |-> busy_i)
  else $error("a waiting request did not start on a free sequencer");
  a_flush_in_scope :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i != '0 |-> flush_in_scope)
  else $error("flush %b outside the running request", flush_i);
  a_reinit_in_scope :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reinit_i != '0 |-> reinit_in_scope)
  else $error("reinit outside the running request");
  a_revoke_in_scope :
  assert property (@(posedge clk_i) disable iff (!rst_ni) revoke_i.valid |-> revoke_in_scope)
  else $error("revoke outside the running request");
  a_grant_in_scope :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid |-> grant_in_scope)
  else $error("grant set outside the running request");
`endif

endmodule
