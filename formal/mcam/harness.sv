// Proof harness of the multicast address manager: free arrivals and reinits, and copies
// that depart in order from one multicast queue (class 0) per crosspoint, through the
// arbiter's pick at phase 1, the queue bank's head copy from phase 2, the decision at phase
// 4 and the dequeue record at phase 7. Fences are left out. Decisions may be flush
// discards, and the marking settings are held for the whole run.

module formal_mcam
  import rdg_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     wait_i,
    input arrival_t   [ NUM_INPUTS-1:0]             arrival_i,
    input logic       [NUM_OUTPUTS-1:0]             pick_mc_i,
    input logic       [NUM_OUTPUTS-1:0][INPUT_W-1:0] decide_row_i,
    input logic       [NUM_OUTPUTS-1:0]             discard_i,
    input logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Reset in the first clock only, then aligned slots with free waiting clocks
  logic first_q;
  logic rst_n;
  logic [SLOT_CYCLES-1:0] phase;

  formal_slots u_slots (
      .clk_i    (clk_i),
      .wait_i   (wait_i),
      .first_o  (first_q),
      .rst_no   (rst_n),
      .phase_o  (phase),
      .waiting_o()
  );

  // Settings held for the whole run
  logic [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area;
  logic [INPUT_W-1:0] track_row;
  mark_cfg_t [NUM_OUTPUTS-1:0] mark_cfg;

  always_ff @(posedge clk_i) begin
    mc_area <= mc_area;
    track_row <= track_row;
    mark_cfg <= mark_cfg;
  end

  mc_alloc_t [NUM_INPUTS-1:0] mc_alloc;
  violation_t [NUM_INPUTS-1:0] violation;
  mc_record_t [NUM_OUTPUTS-1:0] mc_release;
  logic [NUM_OUTPUTS-1:0] mc_backlog;

  // Queues of class 0, one per crosspoint, as the queue bank holds them
  localparam int unsigned QueueDepth = MC_AREA_MAX;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][QueueCountW-1:0] queue_count_q;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][QueueDepth-1:0][ADDR_W-1:0] queue_addr_q;
  logic [NUM_OUTPUTS-1:0] picked_q;
  logic [NUM_OUTPUTS-1:0] decided_q;
  logic [NUM_OUTPUTS-1:0][INPUT_W-1:0] decided_row_q;
  logic [NUM_OUTPUTS-1:0] discarded_q;
  logic [NUM_OUTPUTS-1:0][QueueCountW-1:0] decided_count_q;
  pick_t [NUM_OUTPUTS-1:0] pick;
  mc_head_t [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] head;
  decision_t [NUM_OUTPUTS-1:0] decision;
  dequeue_t [NUM_OUTPUTS-1:0] dequeue;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence_i;

  assign fence_i = '0;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      pick[o] = '0;
      pick[o].valid = phase[1] && pick_mc_i[o];
      pick[o].cell_type = CELL_MULTICAST;
      decision[o] = '0;
      decision[o].valid = phase[4] && picked_q[o];
      decision[o].cell_type = CELL_MULTICAST;
      decision[o].row = decide_row_i[o];
      decision[o].discard = discard_i[o];
      dequeue[o] = '0;
      dequeue[o].valid = phase[LastPhase] && decided_q[o];
      dequeue[o].cell_type = CELL_MULTICAST;
      dequeue[o].row = decided_row_q[o];
      dequeue[o].addr = queue_addr_q[o][decided_row_q[o]][0];
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        head[o][row].valid = queue_count_q[o][row] != '0;
        head[o][row].addr = queue_addr_q[o][row][0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      queue_count_q <= '0;
      picked_q <= '0;
      decided_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        if (phase[1]) picked_q[o] <= pick_mc_i[o];
        if (phase[4]) begin
          decided_q[o] <= picked_q[o];
          decided_row_q[o] <= decide_row_i[o];
          discarded_q[o] <= discard_i[o];
          decided_count_q[o] <= queue_count_q[o][decide_row_i[o]];
        end
      end
      if (phase[LastPhase]) begin
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
            logic [QueueCountW-1:0] count;
            logic [QueueDepth-1:0][ADDR_W-1:0] addr;
            count = queue_count_q[o][row];
            addr = queue_addr_q[o][row];
            if (decided_q[o] && decided_row_q[o] == INPUT_W'(row)) begin
              addr[0] = addr[1];
              count = count - 1'b1;
            end
            if (mc_alloc[row].valid && arrival_i[row].fanout[o] && !reinit_i[o][row]) begin
              addr[count[0]] = mc_alloc[row].addr;
              count = count + 1'b1;
            end
            if (reinit_i[o][row]) count = '0;
            queue_count_q[o][row] <= count;
            queue_addr_q[o][row] <= addr;
          end
        end
      end
    end
  end

  rdg_mcam u_mcam (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (1'b1),
      .arrival_i      (arrival_i),
      .fence_i        (fence_i),
      .mc_area_i      (mc_area),
      .pick_i         (pick),
      .mc_head_i      (head),
      .decision_i     (decision),
      .dequeue_i      (dequeue),
      .reinit_i       (reinit_i),
      .occ_query_i    ('0),
      .immediate_i    ('0),
      .mc_alloc_o     (mc_alloc),
      .violation_o    (violation),
      .fence_release_o(),
      .reinit_release_o(),
      .records_pending_o(),
      .fence_drop_o   (),
      .mc_release_o   (mc_release),
      .mc_occupancy_o (),
      .mark_cfg_i     (mark_cfg),
      .mc_backlog_o   (mc_backlog)
  );

  rdg_mcam_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .aligned_i   (1'b1),
      .arrival_i   (arrival_i),
      .fence_i     (fence_i),
      .mc_area_i   (mc_area),
      .dequeue_i   (dequeue),
      .reinit_i    (reinit_i),
      .mc_alloc_i  (mc_alloc),
      .violation_i (violation),
      .mc_release_i(mc_release),
      .track_row_i (track_row)
  );

  // Reachability: a full pool, more allocations than addresses, and a release record
  logic [3:0] allocations_q;
  logic record_here;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      allocations_q <= '0;
    end else begin
      if (mc_alloc[track_row].valid && allocations_q != '1) allocations_q <= allocations_q + 4'd1;
    end
  end

  assign record_here = (mc_release[0].valid && mc_release[0].row == track_row)
                    || (mc_release[1].valid && mc_release[1].row == track_row);

  c_violation : cover property (@(posedge clk_i)
                                rst_n && violation[track_row].valid && mc_area[track_row] != '0);
  c_reuse : cover property (@(posedge clk_i) rst_n && 32'(allocations_q) > 32'(mc_area[track_row])
                                             && mc_area[track_row] > 1);
  c_record : cover property (@(posedge clk_i) rst_n && record_here);

  // Multicast backlog: the copies that the decided queue held at phase 4, with the decided
  // copy, are the fan-out bits of its row and output before the slot's clears
  logic [NUM_OUTPUTS-1:0] backlog_expected;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      backlog_expected[o] = phase[LastPhase] && decided_q[o] && mark_cfg[o].mc_backlog != '0
                         && 32'(decided_count_q[o]) >= 32'(mark_cfg[o].mc_backlog);
    end
  end

`ifdef FORMAL_COUNT
  a_mc_backlog : assert property (@(posedge clk_i) !rst_n || mc_backlog == backlog_expected);
`endif

  c_mark_mc_backlog : cover property (@(posedge clk_i) rst_n && mc_backlog[0]
                                      && mark_cfg[0].mc_backlog > 1);
  c_mark_count_cleared_by_flush : cover property (@(posedge clk_i)
                                                  rst_n && phase[LastPhase] && decided_q[1]
                                                  && discarded_q[1] && mc_backlog[1]);

  // Environment: class 0 only, a multicast pick only when some queue of the output holds
  // a cell, and the decided row's queue holding one
  logic [NUM_OUTPUTS-1:0] any_queued;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_queued
    assign any_queued[o] = queue_count_q[o] != '0;
  end

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) assume (arrival_i[row].cls == '0);
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      assume (!(phase[1] && pick_mc_i[o] && !any_queued[o]));
      assume (!(phase[4] && picked_q[o] && queue_count_q[o][decide_row_i[o]] == '0));
    end
    assume (phase[LastPhase] || reinit_i == '0);
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      assume (mc_area[row] <= COUNT_W'(MC_AREA_MAX));
    end
  end

endmodule
