// Proof harness of the allocations of one queue bank: free arrivals, decisions with the
// bank's own flags, control records, looks and sharing settings

module formal_qm_share
  import rdg_pkg::*;
(
    input logic                         clk_i,
    input logic                         wait_i,
    input arrival_t     [BANK_ROWS-1:0] arrival_i,
    input mc_alloc_t    [BANK_ROWS-1:0] mc_alloc_i,
    input decision_t                    decision_i,
    input logic         [BANK_ROWS-1:0] reinit_i,
    input share_cfg_t                   share_cfg_i,
    input logic         [  LIMIT_W-1:0] uc_limit_i,
    input ctrl_record_t                 ctrl_i,
    input logic                         look_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;
  localparam int unsigned SumW = ALLOC_W + 2;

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

  // Mode and multicast areas held for the whole run: flops with a free start value
  port_mode_e mode;
  logic [BANK_ROWS-1:0][COUNT_W-1:0] mc_area;

  always_ff @(posedge clk_i) begin
    mode <= mode;
    mc_area <= mc_area;
  end

  logic init_done;
  logic [BANK_ROWS-1:0][XP_QUEUES-1:0] nonempty;
  logic [BANK_ROWS-1:0] enqueue;
  dequeue_t dequeue;
  share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] share_flags;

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
      .mark_cfg_i      ('0),
      .reinit_i        (reinit_i),
      .share_cfg_i     (share_cfg_i),
      .uc_limit_i      (uc_limit_i),
      .ctrl_i          (ctrl_i),
      .look_i          (look_i),
      .scrub_enable_i  (1'b0),
      .inject_i        ('0),
      .inject_done_o   (),
      .init_done_o     (init_done),
      .nonempty_o      (nonempty),
      .fence_o         (),
      .enqueue_o       (enqueue),
      .enqueue_addr_o  (),
      .violation_o     (),
      .violation_area_o(),
      .fence_drop_o    (),
      .dequeue_o       (dequeue),
      .mc_head_o       (),
      .area_count_o    (),
      .ram_single_o    (),
      .ram_double_o    (),
      .cells_lost_o    (),
      .share_flags_o   (share_flags),
      .recall_mark_o   (),
      .recall_clear_o  ()
  );

  // Settings the bank worked with in the last clock, and whether they or the bank's
  // readiness moved in this slot (moved_q). A change takes effect by the end of the slot
  // after the one it comes in, so a boundary is judged only when the whole slot before it
  // was quiet. The bank applies a change at the end of its own slot, or of the next one
  // when it comes in phase 7 or a waiting clock (late_q, late_before_q).
  share_cfg_t         cfg_q;
  logic [LIMIT_W-1:0] limit_q;
  logic               moved;
  logic               moved_q;
  logic               late_q;
  logic               late_before_q;

  assign moved = share_cfg_i != cfg_q || uc_limit_i != limit_q || !init_done;

  always_ff @(posedge clk_i) begin
    if (first) begin
      cfg_q   <= '0;
      limit_q <= '0;
      moved_q <= 1'b1;
      late_q  <= 1'b0;
      late_before_q <= 1'b0;
    end else begin
      cfg_q   <= share_cfg_i;
      limit_q <= uc_limit_i;
      moved_q <= phase[0] ? moved : (moved_q || moved);
      late_q  <= phase[0] ? 1'b0 : (late_q || (moved && (phase[LastPhase] || phase == '0)));
      if (phase[0]) late_before_q <= late_q;
    end
  end

  // U, G and L of each crosspoint from the harness's own settings
  logic [BANK_ROWS-1:0][ALLOC_W-1:0] unicast;
  logic [BANK_ROWS-1:0][ALLOC_W-1:0] guarantee;
  logic [BANK_ROWS-1:0][SumW-1:0] total;
  logic sharing;
  logic judged;
  logic [BANK_ROWS-1:0] sum_ok;
  logic [BANK_ROWS-1:0] bounds_ok;

  assign sharing = mode == MODE_SUBPORT && cfg_q.enable;
  assign judged = rst_n && phase[0] && !moved_q && sharing;

  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      unicast[row] = ALLOC_W'(XP_DEPTH) - ALLOC_W'(mc_area[row]);
      guarantee[row] = ALLOC_W'(cfg_q.guarantee);
      if (ALLOC_W'(unicast[row] >> 2) < guarantee[row]) guarantee[row] = unicast[row] >> 2;
      if (ALLOC_W'(limit_q) < guarantee[row]) guarantee[row] = ALLOC_W'(limit_q);
      total[row] = '0;
      bounds_ok[row] = 1'b1;
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        total[row] = total[row] + SumW'(u_bank.allocation[row][sub]);
        bounds_ok[row] = bounds_ok[row] && u_bank.allocation[row][sub] >= guarantee[row]
                      && u_bank.allocation[row][sub] <= ALLOC_W'(limit_q);
      end
      sum_ok[row] = total[row] <= SumW'(unicast[row]);
    end
  end

  a_share_sum : assert property (@(posedge clk_i) !judged || sum_ok == '1);
  a_share_bounds : assert property (@(posedge clk_i) !judged || bounds_ok == '1);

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

  // Environment
  logic [BANK_ROWS-1:0] mc_ok;
  logic [QUEUE_W-1:0] decided_queue;
  logic decision_ok;
  logic flags_ok;
  logic [BANK_ROWS-1:0] reinit_ok;
  share_flags_t decided_flags;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_env
    assign mc_ok[row] = !(mc_alloc_i[row].valid
                          && (COUNT_W'(mc_alloc_i[row].addr) >= mc_area[row]
                              || mc_live_q[row][mc_alloc_i[row].addr]));
    assign reinit_ok[row] = !reinit_i[row] || (phase[LastPhase] && nonempty[row] == '0);
  end

  assign decided_queue = (decision_i.cell_type == CELL_MULTICAST)
                       ? mc_queue(decision_i.cls)
                       : uc_queue((mode == MODE_SUBPORT) ? decision_i.subport : '0, decision_i.cls);
  assign decision_ok = !(phase[4] && decision_i.valid
                         && !nonempty[BANK_ROW_W'(decision_i.row)][decided_queue]);

  // The arbiter copies the decided domain's flags, low for multicast
  assign decided_flags = share_flags[BANK_ROW_W'(decision_i.row)][decision_i.subport];
  assign flags_ok = (decision_i.cell_type == CELL_MULTICAST)
                  ? !decision_i.lend && !decision_i.take
                  : decision_i.lend == decided_flags.lend && decision_i.take == decided_flags.take;

  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      assume (arrival_i[row].cls < CLASS_W'(2));
      assume (COUNT_W'(mc_area[row]) <= COUNT_W'(MC_AREA_MAX));
`ifdef RDG_SIZE_FORMAL
      // A unicast range below four locations has no guarantee of one per sub-port. The
      // shipped sizes never have one (MC_AREA_MAX is half of XP_DEPTH), so the formal
      // size keeps the whole crosspoint unicast.
      assume (mc_area[row] == '0);
`endif
    end
    assume (mc_ok == '1);
    assume (decision_ok);
    assume (!decision_i.valid || flags_ok);
    assume (reinit_ok == '1);
    // Settings as the registers store them, changed only while the column holds no cell.
    // The output is disabled or draining then, so no cell arrives for it until the change
    // has been applied.
    assume (share_cfg_i.guarantee >= GUARANTEE_W'(1)
            && share_cfg_i.guarantee <= GUARANTEE_W'(GUARANTEE_MAX));
    assume (uc_limit_i != '0);
    assume (first || (share_cfg_i == cfg_q && uc_limit_i == limit_q) || nonempty == '0);
    for (int row = 0; row < BANK_ROWS; row++) begin
      assume (!(moved || moved_q || late_before_q) || !arrival_i[row].valid
              || !arrival_i[row].fanout[0]);
    end
    // Control record in phase 4 and looks in phase 7 only
    assume (phase[4] || ctrl_i.kind == CTRL_NONE);
    assume (phase[LastPhase] || !look_i);
  end

  // Reachability: a loan, a take-back, loans out at a judged boundary, and a settings
  // change while loans are out
  logic loans_out;

  always_comb begin
    loans_out = 1'b0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        loans_out = loans_out || u_bank.allocation[row][sub] > guarantee[row];
      end
    end
  end

  c_loan : cover property (@(posedge clk_i) rst_n && phase[4] && decision_i.valid
                           && decision_i.lend && sharing);
  c_take : cover property (@(posedge clk_i) rst_n && phase[4] && decision_i.valid
                           && decision_i.take && sharing);
  c_judged_loans : cover property (@(posedge clk_i) judged && loans_out);
  c_change_with_loans : cover property (@(posedge clk_i) rst_n && sharing && loans_out
                                        && (share_cfg_i != cfg_q || uc_limit_i != limit_q));

endmodule
