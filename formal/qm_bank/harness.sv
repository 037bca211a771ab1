// Proof harness of one queue bank: free arrivals and decisions under the rules that the
// header receiver, the multicast address manager and the arbiter keep

module formal_qm_bank
  import rdg_pkg::*;
(
    input logic                           clk_i,
    input logic                           wait_i,
    input arrival_t   [    BANK_ROWS-1:0] arrival_i,
    input mc_alloc_t  [    BANK_ROWS-1:0] mc_alloc_i,
    input decision_t                      decision_i,
    input mark_cfg_t                      mark_cfg_i,
    input logic       [    BANK_ROWS-1:0] reinit_i,
    input logic                           track_pick_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Reset, phases and waiting clocks
  logic first;
  logic rst_n;
  logic [SLOT_CYCLES-1:0] phase;
  logic [SLOT_CYCLES-1:0] phase_next;
  logic waiting;

  formal_slots u_slots (
      .clk_i    (clk_i),
      .wait_i   (wait_i),
      .first_o  (first),
      .rst_no   (rst_n),
      .phase_o  (phase),
      .phase_next_o(phase_next),
      .waiting_o(waiting)
  );

  // Settings held for the whole run: flops with a free start value and no reset
  port_mode_e mode;
  logic [BANK_ROWS-1:0][COUNT_W-1:0] mc_area;
  logic scrub_enable;
  logic [BANK_ROW_W-1:0] track_row;
  logic [ADDR_W-1:0] track_addr;
  logic [QUEUE_W-1:0] track_queue;

  always_ff @(posedge clk_i) begin
    mode <= mode;
    mc_area <= mc_area;
    scrub_enable <= scrub_enable;
    track_row <= track_row;
    track_addr <= track_addr;
    track_queue <= track_queue;
  end

  logic init_done;
  logic [BANK_ROWS-1:0][XP_QUEUES-1:0] nonempty;
  logic [BANK_ROWS-1:0] fence;
  logic [BANK_ROWS-1:0] enqueue;
  logic [BANK_ROWS-1:0][ADDR_W-1:0] enqueue_addr;
  dequeue_t dequeue;

  rdg_qm_bank #(
      .BANK_GROUP  (0),
      .OUTPUT_INDEX(0)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .phase_next_i    (phase_next),
      .aligned_i       (1'b1),
      .aligned_next_i  (1'b1),
      .arrival_i       (arrival_i),
      .mc_alloc_i      (mc_alloc_i),
      .subport_mode_i  (mode),
      .mc_area_i       (mc_area),
      .decision_i      (decision_i),
      .pick_i          ('0),
      .mark_cfg_i      (mark_cfg_i),
      .reinit_i        (reinit_i),
      .share_cfg_i     ('0),
      .uc_limit_i      (LIMIT_W'(255)),
      .ctrl_i          ('0),
      .look_i          (1'b0),
      .scrub_enable_i  (scrub_enable),
      .inject_i        ('0),
      .inject_done_o   (),
      .init_done_o     (init_done),
      .nonempty_o      (nonempty),
      .fence_o         (fence),
      .enqueue_o       (enqueue),
      .enqueue_addr_o  (enqueue_addr),
      .violation_o     (),
      .violation_area_o(),
      .fence_drop_o    (),
      .dequeue_o       (dequeue),
      .mc_head_o       (),
      .area_count_o    (),
      .ram_single_o    (),
      .ram_double_o    (),
      .cells_lost_o    (),
      .share_flags_o   (),
      .recall_mark_o   (),
      .recall_clear_o  ()
  );

  rdg_qm_bank_props #(
      .BANK_GROUP  (0),
      .OUTPUT_INDEX(0)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .subport_mode_i(mode),
      .arrival_i     (arrival_i),
      .decision_i    (decision_i),
      .reinit_i      (reinit_i),
      .fence_i       (fence),
      .enqueue_i     (enqueue),
      .enqueue_addr_i(enqueue_addr),
      .dequeue_i     (dequeue),
      .active_i      (init_done),
      .track_row_i   (track_row),
      .track_addr_i  (track_addr),
      .track_queue_i (track_queue),
      .track_pick_i  (track_pick_i)
  );

  // Multicast addresses live in this column, as the multicast address manager sees them
  logic [BANK_ROWS-1:0][XP_DEPTH-1:0] mc_live_q;

  always_ff @(posedge clk_i) begin
    if (first) begin
      mc_live_q <= '0;
    end else begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        if (phase[LastPhase] && dequeue.valid && dequeue.cell_type == CELL_MULTICAST
            && BANK_ROW_W'(dequeue.row) == BANK_ROW_W'(row)) begin
          mc_live_q[row][dequeue.addr] <= 1'b0;
        end
        if (enqueue[row] && arrival_i[row].cell_type == CELL_MULTICAST) begin
          mc_live_q[row][mc_alloc_i[row].addr] <= 1'b1;
        end
        if (reinit_i[row]) begin
          mc_live_q[row] <= '0;
        end
      end
    end
  end

  // Unicast area counts and the decision's contended bit, for the marking fields of the
  // dequeue record
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] uc_count_q, uc_count_d;
  logic contended_q;
  mark_cfg_t mark_cfg_q;

  always_comb begin
    uc_count_d = uc_count_q;
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (enqueue[row] && arrival_i[row].cell_type == CELL_UNICAST) begin
        uc_count_d[row][(mode == MODE_SUBPORT) ? arrival_i[row].subport : SUBPORT_W'(0)] += 1;
      end
      if (phase[LastPhase] && dequeue.valid && dequeue.cell_type == CELL_UNICAST
          && BANK_ROW_W'(dequeue.row) == BANK_ROW_W'(row)) begin
        uc_count_d[row][dequeue.subport] -= 1;
      end
      if (reinit_i[row]) uc_count_d[row] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    mark_cfg_q <= mark_cfg_i;
    if (phase[4]) contended_q <= decision_i.contended;
    uc_count_q <= first ? '0 : uc_count_d;
  end

  logic [COUNT_W-1:0] departing_count;
  logic backlog_expected;
  logic record_ok;

  assign departing_count = uc_count_q[BANK_ROW_W'(dequeue.row)][dequeue.subport];
  assign backlog_expected = dequeue.cell_type == CELL_UNICAST && !dequeue.last
                         && mark_cfg_i.uc_backlog != '0
                         && 32'(departing_count) >= 32'(mark_cfg_i.uc_backlog);
  assign record_ok = !(phase[LastPhase] && dequeue.valid
                       && (dequeue.uc_backlog != backlog_expected
                           || dequeue.contended != contended_q));

  a_mark_record : assert property (@(posedge clk_i) !rst_n || record_ok);

  // The scrubber's phase 7 read is written back at phase 0, waiting clocks or not
  logic scrub_due_q;
  logic waited_q;

  always_ff @(posedge clk_i) begin
    waited_q <= waiting;
    if (first) scrub_due_q <= 1'b0;
    else if (phase[LastPhase]) scrub_due_q <= scrub_enable && init_done;
    else if (!waiting) scrub_due_q <= 1'b0;
  end

  a_scrub_after_wait : assert property (@(posedge clk_i) !rst_n || !(phase[0] && scrub_due_q)
                                        || (u_bank.ptr_scrub_write && u_bank.link_scrub_write));
  c_scrub_after_wait : cover property (@(posedge clk_i) rst_n && phase[0] && waited_q
                                       && u_bank.link_scrub_write);

  // Environment
  logic [BANK_ROWS-1:0] mc_ok;
  logic [QUEUE_W-1:0] decided_queue;
  logic decision_ok;
  logic [BANK_ROWS-1:0] reinit_ok;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_env
    assign mc_ok[row] = !(mc_alloc_i[row].valid
                          && (COUNT_W'(mc_alloc_i[row].addr) >= mc_area[row]
                              || mc_live_q[row][mc_alloc_i[row].addr]));
    // A crosspoint is reinitialized at phase 7 once its queues are empty
    assign reinit_ok[row] = !reinit_i[row] || (phase[LastPhase] && nonempty[row] == '0);
  end

  assign decided_queue = (decision_i.cell_type == CELL_MULTICAST)
                       ? mc_queue(decision_i.cls)
                       : uc_queue((mode == MODE_SUBPORT) ? decision_i.subport : '0, decision_i.cls);
  assign decision_ok = !(phase[4] && decision_i.valid
                         && !nonempty[BANK_ROW_W'(decision_i.row)][decided_queue]);

  // To keep the unrolling short, cells use classes 0 and 1 and sub-ports 0 and 1, so each
  // row has four unicast and two multicast queues in use.
  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      assume (arrival_i[row].cls < CLASS_W'(2) && arrival_i[row].subport < SUBPORT_W'(2));
    end
    assume (mc_ok == '1);
    assume (decision_ok);
    assume (reinit_ok == '1);
    // The marking settings change only at the start of a phase 0 clock
    assume (first || phase[0] || mark_cfg_i == mark_cfg_q);
    for (int row = 0; row < BANK_ROWS; row++) begin
      assume (COUNT_W'(mc_area[row]) <= COUNT_W'(MC_AREA_MAX));
    end
  end

  // Reachability: a pop from the free list, the tracked cell leaving behind another, and an
  // enqueue and a dequeue of one queue in one slot
  c_pop : cover property (@(posedge clk_i) rst_n && u_bank.u_ucam.pop[track_row]);
  c_leaves_second : cover property (@(posedge clk_i) rst_n && u_props.cell_leaves
                                                     && u_props.length_q >= 2);
  c_meet : cover property (@(posedge clk_i) rst_n && u_bank.enqueue_meets_dequeue);

  // Marking: a record with the unicast backlog bit, and one whose area reaches the
  // threshold but whose cell is last
  c_mark_uc_backlog : cover property (@(posedge clk_i) rst_n && dequeue.valid
                                      && dequeue.uc_backlog);
  c_mark_last_blocks : cover property (@(posedge clk_i) rst_n && dequeue.valid
                                       && dequeue.cell_type == CELL_UNICAST && dequeue.last
                                       && u_bank.deq_backlog_q);

endmodule
