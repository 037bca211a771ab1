// Proof harness of the sharing state of one queue bank at unicast areas of 4 to 16
// locations, where domains lend and take back. The harness drives rdg_qm_share as the bank
// does, with its own occupancy of each domain in place of the free-list manager's, and
// judges the allocations from its own copy of the settings.

module formal_qm_share_unit
  import rdg_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         wait_i,
    input logic                                         start_i,
    input port_mode_e                                   mode_i,
    input share_cfg_t                                   share_cfg_i,
    input logic         [LIMIT_W-1:0]                   uc_limit_i,
    input logic         [BANK_ROWS-1:0]                 request_i,
    input logic         [BANK_ROWS-1:0][SUBPORT_W-1:0]  request_subport_i,
    input logic                                         decide_i,
    input logic         [BANK_ROW_W-1:0]                decide_row_i,
    input logic         [SUBPORT_W-1:0]                 decide_subport_i,
    input logic         [BANK_ROWS-1:0]                 reinit_i,
    input ctrl_record_t                                 ctrl_i,
    input logic                                         look_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;
  localparam int unsigned SumW = ALLOC_W + 2;
  localparam int unsigned UnicastMin = 4;
  localparam int unsigned UnicastMax = 16;

  // Reset, phases and waiting clocks
  logic first;
  logic rst_n;
  logic [SLOT_CYCLES-1:0] phase;
  logic waiting;

  formal_slots u_slots (
      .clk_i    (clk_i),
      .wait_i   (wait_i),
      .first_o  (first),
      .rst_no   (rst_n),
      .phase_o  (phase),
      .waiting_o(waiting)
  );

  // The bank is active from the end of its init sweep, which may come at any clock
  logic active_q;

  always_ff @(posedge clk_i) begin
    if (first) active_q <= 1'b0;
    else if (start_i) active_q <= 1'b1;
  end

  // Unicast area of each crosspoint, held for the whole run: a flop with a free start value
  logic [BANK_ROWS-1:0][COUNT_W-1:0] unicast;

  always_ff @(posedge clk_i) unicast <= unicast;

  // Copies of the settings one clock late, as the bank keeps them. They leave reset at
  // zero, so the settings of the first clock after reset come as a change.
  port_mode_e         mode_q;
  share_cfg_t         cfg_q;
  logic [LIMIT_W-1:0] limit_q;
  logic               second_q;

  always_ff @(posedge clk_i) begin
    second_q <= first;
    if (first) begin
      mode_q  <= MODE_PORT;
      cfg_q   <= '0;
      limit_q <= '0;
    end else begin
      mode_q  <= mode_i;
      cfg_q   <= share_cfg_i;
      limit_q <= uc_limit_i;
    end
  end

  logic                              sharing;
  logic                              change;
  logic [BANK_ROWS-1:0][ALLOC_W-1:0] guarantee_in;

  assign sharing = mode_q == MODE_SUBPORT && cfg_q.enable;
  assign change = mode_i != mode_q || share_cfg_i != cfg_q || uc_limit_i != limit_q;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_guarantee
    assign guarantee_in[row] = share_guarantee(cfg_q, COUNT_W'(XP_DEPTH) - unicast[row], limit_q);
  end

  // Decision of phase 4, held until the next one as the bank holds it
  logic                  dec_valid_q;
  logic [BANK_ROW_W-1:0] dec_row_q;
  logic [SUBPORT_W-1:0]  dec_subport_q;
  logic                  dec_lend_q;
  logic                  dec_take_q;

  share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] flags;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][ALLOC_W-1:0] allocation;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] mark;
  logic [SUBPORT_W-1:0] decide_area;

  assign decide_area = (mode_q == MODE_SUBPORT) ? decide_subport_i : '0;

  always_ff @(posedge clk_i) begin
    if (first) begin
      dec_valid_q   <= 1'b0;
      dec_row_q     <= '0;
      dec_subport_q <= '0;
      dec_lend_q    <= 1'b0;
      dec_take_q    <= 1'b0;
    end else if (phase[4]) begin
      dec_valid_q   <= decide_i;
      dec_row_q     <= decide_row_i;
      dec_subport_q <= decide_area;
      dec_lend_q    <= decide_i && flags[decide_row_i][decide_area].lend;
      dec_take_q    <= decide_i && flags[decide_row_i][decide_area].take;
    end
  end

  // Occupancy of each domain. An arrival is refused when its area is full, at the
  // allocation when sharing and at the fixed area size otherwise, and the decided cell
  // leaves at phase 7 of its slot.
  logic alloc_clock;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] count_q, count_d;
  logic [BANK_ROWS-1:0] arrive;
  logic [BANK_ROWS-1:0][SUBPORT_W-1:0] arrive_area;
  logic departing;

  assign alloc_clock = phase[LastPhase] && active_q;
  assign departing = alloc_clock && dec_valid_q;

  always_comb begin
    count_d = count_q;
    for (int row = 0; row < BANK_ROWS; row++) begin
      logic [COUNT_W-1:0] size;
      logic [COUNT_W-1:0] held;
      arrive_area[row] = (mode_q == MODE_SUBPORT) ? request_subport_i[row] : '0;
      size = (mode_q == MODE_SUBPORT) ? unicast[row] >> 2 : unicast[row];
      held = count_q[row][arrive_area[row]];
      arrive[row] = alloc_clock && request_i[row]
                 && (sharing ? ALLOC_W'(held) < allocation[row][arrive_area[row]] : held < size);
      if (arrive[row]) count_d[row][arrive_area[row]] = held + COUNT_W'(1);
    end
    if (departing) count_d[dec_row_q][dec_subport_q] = count_d[dec_row_q][dec_subport_q] - COUNT_W'(1);
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (reinit_i[row]) count_d[row] = '0;
    end
  end

  always_ff @(posedge clk_i) count_q <= first ? '0 : count_d;

  rdg_qm_share #(
      .BANK_GROUP  (0),
      .OUTPUT_INDEX(0)
  ) u_share (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .active_i        (active_q),
      .share_i         (sharing),
      .shift_i         (cfg_q.shift),
      .limit_i         (limit_q),
      .unicast_size_i  (unicast),
      .guarantee_i     (guarantee_in),
      .change_i        ({BANK_ROWS{change}}),
      .reinit_i        (reinit_i),
      .ctrl_i          (ctrl_i),
      .depart_i        (dec_valid_q),
      .depart_row_i    (dec_row_q),
      .depart_subport_i(dec_subport_q),
      .depart_lend_i   (dec_lend_q),
      .depart_take_i   (dec_take_q),
      .arrive_i        (arrive),
      .arrive_subport_i(arrive_area),
      .area_count_i    (count_q),
      .area_next_i     (count_d),
      .look_i          (look_i),
      .alloc_o         (allocation),
      .share_flags_o   (flags),
      .recall_mark_o   (mark),
      .recall_clear_o  ()
  );

  // A settings change takes effect by the end of the slot after the one it comes in, so a
  // boundary is judged only when the whole slot before it was quiet. The bank applies a
  // change at the end of its own slot, or of the next one when it comes in phase 7 or a
  // waiting clock (late_q, late_before_q).
  logic moved;
  logic moved_q;
  logic late_q;
  logic late_before_q;

  assign moved = change || !active_q;

  always_ff @(posedge clk_i) begin
    if (first) begin
      moved_q <= 1'b1;
      late_q  <= 1'b0;
      late_before_q <= 1'b0;
    end else begin
      moved_q <= phase[0] ? moved : (moved_q || moved);
      late_q  <= phase[0] ? 1'b0 : (late_q || (moved && (phase[LastPhase] || phase == '0)));
      if (phase[0]) late_before_q <= late_q;
    end
  end

  // U, G and L of each crosspoint from the harness's own settings
  logic [BANK_ROWS-1:0][ALLOC_W-1:0] guarantee;
  logic [BANK_ROWS-1:0][SumW-1:0] total;
  logic judged;
  logic [BANK_ROWS-1:0] sum_ok;
  logic [BANK_ROWS-1:0] bounds_ok;
  logic [BANK_ROWS-1:0] held_ok;

  assign judged = rst_n && phase[0] && !moved_q && sharing;

  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      guarantee[row] = ALLOC_W'(cfg_q.guarantee);
      if (ALLOC_W'(unicast[row] >> 2) < guarantee[row]) guarantee[row] = ALLOC_W'(unicast[row] >> 2);
      if (ALLOC_W'(limit_q) < guarantee[row]) guarantee[row] = ALLOC_W'(limit_q);
      total[row] = '0;
      bounds_ok[row] = 1'b1;
      held_ok[row] = 1'b1;
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        total[row] = total[row] + SumW'(allocation[row][sub]);
        bounds_ok[row] = bounds_ok[row] && allocation[row][sub] >= guarantee[row]
                      && allocation[row][sub] <= ALLOC_W'(limit_q);
        held_ok[row] = held_ok[row] && ALLOC_W'(count_q[row][sub]) <= allocation[row][sub];
      end
      sum_ok[row] = total[row] <= SumW'(unicast[row]);
    end
  end

  a_share_sum : assert property (@(posedge clk_i) !judged || sum_ok == '1);
  a_share_bounds : assert property (@(posedge clk_i) !judged || bounds_ok == '1);
  a_share_held : assert property (@(posedge clk_i) !judged || held_ok == '1);

  // Domain granted by the control record of this slot, from phase 4 to its end
  logic                  grant_q;
  logic [BANK_ROW_W-1:0] grant_row_q;
  logic [SUBPORT_W-1:0]  grant_subport_q;

  always_ff @(posedge clk_i) begin
    if (first) begin
      grant_q <= 1'b0;
      grant_row_q <= '0;
      grant_subport_q <= '0;
    end else if (phase[4]) begin
      grant_q <= ctrl_i.kind == CTRL_GRANT && ctrl_i.scope == SCOPE_DOMAIN && !ctrl_i.mc;
      grant_row_q <= BANK_ROW_W'(ctrl_i.row);
      grant_subport_q <= ctrl_i.subport;
    end
  end

  // Environment
  logic [BANK_ROWS-1:0] empty;

  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      empty[row] = count_q[row] == '0;
      assume (unicast[row] >= COUNT_W'(UnicastMin) && unicast[row] <= COUNT_W'(UnicastMax));
      // A crosspoint is reinitialized at phase 7 once its queues are empty
      assume (!reinit_i[row] || (phase[LastPhase] && empty[row]));
      // The output is disabled or draining while its settings change, so no cell arrives
      // for it until the change has been applied
      assume (!(moved || moved_q || late_before_q) || !request_i[row]);
      // A grant ends a revoke after the drain time, and a reinit comes once the input is
      // drained, so no cell of the domain or the crosspoint arrives in their slot
      assume (!(grant_q && grant_row_q == BANK_ROW_W'(row) && request_i[row]
                && arrive_area[row] == grant_subport_q));
      assume (!(reinit_i[row] && request_i[row]));
    end
    // Settings as the registers store them, changed only while the column holds no cell
    assume (share_cfg_i.guarantee >= GUARANTEE_W'(1)
            && share_cfg_i.guarantee <= GUARANTEE_W'(GUARANTEE_MAX));
    assume (uc_limit_i != '0);
    assume (first || !change || empty == '1);
    // A decision in phase 4 names a domain that holds a cell. Control records come in
    // phase 4 and looks in phase 7 only.
    assume (!(phase[4] && decide_i) || count_q[decide_row_i][decide_area] != '0);
    assume (phase[4] || ctrl_i.kind == CTRL_NONE);
    assume (phase[LastPhase] || !look_i);
`ifdef FORMAL_SHARE_COVER
    // The cover task keeps to one sharing crosspoint of 8 locations with G = 1, settings
    // fixed from the start and control records of its own domains, so that the solver
    // reaches a take-back and a mark within its depth.
    assume (mode_i == MODE_SUBPORT && share_cfg_i.enable && share_cfg_i.guarantee == GUARANTEE_W'(1));
    assume (first || second_q || !change);
    assume (unicast[0] == COUNT_W'(8) && request_i[BANK_ROWS-1:1] == '0);
    assume (!decide_i || decide_row_i == '0);
    assume (ctrl_i.kind == CTRL_NONE || (ctrl_i.scope == SCOPE_DOMAIN && ctrl_i.row == '0
                                         && ctrl_i.output_index == '0 && !ctrl_i.mc));
    // A take-back needs the pool to fall below a domain's allocation less G. With k = 0 and
    // two sending sub-ports that takes four departures: sub-port 0 borrows two locations,
    // sub-port 1 one, and the next departure of sub-port 0 finds T = 2 below its A = 3. We
    // keep the solver on that path with no waits, reinits or revokes and a limit of U.
    assume (share_cfg_i.shift == '0 && uc_limit_i == LIMIT_W'(8));
    assume (!wait_i && reinit_i == '0 && ctrl_i.kind != CTRL_REVOKE);
    assume (request_subport_i[0] < SUBPORT_W'(2) && decide_subport_i < SUBPORT_W'(2));
`endif
  end

  // Induction invariants. The allocation properties above hold only at judged boundaries,
  // so they are not inductive on their own. These hold in every clock after reset and
  // carry the proof between boundaries: the allocations of a settled crosspoint, its flags
  // against our own evaluation, the held decision, and the quiet time around a change.
  typedef share_flags_t [NUM_SUBPORTS-1:0] row_flags_t;
  localparam int unsigned ExpectW = SumW + (1 << SHARE_SHIFT_W);

  // Flags of a crosspoint by the rule of the specification: with F = U - sum(A) and
  // T = G + F * 2^k, lend while A < T, A < L and F >= 1, take back while A > T and A > G
  function automatic row_flags_t expected_flags(
      logic [NUM_SUBPORTS-1:0][ALLOC_W-1:0] row_alloc, logic [COUNT_W-1:0] size,
      logic [ALLOC_W-1:0] floor_alloc, logic [LIMIT_W-1:0] limit,
      logic [SHARE_SHIFT_W-1:0] shift);
    row_flags_t result;
    logic signed [ExpectW-1:0] free;
    logic signed [ExpectW-1:0] scaled;
    logic signed [ExpectW-1:0] threshold;
    logic signed [ExpectW-1:0] value;
    logic signed [ExpectW-1:0] floor_value;
    logic signed [ExpectW-1:0] limit_value;
    free = ExpectW'(size);
    for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
      value = ExpectW'(row_alloc[sub]);
      free = free - value;
    end
    scaled = free;
    for (int step = 0; step < (1 << SHARE_SHIFT_W) - 1; step++) begin
      if (step < int'(shift)) scaled = scaled + scaled;
    end
    floor_value = ExpectW'(floor_alloc);
    limit_value = ExpectW'(limit);
    threshold = floor_value + scaled;
    for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
      value = ExpectW'(row_alloc[sub]);
      result[sub].lend = value < threshold && value < limit_value && free > 0;
      result[sub].take = value > threshold && value > floor_value;
    end
    return result;
  endfunction

  logic                 decision_held;
  logic                 flags_window;
  logic [BANK_ROWS-1:0] settled;
  logic [BANK_ROWS-1:0] evaluating;
  logic [BANK_ROWS-1:0] at_guarantee;
  logic [BANK_ROWS-1:0] flags_ok;
  logic [BANK_ROWS-1:0] alloc_ok;
  logic [BANK_ROWS-1:0] apply_ok;

  assign decision_held = dec_valid_q && (phase[5] || phase[6] || phase[LastPhase]);
  assign flags_window = |phase[LastPhase:2];

  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      settled[row] = sharing && !u_share.pending_q[row];
      evaluating[row] = u_share.eval_apply_q[row]
                     || (u_share.eval_depart_q && dec_row_q == BANK_ROW_W'(row))
                     || (u_share.eval_grant_q && u_share.ctrl_row_q == BANK_ROW_W'(row));
      at_guarantee[row] = 1'b1;
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        at_guarantee[row] = at_guarantee[row] && allocation[row][sub] == guarantee[row];
      end
      flags_ok[row] = flags[row] == expected_flags(allocation[row], unicast[row], guarantee[row],
                                                   limit_q, cfg_q.shift);
      alloc_ok[row] = sum_ok[row] && bounds_ok[row] && held_ok[row];
      apply_ok[row] = !u_share.eval_apply_q[row] || at_guarantee[row];
    end
  end

  // Phases and settings
  a_wait_last_phase : assert property (@(posedge clk_i) !rst_n || !u_slots.waiting_q
      || u_slots.phase_count_q == PHASE_W'(LastPhase));
  a_settings_stored : assert property (@(posedge clk_i) !rst_n || second_q
      || (cfg_q.guarantee >= GUARANTEE_W'(1) && cfg_q.guarantee <= GUARANTEE_W'(GUARANTEE_MAX)
          && limit_q != '0));

  // A change is pending only in the quiet time after it, and no cell is held then
  a_inactive_moved : assert property (@(posedge clk_i) !rst_n || active_q || moved_q);
  a_late_moved : assert property (@(posedge clk_i) !rst_n || !late_q || moved_q);
  a_pending_quiet : assert property (@(posedge clk_i) !rst_n || u_share.pending_q == '0
      || moved_q || (late_before_q && |phase[LastPhase:1]));
  a_pending_late : assert property (@(posedge clk_i) !rst_n || flags_window || phase[1]
      || !active_q || u_share.pending_q == '0 || late_q);
  a_quiet_empty : assert property (@(posedge clk_i) !rst_n || !(moved_q || late_before_q)
      || count_q == '0);

  // The decision from phase 4 to its departure
  a_decided_held : assert property (@(posedge clk_i) !rst_n || !decision_held
      || count_q[dec_row_q][dec_subport_q] != '0);
  a_decided_flags : assert property (@(posedge clk_i) !rst_n || !decision_held
      || (dec_lend_q == flags[dec_row_q][dec_subport_q].lend
          && dec_take_q == flags[dec_row_q][dec_subport_q].take));
  a_grant_copy : assert property (@(posedge clk_i) !rst_n || !u_share.grant_q
      || (grant_q && grant_row_q == u_share.ctrl_row_q
          && grant_subport_q == u_share.ctrl_subport_q));

  // Settled crosspoints: the allocation bounds in every clock, and flags that match a
  // fresh evaluation except in rows that wait for their phase 1 evaluation
  a_evaluated_by_phase2 : assert property (@(posedge clk_i) !rst_n || !flags_window
      || (!u_share.eval_depart_q && !u_share.eval_grant_q && u_share.eval_apply_q == '0));
  a_settled_alloc : assert property (@(posedge clk_i) !rst_n || (alloc_ok | ~settled) == '1);
  a_settled_flags : assert property (@(posedge clk_i) !rst_n
      || (flags_ok | evaluating | ~settled) == '1);
  a_settled_apply : assert property (@(posedge clk_i) !rst_n || (apply_ok | ~settled) == '1);

  // Reachability: a loan, a take-back, a recall mark, and loans out at a judged boundary
  logic loans_out;

  always_comb begin
    loans_out = 1'b0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        loans_out = loans_out || allocation[row][sub] > guarantee[row];
      end
    end
  end

  c_loan : cover property (@(posedge clk_i) rst_n && departing && dec_lend_q && sharing);
  c_take : cover property (@(posedge clk_i) rst_n && departing && dec_take_q && sharing);
  c_mark : cover property (@(posedge clk_i) rst_n && sharing && mark != '0);
  c_judged_loans : cover property (@(posedge clk_i) judged && loans_out);

endmodule
