// Queue bank properties of one tracked location and one tracked queue
//
// We follow location track_addr_i of bank row track_row_i, and the cells of queue
// track_queue_i of the same row. The formal harness picks the three values freely and the
// testbench binds one copy per location. Each property comes twice: a one-expression
// assertion for the proof (FORMAL) and the same rule as concurrent SVA for the simulator.

module rdg_qm_bank_props
  import rdg_pkg::*;
#(
    parameter int unsigned BANK_GROUP   = 0,
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic       [SLOT_CYCLES-1:0]            phase_i,
    input port_mode_e                              subport_mode_i,
    input arrival_t   [  BANK_ROWS-1:0]            arrival_i,
    input decision_t                               decision_i,
    input logic       [  BANK_ROWS-1:0]            reinit_i,
    input logic       [  BANK_ROWS-1:0]            fence_i,
    input logic       [  BANK_ROWS-1:0]            enqueue_i,
    input logic       [  BANK_ROWS-1:0][ADDR_W-1:0] enqueue_addr_i,
    input dequeue_t                                dequeue_i,
    input logic                                    active_i,
    input logic       [ BANK_ROW_W-1:0]            track_row_i,
    input logic       [     ADDR_W-1:0]            track_addr_i,
    input logic       [    QUEUE_W-1:0]            track_queue_i,
    input logic                                    track_pick_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Queue of an arrival under the mode of the previous clock, as the bank takes it
  port_mode_e mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mode_q <= MODE_PORT;
    else mode_q <= subport_mode_i;
  end

  logic [QUEUE_W-1:0] arrival_queue;
  logic [QUEUE_W-1:0] dequeue_queue;
  logic [BANK_ROW_W-1:0] dequeue_row;

  assign arrival_queue = (arrival_i[track_row_i].cell_type == CELL_MULTICAST)
                       ? mc_queue(arrival_i[track_row_i].cls)
                       : uc_queue((mode_q == MODE_SUBPORT) ? arrival_i[track_row_i].subport : '0,
                                  arrival_i[track_row_i].cls);
  assign dequeue_queue = (dequeue_i.cell_type == CELL_MULTICAST) ? mc_queue(dequeue_i.cls)
                                                                 : uc_queue(dequeue_i.subport,
                                                                            dequeue_i.cls);
  assign dequeue_row = BANK_ROW_W'(dequeue_i.row);

  // Events of the tracked location and queue
  logic departs;
  logic enqueue_here;
  logic dequeue_here;
  logic enqueue_location;
  logic dequeue_location;
  logic enqueue_queue;
  logic dequeue_queue_here;

  assign departs = phase_i[LastPhase] && dequeue_i.valid;
  assign enqueue_here = enqueue_i[track_row_i];
  assign dequeue_here = departs && dequeue_row == track_row_i
                     && 32'(dequeue_i.row >> BANK_ROW_W) == BANK_GROUP;
  assign enqueue_location = enqueue_here && enqueue_addr_i[track_row_i] == track_addr_i;
  assign dequeue_location = dequeue_here && dequeue_i.addr == track_addr_i;
  assign enqueue_queue = enqueue_here && arrival_queue == track_queue_i;
  assign dequeue_queue_here = dequeue_here && dequeue_queue == track_queue_i;

  // Reference state of the tracked location: live, and in which queue
  logic live_q;
  logic [QUEUE_W-1:0] live_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      live_queue_q <= '0;
    end else if (reinit_i[track_row_i]) begin
      live_q <= 1'b0;
    end else if (enqueue_location) begin
      live_q <= 1'b1;
      live_queue_q <= arrival_queue;
    end else if (dequeue_location) begin
      live_q <= 1'b0;
    end
  end

  // Reference state of the tracked queue: its length, and one tracked cell with the
  // number of cells ahead of it
  logic [COUNT_W:0] length_q;
  logic [COUNT_W:0] length_left;
  logic tracking_q;
  logic [ADDR_W-1:0] cell_addr_q;
  logic [COUNT_W:0] ahead_q;
  logic cell_leaves;

  assign length_left = length_q - (COUNT_W + 1)'(dequeue_queue_here);
  assign cell_leaves = tracking_q && dequeue_queue_here && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
      tracking_q <= 1'b0;
      cell_addr_q <= '0;
      ahead_q <= '0;
    end else if (reinit_i[track_row_i] || fence_i[track_row_i]) begin
      length_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      length_q <= length_left + (COUNT_W + 1)'(enqueue_queue);
      if (tracking_q && dequeue_queue_here) begin
        ahead_q <= ahead_q - (COUNT_W + 1)'(ahead_q != '0);
      end
      if (cell_leaves) begin
        tracking_q <= 1'b0;
      end
      if (!tracking_q && enqueue_queue && track_pick_i) begin
        tracking_q <= 1'b1;
        cell_addr_q <= enqueue_addr_i[track_row_i];
        ahead_q <= length_left;
      end
    end
  end

  // Decision of this slot, for its dequeue record
  logic decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
    end else if (phase_i[4]) begin
      decided_q <= active_i && decision_i.valid
                && 32'(decision_i.row >> BANK_ROW_W) == BANK_GROUP;
    end else if (phase_i[LastPhase]) begin
      decided_q <= 1'b0;
    end
  end

  // Properties
  logic alloc_not_live;
  logic dequeue_live;
  logic dequeue_in_order;
  logic decision_departs;
  logic dequeue_last;

  assign alloc_not_live = !(enqueue_location && live_q);
  assign dequeue_live = !(dequeue_location && !(live_q && live_queue_q == dequeue_queue));
  assign dequeue_in_order = !(tracking_q && dequeue_queue_here
                             && ((ahead_q == '0) != (dequeue_i.addr == cell_addr_q)));
  assign decision_departs = !(phase_i[LastPhase] && active_i && fence_i == '0
                             && decided_q != dequeue_i.valid);
  assign dequeue_last = !(dequeue_queue_here && !fence_i[track_row_i]
                         && dequeue_i.last != (length_q == (COUNT_W + 1)'(1)));

`ifdef FORMAL
  a_alloc_not_live : assert property (@(posedge clk_i) !rst_ni || alloc_not_live);
  a_dequeue_live : assert property (@(posedge clk_i) !rst_ni || dequeue_live);
  a_dequeue_in_order : assert property (@(posedge clk_i) !rst_ni || dequeue_in_order);
  a_decision_departs : assert property (@(posedge clk_i) !rst_ni || decision_departs);
  a_dequeue_last : assert property (@(posedge clk_i) !rst_ni || dequeue_last);
`else
  a_alloc_not_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue_location |-> !live_q)
  else $error("location %0d of row %0d allocated while live", track_addr_i, track_row_i);
  a_dequeue_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dequeue_location |-> live_q && live_queue_q == dequeue_queue)
  else $error("location %0d of row %0d left a queue it was not in", track_addr_i, track_row_i);
  a_dequeue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tracking_q && dequeue_queue_here |->
                   (ahead_q == '0) == (dequeue_i.addr == cell_addr_q))
  else $error("queue %0d of row %0d left out of order", track_queue_i, track_row_i);
  a_decision_departs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_i[LastPhase] && active_i && fence_i == '0 |->
                   decided_q == dequeue_i.valid)
  else $error("decision and dequeue record differ");
  a_dequeue_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dequeue_queue_here && !fence_i[track_row_i] |->
                   dequeue_i.last == (length_q == (COUNT_W + 1)'(1)))
  else $error("queue %0d of row %0d: last-cell bit of the dequeue record wrong", track_queue_i,
              track_row_i);
`endif

endmodule
