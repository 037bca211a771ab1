// Queue bank testbench against reference queues (+test=NAME, +slots=N, +no_scrub, +stretch,
// for the marking test +mark=zero|one|limit|above|random and +mode=port|subport, for the
// sharing tests +share_g, +share_k, +share_limit, +case and +case_trace)
//
// Besides the queues, the reference follows each crosspoint's fresh pointer and area
// counts. Random runs also take rows out of traffic now and then, as a disable would:
// the row drains, is reinitialized and gets a new multicast area directly. With +stretch,
// waiting clocks with no phase follow phase 7 now and then, as a slot strobe out of phase
// makes them.

`timescale 1ns / 1ps

module tb_qm_bank;

  import rdg_pkg::*;
  import rdg_qm_pkg::*;
  import qm_ref_pkg::*;
  import rdg_unit_check_pkg::fail;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned GROUP = (NUM_BANK_GROUPS > 1) ? 1 : 0;
  localparam int unsigned COLUMN = (NUM_OUTPUTS > 1) ? 1 : 0;
  localparam int unsigned ROW_BASE = GROUP * BANK_ROWS;
  localparam int unsigned BANK = GROUP * NUM_OUTPUTS + COLUMN;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  // Clock and ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic       [SLOT_CYCLES-1:0]                                phase;
  logic       [SLOT_CYCLES-1:0]                                phase_next;
  logic                                                        aligned;
  logic                                                        aligned_next;
  arrival_t   [  BANK_ROWS-1:0]                                arrival;
  mc_alloc_t  [  BANK_ROWS-1:0]                                mc_alloc;
  port_mode_e                                                  mode;
  logic       [  BANK_ROWS-1:0][     COUNT_W-1:0]              mc_area;
  decision_t                                                   decision;
  pick_t                                                       pick;
  mark_cfg_t                                                   mark_cfg;
  mc_head_t   [  BANK_ROWS-1:0]                                mc_head;
  logic       [  BANK_ROWS-1:0]                                reinit;
  logic       [    COUNT_W+1:0]                                cells_lost;
  logic                                                        scrub_enable;
  inject_t                                                     inject;
  logic                                                        inject_done;
  logic                                                        init_done;
  logic       [  BANK_ROWS-1:0][   XP_QUEUES-1:0]              nonempty;
  logic       [  BANK_ROWS-1:0]                                fence;
  logic       [  BANK_ROWS-1:0]                                enqueue;
  logic       [  BANK_ROWS-1:0][      ADDR_W-1:0]              enqueue_addr;
  logic       [  BANK_ROWS-1:0]                                violation;
  logic       [  BANK_ROWS-1:0][      AREA_W-1:0]              violation_area;
  logic       [  BANK_ROWS-1:0]                                fence_drop;
  dequeue_t                                                    dequeue;
  logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_count;
  logic                                                        ram_single;
  ram_error_t                                                  ram_double;
  share_cfg_t                                                  share_cfg;
  logic       [    LIMIT_W-1:0]                                uc_limit;
  ctrl_record_t                                                ctrl;
  logic                                                        look;
  share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              share_flags;
  logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_mark;
  logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_clear;

  rdg_qm_bank #(
      .BANK_GROUP  (GROUP),
      .OUTPUT_INDEX(COLUMN)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .phase_next_i    (phase_next),
      .aligned_i       (aligned),
      .aligned_next_i  (aligned_next),
      .arrival_i       (arrival),
      .mc_alloc_i      (mc_alloc),
      .subport_mode_i  (mode),
      .mc_area_i       (mc_area),
      .decision_i      (decision),
      .pick_i          (pick),
      .mark_cfg_i      (mark_cfg),
      .reinit_i        (reinit),
      .share_cfg_i     (share_cfg),
      .uc_limit_i      (uc_limit),
      .ctrl_i          (ctrl),
      .look_i          (look),
      .scrub_enable_i  (scrub_enable),
      .inject_i        (inject),
      .inject_done_o   (inject_done),
      .init_done_o     (init_done),
      .nonempty_o      (nonempty),
      .fence_o         (fence),
      .enqueue_o       (enqueue),
      .enqueue_addr_o  (enqueue_addr),
      .violation_o     (violation),
      .violation_area_o(violation_area),
      .fence_drop_o    (fence_drop),
      .dequeue_o       (dequeue),
      .mc_head_o       (mc_head),
      .area_count_o    (area_count),
      .ram_single_o    (ram_single),
      .ram_double_o    (ram_double),
      .cells_lost_o    (cells_lost),
      .share_flags_o   (share_flags),
      .recall_mark_o   (recall_mark),
      .recall_clear_o  (recall_clear)
  );

  // Test state
  qm_ref                     model;
  string                     test_name;
  int                        slots_wanted;
  int                        cycle;
  int                        phase_now;
  int                        prev_phase;
  bit                        running;
  int                        slot_count;

  int                        p_arrive;
  int                        p_multicast;
  int                        p_decide;

  arrival_t  [BANK_ROWS-1:0] slot_arrival;
  mc_alloc_t [BANK_ROWS-1:0] slot_mc_alloc;

  bit                        dec_pending;
  int                        dec_row;
  int                        dec_queue;
  int                        dec_addr;
  decision_t                 dec_record;
  pick_t                     slot_pick;
  int                        head_checks;

  // Measured
  int                        enqueues;
  int                        dequeues;
  int                        violations;
  int                        fence_drops;
  int                        singles;
  int                        doubles;
  int                        double_injections;
  int                        injections;
  int                        full_slots;
  int                        measured_slots;
  int                        slot_enqueues;
  int                        resets;
  int                        same_queue_slots;
  int                        free_list_injections;
  int                        reinits;
  int                        lost_cells;
  int                        expected_lost;
  int                        suppressed           [BANK_ROWS];
  int                        fenced_since         [BANK_ROWS];
  logic      [BANK_ROWS-1:0] slot_reinit;
  int                        discards;
  int                        dropped_cells;
  int                        reinit_departures;
  int                        reinit_arrivals;
  int                        area_moves;
  int                        moved_allocations;
  int                        count_checks;

  // The phase and aligned flag of the clock after the driven one, for the bank's phase copy
  int                        phase_ahead;
  bit                        aligned_now;
  bit                        aligned_ahead;

  // Waiting clocks after phase 7 (phase_now is -1 in one)
  bit                        stretch;
  int                        wait_left;
  int                        waits;
  int                        waiting_clocks;
  int                        long_waits;

  // Scrubber sweep: a word read at every phase 5 and 7 is written back at the next phase 6
  // or 0, words in turn
  bit                        scrub_due;
  int                        scrub_ptr_word;
  int                        scrub_link_word;
  int                        scrub_checks;
  int                        scrub_after_wait;

  // Row taken out of traffic: 0 none, 1 draining, 2 reinitialized, 3 area moved
  int                        held_row;
  int                        held_state;
  int                        held_since;
  bit                        moved                [BANK_ROWS];

  // Marking: the slot's settings, and the area count and last-cell flag that the reference
  // finds at the decision
  string                     mark_kind;
  mark_cfg_t                 slot_mark;
  logic      [       31:0] mark_state;
  int                        dec_count;
  bit                        dec_last;
  int                        mark_checks;
  int                        mark_set;
  int                        mark_clear;
  int                        last_blocks;
  int                        full_departures;
  int                        same_area;
  int                        same_area_edge;
  int                        at_threshold;
  int                        contended_seen       [2];

  // Directed test controls
  int                        directed_row;
  int                        directed_queue;
  int                        directed_cls;
  bit                        force_all_rows;

  function automatic int random_percent();
    return $urandom_range(99);
  endfunction

  // The marking settings come from a generator of their own, so that the other stimulus of
  // the earlier tests stays as it was
  function automatic int mark_random(int low, int high);
    mark_state ^= mark_state << 13;
    mark_state ^= mark_state >> 17;
    mark_state ^= mark_state << 5;
    return low + int'(mark_state % 32'(high - low + 1));
  endfunction

  // Settings of the next slot. The marking test gives every row the same area size.
  function automatic mark_cfg_t next_mark();
    mark_cfg_t cfg;
    int size;
    int threshold;
    cfg.class_mask = NUM_CLASSES'(mark_random(0, 255));
    cfg.contention = MARK_THRESHOLD_W'(mark_random(0, 255));
    cfg.mc_backlog = MARK_THRESHOLD_W'(mark_random(0, 255));
    size = model.size_of(mark_random(0, BANK_ROWS - 1), 0);
    case (mark_kind)
      "zero": threshold = 0;
      "one": threshold = 1;
      "limit": threshold = size;
      "above": threshold = mark_random(0, 1) ? size + 1 : mark_random(size + 1, 255);
      default: threshold = (mark_random(0, 4) != 0) ? mark_random(0, size + 2) : mark_random(0, 255);
    endcase
    cfg.uc_backlog = MARK_THRESHOLD_W'(threshold);
    return cfg;
  endfunction

  // Marking fields of a dequeue record
  task automatic check_mark();
    bit unicast;
    int threshold;
    int area;
    bit expected;
    bit reached;
    unicast = dec_record.cell_type == CELL_UNICAST;
    threshold = int'(slot_mark.uc_backlog);
    area = model.area_of(0, int'(dec_record.subport));
    reached = unicast && threshold != 0 && dec_count >= threshold;
    expected = reached && !dec_last;
    if (dequeue.contended !== dec_record.contended || dequeue.last !== dec_last
        || dequeue.uc_backlog !== expected) begin
      fail($sformatf(
           "slot %0d row %0d queue %0d: contended %b last %b backlog %b, expected %b %b %b (area %0d count %0d, threshold %0d)",
           slot_count, dec_row, dec_queue, dequeue.contended, dequeue.last, dequeue.uc_backlog,
           dec_record.contended, dec_last, expected, area, dec_count, threshold));
    end
    mark_checks++;
    contended_seen[dec_record.contended]++;
    if (expected) mark_set++;
    else if (unicast && !dec_last && dec_count > 0) mark_clear++;
    if (reached && dec_last) last_blocks++;
    if (expected && dec_count == threshold) at_threshold++;
    if (unicast && !dec_last && dec_count == model.size_of(dec_row, 0)) full_departures++;

    // An arrival taken into the same area in this slot is not counted
    if (unicast && enqueue[dec_row] && slot_arrival[dec_row].cell_type == CELL_UNICAST
        && model.area_of(0, int'(slot_arrival[dec_row].subport)) == area) begin
      same_area++;
      if (!dec_last && threshold != 0 && dec_count + 1 == threshold) same_area_edge++;
    end
  endtask

  // Waiting clocks after a phase 7: one to seven, and now and then more, as further strobes
  // during the wait make
  function automatic logic [SLOT_CYCLES-1:0] phase_bits(int index);
    return (index < 0) ? '0 : phase_onehot(index);
  endfunction

  // Moves on to the clock whose phase was chosen one clock ahead and chooses the one after
  // it, a waiting clock after phase 7 now and then where waits are allowed
  task automatic next_clock(bit may_wait);
    prev_phase = phase_now;
    phase_now = phase_ahead;
    aligned_now = aligned_ahead;
    if (phase_now < 0) waiting_clocks++;
    if (may_wait && stretch && phase_now == SLOT_CYCLES - 1 && init_done
        && random_percent() < 40) begin
      wait_left = next_wait();
      waits++;
      if (wait_left > SLOT_CYCLES - 1) long_waits++;
    end
    if (wait_left > 0) begin
      wait_left--;
      phase_ahead = -1;
    end else begin
      phase_ahead = (phase_now + 1) % SLOT_CYCLES;
    end
    aligned_ahead = aligned_ahead || phase_ahead == 0;
    phase <= phase_bits(phase_now);
    phase_next <= phase_bits(phase_ahead);
    aligned <= aligned_now;
    aligned_next <= aligned_ahead;
  endtask

  function automatic int next_wait();
    int clocks;
    clocks = $urandom_range(1, 7);
    while ($urandom_range(3) == 0) clocks += $urandom_range(1, 8);
    return clocks;
  endfunction

  // Nothing is taken or left in a waiting clock
  task automatic check_waiting();
    if (enqueue !== '0 || violation !== '0 || fence_drop !== '0 || dequeue.valid !== 1'b0) begin
      fail($sformatf("slot %0d: arrival outcome or dequeue in a waiting clock", slot_count));
    end
  endtask

  task automatic check_scrub();
    logic ptr_write;
    logic link_write;
    ptr_write  = u_dut.ptr_scrub_write;
    link_write = u_dut.link_scrub_write;
    if (phase_now == 6 || phase_now == 0) begin
      if (scrub_due) begin
        if (ptr_write !== 1'b1 || int'(u_dut.ptr_scrub_addr) != scrub_ptr_word
            || link_write !== 1'b1 || int'(u_dut.link_scrub_addr) != scrub_link_word) begin
          fail($sformatf(
               "slot %0d phase %0d: scrub writes %b %b at words %0d %0d, expected words %0d %0d",
               slot_count, phase_now, ptr_write, link_write, u_dut.ptr_scrub_addr,
               u_dut.link_scrub_addr, scrub_ptr_word, scrub_link_word));
        end
        scrub_ptr_word  = (scrub_ptr_word + 1) % XP_QUEUES;
        scrub_link_word = (scrub_link_word + 1) % XP_DEPTH;
        scrub_checks++;
        if (phase_now == 0 && prev_phase < 0) scrub_after_wait++;
      end else if (ptr_write === 1'b1 || link_write === 1'b1) begin
        fail($sformatf("slot %0d: scrub write with no scrub read", slot_count));
      end
    end else if (ptr_write !== 1'b0 || link_write !== 1'b0) begin
      fail($sformatf("slot %0d phase %0d: scrub write outside phases 6 and 0", slot_count,
                     phase_now));
    end
    // A read stays due through waiting clocks
    if (phase_now >= 0) begin
      scrub_due = (phase_now == 5 || phase_now == SLOT_CYCLES - 1) && init_done && aligned
               && scrub_enable;
    end
  endtask

  // Sharing test (+test=share, +share_g=N, +share_k=N, +share_limit=N|below). The domains
  // get grants, revokes and recalls from a control record of the test's own, a column drain
  // now and then changes the settings with every row reinitialized, and looks come at
  // random phase 7 clocks. Unicast cells arrive only for granted domains, as the interface
  // sends them, and the decision carries the flags of the reference. As at chip level, a
  // grant or an apply comes only after a revoke of its domains: a row to reinitialize is
  // revoked whole in an earlier slot and gets its grants after the reinit.
  share_ref                  smodel;
  bit                        share_test;
  int                        case_id;
  int                        share_base_g;
  int                        share_base_k;
  int                        share_base_limit;
  ctrl_record_t              slot_ctrl;
  bit                        slot_look;
  int                        grant_row            [$];
  int                        grant_sub            [$];
  int                        grant_due            [$];
  bit                        grant_waiting        [BANK_ROWS][NUM_SUBPORTS];
  bit                        silent               [BANK_ROWS][NUM_SUBPORTS];
  bit                        reinit_wanted        [BANK_ROWS];
  bit                        row_shut             [BANK_ROWS];
  int                        row_revoked          [BANK_ROWS];
  int                        drain_apply_slot;
  int                        drain_change_phase;
  bit                        drain_running;
  int                        drain_started;
  int                        direct_writes;
  bit                        apply_slot;
  bit                        drain_direct;
  int                        share_before         [][4];
  share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] flags_seen;
  bit                        flags_seen_valid;

  // Measured
  int                        share_loans;
  int                        share_takes;
  int                        share_grants;
  int                        share_applies;
  int                        share_loan_applies;
  int                        share_marks;
  int                        share_mark_clears;
  int                        share_violations;
  int                        share_lend_seen;
  int                        share_take_seen;
  int                        share_flag_checks;
  int                        share_alloc_checks;
  int                        share_recalls;
  int                        share_drains;
  int                        share_foreign;
  int                        share_looks;
  int                        share_grown;
  int                        share_row_revokes;
  int                        init_windows;
  bit                        init_window;
  bit                        init_active_seen;

  function automatic bit live_domain(int sub);
    return smodel.mode == MODE_SUBPORT || sub == 0;
  endfunction

  // Settings of the column, and the same in the reference
  // Only a setting that changes resets the allocations
  task automatic share_set(port_mode_e new_mode, bit enable, int g, int k, int limit);
    bit changed;
    changed = new_mode != smodel.mode || enable != smodel.enable || g != smodel.guarantee_field
           || k != smodel.shift || limit != smodel.limit;
    mode = new_mode;
    model.mode[0] = new_mode;
    share_cfg = '{enable: enable, guarantee: GUARANTEE_W'(g), shift: SHARE_SHIFT_W'(k)};
    uc_limit = LIMIT_W'(limit);
    smodel.mode = new_mode;
    smodel.enable = enable;
    smodel.guarantee_field = g;
    smodel.shift = k;
    smodel.limit = limit;
    for (int row = 0; row < BANK_ROWS; row++) begin
      smodel.unicast[row] = XP_DEPTH - model.mc_area[row];
      if (changed) smodel.pending[row] = 1'b1;
    end
  endtask

  function automatic void schedule_grant(int row, int sub, int due);
    if (grant_waiting[row][sub] || !live_domain(sub) || row_shut[row]) return;
    grant_waiting[row][sub] = 1'b1;
    grant_row.push_back(row);
    grant_sub.push_back(sub);
    grant_due.push_back(due);
  endfunction

  // A row shut for its reinit loses its queued grants
  function automatic void drop_grants(int row);
    int rows_left[$];
    int subs_left[$];
    int due_left[$];
    foreach (grant_row[index]) begin
      if (grant_row[index] == row) begin
        grant_waiting[row][grant_sub[index]] = 1'b0;
      end else begin
        rows_left.push_back(grant_row[index]);
        subs_left.push_back(grant_sub[index]);
        due_left.push_back(grant_due[index]);
      end
    end
    grant_row = rows_left;
    grant_sub = subs_left;
    grant_due = due_left;
  endfunction

  function automatic bit any_row_shut();
    foreach (row_shut[row]) if (row_shut[row] || reinit_wanted[row]) return 1;
    return 0;
  endfunction

  // The reinit of a shut row waits for a slot after its revoke
  function automatic bit reinit_ready(int row);
    return row_shut[row] && slot_count > row_revoked[row];
  endfunction

  function automatic void want_reinit(int row);
    if (!drain_running && !(held_state != 0 && row == held_row)) reinit_wanted[row] = 1'b1;
  endfunction

  function automatic void reopen_row(int row);
    row_shut[row] = 1'b0;
    for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
      schedule_grant(row, sub, slot_count + $urandom_range(1, 12));
    end
  endfunction

  // After reset and after a drain every live domain gets its grant, one per slot
  function automatic void grant_all(int first);
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) schedule_grant(row, sub, first);
    end
  endfunction

  task automatic share_configure();
    grant_row = {};
    grant_sub = {};
    grant_due = {};
    foreach (grant_waiting[row, sub]) begin
      grant_waiting[row][sub] = 1'b0;
      silent[row][sub] = 1'b0;
    end
    foreach (row_shut[row]) begin
      row_shut[row] = 1'b0;
      reinit_wanted[row] = 1'b0;
      row_revoked[row] = -1;
    end
    for (int row = 0; row < BANK_ROWS; row++) begin
      mc_area[row] = '0;
      model.mc_area[row] = 0;
    end
    if (test_name == "share_case") begin
      mc_area[0] = COUNT_W'((case_id == 1) ? MC_AREA_MAX / 2 : MC_AREA_MAX);
      model.mc_area[0] = int'(mc_area[0]);
    end
    smodel.reset();
    share_set(MODE_SUBPORT, 1'b1, share_base_g, share_base_k, share_base_limit);
    drain_running = 1'b0;
    drain_apply_slot = -1;
    apply_slot = 1'b0;
    flags_seen_valid = 1'b0;
    if (test_name == "share_case") case_next(0);
    else grant_all(slot_count + 1);
  endtask

  // Domains of a control record that fall in this bank
  function automatic bit covers(ctrl_record_t record, ctrl_kind_e kind, int row, int sub);
    bit in_bank;
    bit column;
    if (record.kind != kind) return 0;
    in_bank = int'(record.row) == ROW_BASE + row;
    column = int'(record.output_index) == COLUMN;
    case (record.scope)
      SCOPE_DOMAIN: return !record.mc && in_bank && column && int'(record.subport) == sub;
      SCOPE_OUTPUT: return kind == CTRL_REVOKE && column;
      SCOPE_INPUT:  return kind == CTRL_REVOKE && in_bank;
      default:      return 0;
    endcase
  endfunction

  function automatic ctrl_record_t domain_record(ctrl_kind_e kind, int row, int sub);
    ctrl_record_t record;
    record = ctrl_record_t'($urandom());
    record.kind = kind;
    record.scope = SCOPE_DOMAIN;
    record.mc = 1'b0;
    record.row = INPUT_W'(ROW_BASE + row);
    record.output_index = OUTPUT_W'(COLUMN);
    record.subport = SUBPORT_W'(sub);
    return record;
  endfunction

  // A record for other domains, which the bank must leave alone
  function automatic ctrl_record_t foreign_record();
    ctrl_record_t record;
    for (int tries = 0; tries < 100; tries++) begin
      bit hit;
      record = ctrl_record_t'($urandom());
      if (record.scope == 2'd3) record.scope = SCOPE_DOMAIN;
      if (record.kind == 2'd3) record.kind = CTRL_GRANT;
      hit = 1'b0;
      for (int row = 0; row < BANK_ROWS; row++) begin
        for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
          hit |= covers(record, CTRL_REVOKE, row, sub) || covers(record, CTRL_GRANT, row, sub);
        end
      end
      if (!hit) return record;
    end
    return '0;
  endfunction

  // Control record and decision of the slot, chosen at its phase 0
  task automatic share_plan_slot();
    int marked_row[$];
    int marked_sub[$];
    slot_ctrl = '0;
    // A direct write waits for the column's unicast cells to leave, and gives up after a
    // while and reinitializes the rows like any apply
    if (drain_running && drain_direct && slot_count == drain_apply_slot) begin
      int cells;
      cells = 0;
      for (int row = 0; row < BANK_ROWS; row++) begin
        for (int area = 0; area < 4; area++) cells += model.occupancy[model.xp(row, 0)][area];
      end
      if (cells != 0 && slot_count < drain_started + 200) drain_apply_slot++;
      else if (cells != 0) drain_direct = 1'b0;
    end
    apply_slot = drain_running && slot_count == drain_apply_slot;
    if (apply_slot) return;
    if ((slot_count / 250) % 2 == 1 && slot_count % 250 == 0) begin
      foreach (silent[row, sub]) silent[row][sub] = random_percent() < 40;
    end else if (slot_count % 250 == 0) begin
      foreach (silent[row, sub]) silent[row][sub] = 1'b0;
    end
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        if (smodel.mark[row][sub]) begin
          marked_row.push_back(row);
          marked_sub.push_back(sub);
        end
      end
    end
    // A row to reinitialize, or one taken out of traffic, is revoked whole first
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (!drain_running && !row_shut[row]
          && (reinit_wanted[row] || (held_state != 0 && row == held_row))) begin
        slot_ctrl = ctrl_record_t'($urandom());
        slot_ctrl.kind = CTRL_REVOKE;
        slot_ctrl.scope = SCOPE_INPUT;
        slot_ctrl.row = INPUT_W'(ROW_BASE + row);
        row_shut[row] = 1'b1;
        row_revoked[row] = slot_count;
        drop_grants(row);
        share_row_revokes++;
        return;
      end
    end
    if (!drain_running && grant_due.size() > 0 && grant_due[0] <= slot_count) begin
      int row;
      int sub;
      row = grant_row.pop_front();
      sub = grant_sub.pop_front();
      void'(grant_due.pop_front());
      grant_waiting[row][sub] = 1'b0;
      slot_ctrl = domain_record(CTRL_GRANT, row, sub);
    end else if (!drain_running && marked_row.size() > 0 && random_percent() < 30) begin
      // A recall of a marked domain
      int pick;
      pick = $urandom_range(marked_row.size() - 1);
      slot_ctrl = domain_record(CTRL_REVOKE, marked_row[pick], marked_sub[pick]);
      schedule_grant(marked_row[pick], marked_sub[pick], slot_count + $urandom_range(1, 12));
      share_recalls++;
    end else if (!drain_running && random_percent() < 3) begin
      int row;
      int sub;
      row = $urandom_range(BANK_ROWS - 1);
      sub = smodel.mode == MODE_SUBPORT ? $urandom_range(NUM_SUBPORTS - 1) : 0;
      slot_ctrl = domain_record(CTRL_REVOKE, row, sub);
      schedule_grant(row, sub, slot_count + $urandom_range(1, 12));
    end else if (!drain_running && $urandom_range(999) < 15) begin
      // A resync of one row
      int row;
      row = $urandom_range(BANK_ROWS - 1);
      slot_ctrl = ctrl_record_t'($urandom());
      slot_ctrl.kind = CTRL_REVOKE;
      slot_ctrl.scope = SCOPE_INPUT;
      slot_ctrl.row = INPUT_W'(ROW_BASE + row);
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        schedule_grant(row, sub, slot_count + $urandom_range(2, 20));
      end
    end else if (!drain_running && held_state == 0 && !any_row_shut()
                 && $urandom_range(999) < 10) begin
      // A drain of the column, whose apply changes the settings
      slot_ctrl = ctrl_record_t'($urandom());
      slot_ctrl.kind = CTRL_REVOKE;
      slot_ctrl.scope = SCOPE_OUTPUT;
      slot_ctrl.output_index = OUTPUT_W'(COLUMN);
      drain_running = 1'b1;
      drain_direct = random_percent() < 50;
      drain_started = slot_count;
      drain_apply_slot = slot_count + $urandom_range(2, 6);
      drain_change_phase = $urandom_range(1, SLOT_CYCLES - 2);
      grant_row = {};
      grant_sub = {};
      grant_due = {};
      foreach (grant_waiting[row, sub]) grant_waiting[row][sub] = 1'b0;
      share_drains++;
    end else if (random_percent() < 6) begin
      slot_ctrl = foreign_record();
      share_foreign++;
    end
  endtask

  // New settings at the apply of a drain: mostly a change of one field of the base
  task automatic share_change();
    port_mode_e new_mode;
    bit enable;
    int g;
    int k;
    int limit;
    new_mode = (random_percent() < 10) ? MODE_PORT : MODE_SUBPORT;
    enable = random_percent() < 85;
    g = smodel.guarantee_field;
    k = smodel.shift;
    limit = smodel.limit;
    case ($urandom_range(3))
      0: g = $urandom_range(1, GUARANTEE_MAX);
      1: k = $urandom_range(3);
      2: limit = (random_percent() < 50) ? $urandom_range(1, XP_DEPTH / 2) : $urandom_range(1, 255);
      default: begin
        g = share_base_g;
        k = share_base_k;
        limit = share_base_limit;
      end
    endcase
    share_set(new_mode, enable, g, k, limit);
  endtask

  // A unicast arrival goes only to a granted domain that is sending
  task automatic share_filter_arrival(int row, ref arrival_t item);
    int allowed[$];
    if (!item.valid || item.cell_type != CELL_UNICAST || !item.fanout[COLUMN]) return;
    for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
      int domain;
      domain = smodel.domain_of(sub);
      if (smodel.granted[row][domain] && !silent[row][domain] && !grant_waiting[row][domain]) begin
        allowed.push_back(sub);
      end
    end
    if (allowed.size() == 0) item.valid = 1'b0;
    else item.subport = SUBPORT_W'(allowed[$urandom_range(allowed.size() - 1)]);
  endtask

  task automatic share_snapshot();
    share_before = new[BANK_ROWS];
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int area = 0; area < 4; area++) share_before[row][area] = model.occupancy[model.xp(row, 0)][area];
    end
  endtask

  // End of the slot in the reference, after the queue reference took its arrivals,
  // departure and reinits
  task automatic share_end_slot(bit depart, int depart_row, int depart_sub, bit depart_lend,
                                bit depart_take);
    bit reinit_rows[];
    int count_after[][4];
    bit revoked[][4];
    bit granted_now[][4];
    bit arrived[][4];
    bit cleared[][4];
    reinit_rows = new[BANK_ROWS];
    count_after = new[BANK_ROWS];
    revoked = new[BANK_ROWS];
    granted_now = new[BANK_ROWS];
    arrived = new[BANK_ROWS];
    for (int row = 0; row < BANK_ROWS; row++) begin
      reinit_rows[row] = slot_reinit[row];
      for (int sub = 0; sub < 4; sub++) begin
        count_after[row][sub] = model.occupancy[model.xp(row, 0)][sub];
        revoked[row][sub] = covers(slot_ctrl, CTRL_REVOKE, row, sub);
        granted_now[row][sub] = covers(slot_ctrl, CTRL_GRANT, row, sub);
        arrived[row][sub] = enqueue[row] && slot_arrival[row].cell_type == CELL_UNICAST
                         && smodel.domain_of(int'(slot_arrival[row].subport)) == sub;
      end
    end
    smodel.end_slot(reinit_rows, share_before, count_after, revoked, granted_now, arrived,
                    depart, depart_row, depart_sub, depart_lend, depart_take, slot_look, cleared);
    // The stimulus keeps the protocol of the chip: a grant or an apply only after a revoke
    if (smodel.marks_met != 0) begin
      fail($sformatf("slot %0d: %0d grants or applies met a standing mark", slot_count,
                     smodel.marks_met));
    end
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        if (recall_clear[row][sub] !== cleared[row][sub]) begin
          fail($sformatf("slot %0d row %0d sub-port %0d: recall clear %b, expected %b",
                         slot_count, row, sub, recall_clear[row][sub], cleared[row][sub]));
        end
      end
    end
    share_loans += smodel.loans;
    share_takes += smodel.takes;
    share_grants += smodel.grants;
    share_applies += smodel.applies;
    share_loan_applies += smodel.applies_with_loans;
    share_marks += smodel.marks_set;
    share_mark_clears += smodel.marks_cleared;
    if (slot_look) share_looks++;
    if (apply_slot) begin
      if (drain_direct) direct_writes++;
      drain_running = 1'b0;
      grant_all(slot_count + 1);
    end
  endtask

  // Allocations at phase 0, every domain of every crosspoint
  task automatic share_check_alloc();
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        if (int'(u_dut.allocation[row][sub]) != smodel.alloc[row][sub]) begin
          fail($sformatf("slot %0d row %0d sub-port %0d: allocation %0d, expected %0d (G %0d, U %0d)",
                         slot_count, row, sub, u_dut.allocation[row][sub], smodel.alloc[row][sub],
                         smodel.guarantee(row), smodel.unicast[row]));
        end
        // The granted and arrival bits have no port, so they are read inside
        if (u_dut.u_share.granted_q[row][sub] !== smodel.granted[row][sub]
            || u_dut.u_share.arrival_q[row][sub] !== smodel.arrival[row][sub]) begin
          fail($sformatf("slot %0d row %0d sub-port %0d: granted %b arrival %b, expected %b %b",
                         slot_count, row, sub, u_dut.u_share.granted_q[row][sub],
                         u_dut.u_share.arrival_q[row][sub], smodel.granted[row][sub],
                         smodel.arrival[row][sub]));
        end
        if (smodel.sharing() && smodel.alloc[row][sub] > smodel.guarantee(row)) share_grown++;
        share_alloc_checks++;
      end
    end
  endtask

  // Flags at phase 2, of every crosspoint whose settings have been applied
  task automatic share_check_flags();
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (smodel.pending[row]) continue;
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        share_flags_t expected;
        expected.lend = smodel.lend(row, sub);
        expected.take = smodel.take(row, sub);
        if (share_flags[row][sub] !== expected) begin
          fail($sformatf(
               "slot %0d row %0d sub-port %0d: lend %b take %b, expected %b %b (A %0d %0d %0d %0d, G %0d, U %0d, L %0d, k %0d)",
               slot_count, row, sub, share_flags[row][sub].lend, share_flags[row][sub].take,
               expected.lend, expected.take, smodel.alloc[row][0], smodel.alloc[row][1],
               smodel.alloc[row][2], smodel.alloc[row][3], smodel.guarantee(row),
               smodel.unicast[row], smodel.limit, smodel.shift));
        end
        if (expected.lend) share_lend_seen++;
        if (expected.take) share_take_seen++;
        share_flag_checks++;
      end
    end
  endtask

  // From reset the flags stay clear until the phase 1 after the first active phase 7, also
  // with sharing on through the init sweep, where the settings copies are already live
  task automatic share_init_window();
    if (init_active_seen && phase_now == 1) begin
      init_window = 1'b0;
      init_windows++;
      return;
    end
    if (share_flags !== '0) begin
      fail($sformatf("slot %0d phase %0d: flags set before the first apply's phase 1 (init done %b)",
                     slot_count, phase_now, init_done));
    end
    if (phase_now == SLOT_CYCLES - 1 && init_done) init_active_seen = 1'b1;
  endtask

  // Every clock: marks as the reference has them, and flags that move only after phase 1
  task automatic share_watch();
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        if (recall_mark[row][sub] !== smodel.mark[row][sub]) begin
          fail($sformatf("slot %0d phase %0d row %0d sub-port %0d: mark %b, expected %b",
                         slot_count, phase_now, row, sub, recall_mark[row][sub],
                         smodel.mark[row][sub]));
        end
      end
    end
    if (flags_seen_valid && prev_phase != 1 && share_flags !== flags_seen) begin
      fail($sformatf("slot %0d phase %0d: flags changed after a clock other than phase 1",
                     slot_count, phase_now));
    end
    flags_seen = share_flags;
    flags_seen_valid = 1'b1;
  endtask

  // Cases of the sharing model at bank level (+test=share_case +case=1|3|4), on row 0 of
  // the bank with domains A (sub-port 0), B, C and D. Case 1 resizes the row while A and B
  // hold loans. Cases 3 and 4 bring A to a take-back flag by a loan in a drain's wait, and
  // then clear it by a grant (3) or by the apply of a resize (4). The reference checks every
  // slot as in the random test, and the numbers that each case states are checked as well.
  int                        case_stage;
  int                        case_since;
  int                        case_arrival_sub;
  int                        case_decide_sub;
  int                        case_resize_area;
  int                        case_count;
  bit                        case_flag_due;
  share_flags_t              case_flag_expect;
  int                        case_checks;
  int                        case_sum_before;

  function automatic bit case_has(int sub);
    return model.length(0, 0, sub * NUM_CLASSES) > 0;
  endfunction

  function automatic int case_sum(int row);
    return smodel.alloc[row][0] + smodel.alloc[row][1] + smodel.alloc[row][2]
         + smodel.alloc[row][3];
  endfunction

  // A loan of A now would leave its take-back flag set
  function automatic bit case_loan_takes();
    int after;
    int pool;
    after = smodel.alloc[0][0] + 1;
    pool = smodel.pool(0) - 1;
    return after > smodel.guarantee(0) + pool * (1 << smodel.shift) && after > smodel.guarantee(0);
  endfunction

  // A stage starts in the next slot
  task automatic case_next(int stage);
    case_stage = stage;
    case_since = slot_count + 1;
    case_count = 0;
  endtask

  task automatic case_expect(bit condition, string what);
    case_checks++;
    if (!condition) fail($sformatf("case %0d stage %0d slot %0d: %s", case_id, case_stage,
                                   slot_count, what));
  endtask

  // Stimulus of one slot, chosen at its phase 0
  task automatic case_plan();
    int elapsed;
    slot_ctrl = '0;
    case_arrival_sub = -1;
    case_decide_sub = -1;
    case_resize_area = -1;
    elapsed = slot_count - case_since;
    if ($test$plusargs("case_trace")) begin
      $display("slot %0d stage %0d A %0d %0d %0d %0d U %0d G %0d lend %b%b%b%b take %b%b%b%b cells %0d %0d",
               slot_count, case_stage, smodel.alloc[0][0], smodel.alloc[0][1], smodel.alloc[0][2],
               smodel.alloc[0][3], smodel.unicast[0], smodel.guarantee(0), smodel.lend(0, 0),
               smodel.lend(0, 1), smodel.lend(0, 2), smodel.lend(0, 3), smodel.take(0, 0),
               smodel.take(0, 1), smodel.take(0, 2), smodel.take(0, 3), model.occupancy[0][0],
               model.occupancy[0][1]);
    end
    case (case_stage)
      // Grants of the four domains
      0: begin
        if (elapsed < NUM_SUBPORTS) slot_ctrl = domain_record(CTRL_GRANT, 0, elapsed);
        else case_next(1);
      end
      // Traffic: A and B in case 1, B, C and D in cases 3 and 4
      1: begin
        int first;
        int last;
        first = (case_id == 1) ? 0 : 1;
        last = (case_id == 1) ? 1 : 3;
        if (elapsed < 80) case_arrival_sub = first + elapsed % (last - first + 1);
        for (int turn = 0; turn <= last - first; turn++) begin
          int sub;
          sub = first + (elapsed + turn) % (last - first + 1);
          if (case_decide_sub < 0 && case_has(sub)) case_decide_sub = sub;
        end
        if (elapsed >= 80 && case_decide_sub < 0) begin
          if (case_id == 1) begin
            // Both hold loans, and a cell of A is queued when the row is revoked
            case_expect(smodel.alloc[0][0] > 1 && smodel.alloc[0][1] > 1, "A and B hold loans");
            case_next(10);
          end else begin
            case_next(20);
          end
        end
      end
      // Case 1: one more cell of A, then the drain's revoke with it queued
      10: begin
        if (elapsed == 0) case_arrival_sub = 0;
        if (elapsed == 1) begin
          slot_ctrl = domain_record(CTRL_REVOKE, 0, 0);
          slot_ctrl.scope = SCOPE_INPUT;
        end
        if (elapsed >= 2) begin
          for (int sub = 0; sub < 2; sub++) if (case_decide_sub < 0 && case_has(sub)) case_decide_sub = sub;
          if (case_decide_sub < 0 && elapsed >= 4) begin
            case_sum_before = case_sum(0);
            case_next(11);
          end
        end
      end
      // Case 1: the resize to U = 16 with the loans still out
      11: begin
        if (elapsed == 0) begin
          case_expect(case_sum_before > XP_DEPTH - MC_AREA_MAX,
                      $sformatf("loans worth %0d exceed the new range", case_sum_before));
          case_resize_area = MC_AREA_MAX;
        end else begin
          for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
            case_expect(int'(u_dut.allocation[0][sub]) == 1, "allocation at G after the apply");
          end
          case_flag_due = 1'b1;
          case_next(12);
        end
      end
      // Case 1: grants, then A sends again and grows
      12: begin
        if (elapsed < NUM_SUBPORTS) slot_ctrl = domain_record(CTRL_GRANT, 0, elapsed);
        else if (elapsed < NUM_SUBPORTS + 20) begin
          case_arrival_sub = 0;
          if (case_has(0)) case_decide_sub = 0;
        end else begin
          case_expect(smodel.alloc[0][0] > 1 && case_sum(0) <= XP_DEPTH - MC_AREA_MAX,
                      "A grows again within the new range");
          case_next(99);
        end
      end
      // Cases 3 and 4: A sends alone until its next loan sets its take-back flag
      20: begin
        if (case_loan_takes()) begin
          case_next(21);
        end else if (elapsed % 2 == 0) begin
          case_arrival_sub = 0;
        end else begin
          case_decide_sub = 0;
          case_expect(smodel.lend(0, 0), "A lends on its way to the take-back flag");
          if (elapsed > 60) case_next(99);
        end
      end
      // Two cells of A (one in case 4), the revoke of the row, and a loan in the wait
      21: begin
        if (elapsed == 0) case_arrival_sub = 0;
        if (elapsed == 1 && case_id == 3) case_arrival_sub = 0;
        if (elapsed == 2) begin
          slot_ctrl = domain_record(CTRL_REVOKE, 0, 0);
          slot_ctrl.scope = SCOPE_INPUT;
          case_decide_sub = 0;
          case_expect(smodel.lend(0, 0), "A's departure in the wait lends");
        end
        if (elapsed == 3) begin
          case_expect(smodel.take(0, 0), "the loan leaves A with its take-back flag");
          case_flag_due = 1'b1;
          case_flag_expect = '{lend: 1'b0, take: 1'b1};
          case_next(case_id == 3 ? 30 : 40);
        end
      end
      // Case 3: grants with A's second cell still queued, then that cell leaves
      30: begin
        if (elapsed < NUM_SUBPORTS) begin
          slot_ctrl = domain_record(CTRL_GRANT, 0, elapsed);
          if (elapsed == 1) begin
            case_expect(case_has(0) && int'(u_dut.allocation[0][0]) == 1,
                        "the grant sets A = max(G, 1) = 1 with one cell queued");
            case_flag_due = 1'b1;
          end
        end else if (elapsed == NUM_SUBPORTS) begin
          case_decide_sub = 0;
        end else begin
          case_expect(int'(u_dut.allocation[0][0]) == 2, "A's next departure lends");
          case_next(99);
        end
      end
      // Case 4: resize to U = XP_DEPTH - 12 with A's take-back flag set, grants, A sends
      40: begin
        if (elapsed == 0) begin
          case_resize_area = MC_AREA_MAX - 4;
        end else if (elapsed == 1) begin
          for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
            case_expect(int'(u_dut.allocation[0][sub]) == 1, "allocation at G after the apply");
          end
          case_flag_due = 1'b1;
        end else if (elapsed < 2 + NUM_SUBPORTS) begin
          slot_ctrl = domain_record(CTRL_GRANT, 0, elapsed - 2);
        end else if (elapsed == 2 + NUM_SUBPORTS) begin
          case_arrival_sub = 0;
        end else if (elapsed == 3 + NUM_SUBPORTS) begin
          case_expect(smodel.lend(0, 0), "A lends after the apply");
          case_decide_sub = 0;
        end else begin
          case_expect(int'(u_dut.allocation[0][0]) == 2, "A's next departure lends");
          case_next(99);
        end
      end
      default: ;
    endcase
  endtask

  // A's flags at phase 2, after the loan (take) or after the apply or grant (lend)
  task automatic case_check_flags();
    if (!case_flag_due) return;
    case_flag_due = 1'b0;
    case_expect(share_flags[0][0] === case_flag_expect,
                $sformatf("flags of A lend %b take %b, expected %b %b", share_flags[0][0].lend,
                          share_flags[0][0].take, case_flag_expect.lend, case_flag_expect.take));
    case_flag_expect = '{lend: 1'b1, take: 1'b0};
  endtask

  // Random configuration after every reset
  task automatic configure();
    int mark_area;
    string mode_name;
    mode = (test_name == "throughput" || test_name == "qm_1" || test_name == "qm_2"
            || test_name == "one_queue") ? MODE_PORT : port_mode_e'($urandom_range(1));
    if (test_name == "mark" && $value$plusargs("mode=%s", mode_name)) begin
      mode = (mode_name == "subport") ? MODE_SUBPORT : MODE_PORT;
    end
    model.mode[0] = mode;
    mark_area = (test_name == "mark") ? $urandom_range(MC_AREA_MAX) : 0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      int area;
      // Throughput keeps every area below full for its run
      if (test_name == "qm_1" || test_name == "qm_2" || test_name == "one_queue") area = 0;
      else if (test_name == "mark") area = mark_area;
      else if (test_name == "throughput") area = MC_AREA_MAX / 4;
      else area = $urandom_range(MC_AREA_MAX);
      mc_area[row] = COUNT_W'(area);
      model.mc_area[row] = area;
    end
    if (share_test) share_configure();
  endtask

  // Arrivals driven during phase 7
  task automatic make_arrivals();
    for (int row = 0; row < BANK_ROWS; row++) begin
      arrival_t  item;
      mc_alloc_t alloc;
      item = arrival_t'($urandom());
      item.valid = 1'b0;
      alloc = '0;
      alloc.addr = ADDR_W'($urandom());

      if (test_name == "share_case") begin
        if (row == 0 && case_arrival_sub >= 0) begin
          item.valid = 1'b1;
          item.cell_type = CELL_UNICAST;
          item.fanout = '0;
          item.fanout[COLUMN] = 1'b1;
          item.cls = '0;
          item.subport = SUBPORT_W'(case_arrival_sub);
        end
      end else if (test_name == "qm_1" || test_name == "qm_2" || test_name == "one_queue") begin
        if (row == directed_row && directed_cls >= 0) begin
          item.valid = 1'b1;
          item.cell_type = CELL_UNICAST;
          item.fanout = '0;
          item.fanout[COLUMN] = 1'b1;
          item.cls = CLASS_W'(directed_cls);
          item.subport = '0;
        end
      end else if (held_state != 0 && row == held_row) begin
        item.valid = 1'b0;
      end else if (test_name == "mark" && dec_pending && row == dec_row
                   && dec_record.cell_type == CELL_UNICAST && random_percent() < 50) begin
        // An arrival to the departing cell's area, which its measure must not count
        item.valid = 1'b1;
        item.cell_type = CELL_UNICAST;
        item.fanout = '0;
        item.fanout[COLUMN] = 1'b1;
        item.subport = dec_record.subport;
      end else if (force_all_rows || random_percent() < p_arrive) begin
        int addr;
        bit throughput;
        item.valid = 1'b1;
        throughput = test_name == "throughput";
        addr = model.free_mc_addr(row);
        if (random_percent() < p_multicast && (addr >= 0 || !throughput)) begin
          item.cell_type = CELL_MULTICAST;
          item.fanout = NUM_OUTPUTS'($urandom());
          if (random_percent() < 90 || throughput) item.fanout[COLUMN] = 1'b1;
          if (addr >= 0 && item.fanout[COLUMN]) begin
            alloc.valid = 1'b1;
            alloc.addr  = ADDR_W'(addr);
          end
        end else begin
          item.cell_type = CELL_UNICAST;
          item.fanout = '0;
          if (random_percent() < 90 || NUM_OUTPUTS == 1 || throughput) begin
            item.fanout[COLUMN] = 1'b1;
          end else begin
            item.fanout[(COLUMN+1)%NUM_OUTPUTS] = 1'b1;
          end
        end
      end
      if (test_name == "share") share_filter_arrival(row, item);
      slot_arrival[row]  = item;
      slot_mc_alloc[row] = alloc;
    end
  endtask

  // Checks at the end of phase 7: allocations, then the dequeue and its release
  task automatic check_phase7();
    bit depart;
    int depart_row;
    int depart_sub;
    bit depart_lend;
    bit depart_take;
    slot_enqueues = 0;
    depart = dec_pending && dec_record.cell_type == CELL_UNICAST;
    depart_row = dec_row;
    depart_sub = share_test ? smodel.domain_of(int'(dec_record.subport)) : 0;
    depart_lend = dec_record.lend;
    depart_take = dec_record.take;
    if (share_test) share_snapshot();
    for (int row = 0; row < BANK_ROWS; row++) begin
      arrival_t item;
      outcome_e expect_outcome;
      int       subport;
      item = slot_arrival[row];
      subport = int'(item.subport);
      expect_outcome = OUTCOME_NONE;

      if (item.valid && item.fanout[COLUMN]) begin
        if (item.cell_type == CELL_UNICAST) begin
          expect_outcome = model.unicast_outcome(row, 0, subport);
          // At a sharing crosspoint the area is full at the domain's allocation
          if (share_test && smodel.sharing() && expect_outcome != OUTCOME_FENCE_DROP) begin
            int area;
            area = model.area_of(0, subport);
            expect_outcome = smodel.full(row, area, model.occupancy[model.xp(row, 0)][area])
                           ? OUTCOME_VIOLATION : OUTCOME_ENQUEUE;
            if (expect_outcome == OUTCOME_VIOLATION && !slot_reinit[row]) share_violations++;
          end
        end else if (slot_mc_alloc[row].valid) begin
          expect_outcome = model.fenced[model.xp(row, 0)] ? OUTCOME_FENCE_DROP : OUTCOME_ENQUEUE;
        end
        // A crosspoint reinitialized in this clock takes no arrival
        if (slot_reinit[row] && expect_outcome != OUTCOME_NONE) begin
          expect_outcome = OUTCOME_FENCE_DROP;
          reinit_arrivals++;
        end
      end

      if (enqueue[row] !== (expect_outcome == OUTCOME_ENQUEUE)
          || violation[row] !== (expect_outcome == OUTCOME_VIOLATION)
          || fence_drop[row] !== (expect_outcome == OUTCOME_FENCE_DROP)) begin
        fail($sformatf(
             "slot %0d row %0d: outcome %s, seen enqueue %b violation %b drop %b",
             slot_count,
             row,
             expect_outcome.name(),
             enqueue[row],
             violation[row],
             fence_drop[row]
             ));
      end

      if (expect_outcome == OUTCOME_ENQUEUE) begin
        int addr;
        addr = int'(enqueue_addr[row]);
        if (item.cell_type == CELL_MULTICAST && addr != int'(slot_mc_alloc[row].addr)) begin
          fail($sformatf(
               "row %0d: multicast at %0d, expected %0d", row, addr, slot_mc_alloc[row].addr));
        end
        if (item.cell_type == CELL_UNICAST && moved[row]) begin
          moved_allocations++;
          moved[row] = 1'b0;
        end
        model.enqueue(row, 0, item.cell_type, subport, int'(item.cls), addr);
        enqueues++;
        slot_enqueues++;
      end
      if (expect_outcome == OUTCOME_VIOLATION) begin
        violations++;
        if (int'(violation_area[row]) != model.area_of(0, subport)) begin
          fail($sformatf(
               "row %0d: violation area %0d, expected %0d",
               row,
               violation_area[row],
               model.area_of(
                   0, subport
               )
               ));
        end
      end
      if (expect_outcome == OUTCOME_FENCE_DROP) fence_drops++;
    end

    if (dec_pending && slot_arrival[dec_row].valid && slot_arrival[dec_row].fanout[COLUMN]
        && enqueue[dec_row]
        && model.queue_of(
            slot_arrival[dec_row].cell_type,
            0,
            int'(slot_arrival[dec_row].subport),
            int'(slot_arrival[dec_row].cls)
        ) == dec_queue) begin
      same_queue_slots++;
    end

    if (dec_pending) begin
      bit fenced_now;
      fenced_now = model.fenced[model.xp(dec_row, 0)];
      if (dequeue.valid) begin
        if (dequeue.addr != ADDR_W'(dec_addr) || dequeue.row != INPUT_W'(ROW_BASE + dec_row)
            || dequeue.cell_type != dec_record.cell_type || dequeue.cls != dec_record.cls
            || dequeue.discard != dec_record.discard
            || dequeue.subport != ((dec_record.cell_type == CELL_MULTICAST) ? '0
                                   : SUBPORT_W'(model.area_of(
                0, dec_record.subport
            )))) begin
          fail($sformatf(
               "slot %0d: dequeue row %0d addr %0d, expected row %0d addr %0d",
               slot_count,
               dequeue.row,
               dequeue.addr,
               ROW_BASE + dec_row,
               dec_addr
               ));
        end
        check_mark();
        dequeues++;
        if (dequeue.discard) discards++;
        if (slot_reinit[dec_row]) reinit_departures++;
      end else if (!fenced_now) begin
        fail($sformatf("slot %0d: no dequeue for row %0d queue %0d", slot_count, dec_row, dec_queue
             ));
      end else begin
        suppressed[dec_row]++;
      end
      model.free_cell(dec_row, 0, dec_queue, dec_addr);
      dec_pending = 1'b0;
    end else if (dequeue.valid) begin
      fail($sformatf("slot %0d: dequeue without a decision", slot_count));
    end

    // Reinit at the end of this phase 7, after its allocations and departure. Only the
    // cells of a fenced crosspoint count as lost.
    expected_lost = 0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (slot_reinit[row]) begin
        bit was_fenced;
        int cells;
        was_fenced = model.fenced[model.xp(row, 0)];
        cells = model.reinit(row, 0) + suppressed[row];
        if (was_fenced) expected_lost += cells;
        else dropped_cells += cells;
        suppressed[row]   = 0;
        fenced_since[row] = -1;
        reinits++;
      end
    end
    lost_cells += expected_lost;
    if (share_test) share_end_slot(depart, depart_row, depart_sub, depart_lend, depart_take);

    if (test_name == "throughput" && slot_count >= 2) begin
      measured_slots++;
      if (slot_enqueues == BANK_ROWS && dequeue.valid) full_slots++;
      else
        fail($sformatf(
             "slot %0d: %0d enqueues and %0d dequeues", slot_count, slot_enqueues, dequeue.valid));
    end
  endtask

  // Multicast heads of the picked class at the end of phase 2, from the reference queues.
  // Fenced crosspoints read as not valid, and the reference does not follow them.
  task automatic check_heads();
    if (!init_done || !aligned) return;
    for (int row = 0; row < BANK_ROWS; row++) begin
      int  queue;
      bit  expected;
      bit  decided;
      queue = UC_QUEUES + int'(slot_pick.cls);
      if (model.fenced[model.xp(row, 0)] || fence[row]) begin
        if (mc_head[row].valid !== 1'b0) begin
          fail($sformatf("slot %0d row %0d: head of a fenced crosspoint valid", slot_count, row));
        end
        continue;
      end
      // The reference has already taken this slot's decision off its queue
      decided = dec_pending && dec_row == row && dec_queue == queue;
      expected = slot_pick.valid && slot_pick.cell_type == CELL_MULTICAST
              && (decided || model.length(row, 0, queue) > 0);
      if (mc_head[row].valid !== expected) begin
        fail($sformatf("slot %0d row %0d: multicast head valid %b, expected %b", slot_count, row,
                       mc_head[row].valid, expected));
      end else if (expected) begin
        int unsigned head;
        head = decided ? dec_addr : model.cells[model.xp(row, 0)*XP_QUEUES+queue][0];
        if (int'(mc_head[row].addr) != int'(head)) begin
          fail($sformatf("slot %0d row %0d class %0d: multicast head %0d, expected %0d", slot_count,
                         row, slot_pick.cls, mc_head[row].addr, head));
        end
        head_checks++;
      end
    end
  endtask

  // Checks at the end of phase 0: flags, then the decision of this slot
  task automatic check_phase0();
    int candidates_row  [$];
    int candidates_queue[$];

    // The dequeue record lasts phase 7 only
    if (dequeue.valid !== 1'b0) fail($sformatf("slot %0d: dequeue record in phase 0", slot_count));

    // Area counts before this slot's departures; the reference does not follow a fenced
    // crosspoint's counts, since its refused dequeues free nothing
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (model.fenced[model.xp(row, 0)]) continue;
      for (int area = 0; area < NUM_SUBPORTS; area++) begin
        if (int'(area_count[row][area]) != model.occupancy[model.xp(row, 0)][area]) begin
          fail($sformatf(
               "slot %0d row %0d area %0d: count %0d, expected %0d",
               slot_count,
               row,
               area,
               area_count[row][area],
               model.occupancy[model.xp(
                   row, 0
               )][area]
               ));
        end
        count_checks++;
      end
    end

    for (int row = 0; row < BANK_ROWS; row++) begin
      if (model.fenced[model.xp(row, 0)]) continue;
      for (int queue = 0; queue < XP_QUEUES; queue++) begin
        bit expected;
        expected = model.length(row, 0, queue) > 0;
        if (nonempty[row][queue] !== expected) begin
          fail($sformatf(
               "slot %0d row %0d queue %0d: non-empty %b, expected %b",
               slot_count,
               row,
               queue,
               nonempty[row][queue],
               expected
               ));
        end
        if (expected) begin
          candidates_row.push_back(row);
          candidates_queue.push_back(queue);
        end
      end
    end

    dec_pending = 1'b0;
    if (share_test) begin
      share_check_alloc();
      if (test_name == "share_case") case_plan();
      else share_plan_slot();
      // No cell departs in the slot of a drain's apply, and a drain serves unicast first
      if (apply_slot) begin
        candidates_row = {};
      end else if (drain_running) begin
        int unicast_row[$];
        int unicast_queue[$];
        foreach (candidates_row[index]) begin
          if (candidates_queue[index] < UC_QUEUES) begin
            unicast_row.push_back(candidates_row[index]);
            unicast_queue.push_back(candidates_queue[index]);
          end
        end
        if (unicast_row.size() > 0) begin
          candidates_row = unicast_row;
          candidates_queue = unicast_queue;
        end
      end
    end
    if (test_name == "share_case") begin
      candidates_row = {};
      candidates_queue = {};
      if (case_decide_sub >= 0 && case_has(case_decide_sub)) begin
        candidates_row = {0};
        candidates_queue = {case_decide_sub * NUM_CLASSES};
      end
    end
    if (test_name == "qm_1" || test_name == "qm_2" || test_name == "one_queue") begin
      if (model.length(
              directed_row, 0, directed_queue
          ) > 0 && (test_name != "qm_1" || slot_count % 2 == 0)) begin
        candidates_row   = {directed_row};
        candidates_queue = {directed_queue};
      end else begin
        candidates_row = {};
      end
    end
    if (candidates_row.size() > 0
        && (test_name == "throughput" || test_name == "one_queue" || test_name == "qm_2"
            || test_name == "share_case" || random_percent() < p_decide)) begin
      int pick;
      int queue;
      pick = $urandom_range(candidates_row.size() - 1);
      queue = candidates_queue[pick];
      dec_pending = 1'b1;
      dec_row = candidates_row[pick];
      dec_queue = queue;
      dec_addr = model.dequeue(dec_row, 0, queue);
      dec_record = decision_t'($urandom());
      dec_record.valid = 1'b1;
      dec_record.row = INPUT_W'(ROW_BASE + dec_row);
      dec_record.cell_type = (queue >= UC_QUEUES) ? CELL_MULTICAST : CELL_UNICAST;
      dec_record.cls = CLASS_W'(queue % NUM_CLASSES);
      // In port mode the marking test leaves the decision's sub-port random, which the
      // bank must not read
      if (queue < UC_QUEUES && !(test_name == "mark" && mode == MODE_PORT)) begin
        dec_record.subport = SUBPORT_W'(queue / NUM_CLASSES);
      end
      // The decision carries the flags that the arbiter copies from the bank
      if (share_test && smodel.sharing()) begin
        dec_record.lend = 1'b0;
        dec_record.take = 1'b0;
        if (queue < UC_QUEUES) begin
          dec_record.lend = smodel.lend(dec_row, queue / NUM_CLASSES);
          dec_record.take = smodel.take(dec_row, queue / NUM_CLASSES);
        end
      end
      // The head has already left the reference queue
      dec_last = model.length(dec_row, 0, queue) == 0;
      dec_count = (queue < UC_QUEUES) ? model.occupancy[model.xp(dec_row, 0)][queue/NUM_CLASSES]
                                      : 0;
    end
  endtask

  // Fences and error reports, every clock
  task automatic watch_errors();
    int lost_expected;
    // The count leaves in the clock after the reinit's phase 7, waiting or not
    lost_expected = (prev_phase == SLOT_CYCLES - 1) ? expected_lost : 0;
    if (cells_lost !== (COUNT_W + 2)'(lost_expected)) begin
      fail($sformatf("slot %0d: %0d cells lost, expected %0d", slot_count, cells_lost, lost_expected
           ));
    end
    if (prev_phase == SLOT_CYCLES - 1) expected_lost = 0;
    if (ram_single === 1'b1) singles++;
    for (int row = 0; row < BANK_ROWS; row++) begin
      int x;
      x = model.xp(row, 0);
      if (fence[row] === 1'b1 && !model.fenced[x]) begin
        model.fenced[x]   = 1'b1;
        fenced_since[row] = slot_count;
        if (double_injections == 0) begin
          fail($sformatf("row %0d fenced with no double error injected", row));
        end
      end
      if (fence[row] !== 1'b1 && model.fenced[x]) begin
        fail($sformatf("fence of row %0d dropped", row));
      end
    end
    if (ram_double.valid === 1'b1) begin
      doubles++;
      if (double_injections == 0 || ram_double.output_index != OUTPUT_W'(COLUMN)
          || int'(ram_double.row) < ROW_BASE || int'(ram_double.row) >= ROW_BASE + BANK_ROWS
          || !model.fenced[model.xp(
              int'(ram_double.row)-ROW_BASE, 0
          )]) begin
        fail($sformatf(
             "unexpected double error report row %0d output %0d",
             ram_double.row,
             ram_double.output_index
             ));
      end
    end
  endtask

  // Two double errors, late enough that most of the run sees every row live
  function automatic bit double_allowed();
    return test_name == "errors" && double_injections < 2
        && slot_count >= slots_wanted * (double_injections + 2) / 4;
  endfunction

  // Error injection, armed at a random clock and dropped after done
  bit inject_busy;
  int next_injection;

  task automatic drive_injection();
    if (inject_busy && inject_done) begin
      inject <= '0;
      inject_busy = 1'b0;
      injections++;
    end else if (!inject_busy && test_name == "errors" && phase_now == SLOT_CYCLES - 1
                 && dec_pending && dec_queue < UC_QUEUES
                 && model.free_list_size(
            dec_row, 0
        ) >= 2 && random_percent() < 5) begin
      // The push of this departure is the next link write, so the flip lands in a
      // free-list word
      inject_t request;
      request = '0;
      request.arm = 1'b1;
      request.bank = INJECT_BANK_W'(BANK);
      request.double_error = double_allowed() && random_percent() < 25;
      request.bit_index = INJECT_BIT_W'($urandom_range(LINK_CODE_W - 1));
      if (request.double_error) double_injections++;
      inject <= request;
      inject_busy = 1'b1;
      free_list_injections++;
    end else if (!inject_busy && cycle >= next_injection) begin
      inject_t request;
      request = '0;
      request.arm = 1'b1;
      request.bank = INJECT_BANK_W'(BANK);
      request.double_error = double_allowed() && random_percent() < 25;
      // A double error in a pointer word is always read before it is overwritten, so
      // the first one goes there to be sure of a fence
      request.pointer_ram = (test_name == "qm_1") || (request.double_error && double_injections == 0)
                          ? 1'b1 : 1'($urandom_range(1));
      request.bit_index =
          INJECT_BIT_W'($urandom_range((request.pointer_ram ? PTR_CODE_W : LINK_CODE_W) - 1));
      if (request.double_error) double_injections++;
      inject <= request;
      inject_busy = 1'b1;
      next_injection = cycle + ((test_name == "qm_1") ? 8 : $urandom_range(40, 400));
    end
  endtask

  // Reset in mid-traffic
  int next_reset;

  task automatic do_reset();
    int wait_cycles;
    // In reset the phase shows the timer's reset value, and the next phase is random, which
    // the bank's copy must not take
    rst_n <= 1'b0;
    aligned <= 1'b0;
    aligned_next <= 1'b0;
    phase <= phase_onehot(0);
    arrival <= '0;
    mc_alloc <= '0;
    decision <= '0;
    inject <= '0;
    inject_busy = 1'b0;
    // Nothing is taken while the reset is asserted
    repeat (2 + $urandom_range(
        3
    )) begin
      arrival_t  [BANK_ROWS-1:0] junk_arrival;
      decision_t                 junk_decision;
      junk_arrival  = {BANK_ROWS{arrival_t'($urandom())}};
      junk_decision = decision_t'($urandom());
      arrival <= junk_arrival;
      mc_alloc <= {BANK_ROWS{mc_alloc_t'($urandom())}};
      decision <= junk_decision;
      phase_next <= phase_onehot($urandom_range(SLOT_CYCLES - 1));
      reinit <= BANK_ROWS'($urandom());
      @(posedge clk);
      if (enqueue !== '0 || dequeue.valid !== 1'b0 || violation !== '0 || fence_drop !== '0
          || init_done !== 1'b0 || cells_lost !== '0) begin
        fail("the bank took a request in reset");
      end
    end
    // Inputs idle for a clock before the reset ends
    arrival  <= '0;
    mc_alloc <= '0;
    decision <= '0;
    reinit   <= '0;
    @(posedge clk);
    model.reset();
    configure();
    dec_pending   = 1'b0;
    slot_reinit   = '0;
    expected_lost = 0;
    held_state    = 0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      suppressed[row]   = 0;
      fenced_since[row] = -1;
    end
    scrub_due       = 1'b0;
    scrub_ptr_word  = 0;
    scrub_link_word = 0;
    wait_left       = 0;
    // Aligned from the phase 0 of the second slot, as the timer shows it after an edge
    rst_n <= 1'b1;
    phase_now = 0;
    phase_ahead = 1;
    aligned_now = 1'b0;
    aligned_ahead = 1'b0;
    phase <= phase_onehot(0);
    phase_next <= phase_onehot(1);
    prev_phase = -1;
    resets++;

    // The init sweep ends within XP_DEPTH + 8 clocks
    init_window = share_test;
    init_active_seen = 1'b0;
    wait_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      if (init_window) share_init_window();
      wait_cycles++;
      next_clock(1'b0);
      if (wait_cycles > XP_DEPTH + 8 + 1) begin
        fail($sformatf("init sweep still running after %0d clocks", wait_cycles));
        break;
      end
    end
    if (nonempty !== '0 || fence !== '0) fail("flags not clear after reset");
    // The last clock of the sweep may already read a word for the scrubber
    scrub_due = (prev_phase == 5 || prev_phase == SLOT_CYCLES - 1) && scrub_enable;
    force_all_rows = 1'b1;
  endtask

  // Main loop: observe the clock that just ended, then drive the next one
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("slots=%d", slots_wanted)) slots_wanted = 3000;
    mark_kind = "";
    model = new(BANK_ROWS, 1);
    smodel = new(BANK_ROWS);
    share_test = 1'b0;
    drain_running = 1'b0;
    apply_slot = 1'b0;
    slot_ctrl = '0;
    slot_look = 1'b0;

    p_arrive = 70;
    p_multicast = 30;
    p_decide = 90;
    scrub_enable = !$test$plusargs("no_scrub");
    stretch = $test$plusargs("stretch");
    next_reset = -1;
    next_injection = 1 << 30;
    directed_row = 0;
    directed_queue = 0;
    directed_cls = -1;
    case (test_name)
      "random": ;
      "share_case": begin
        share_test = 1'b1;
        if (!$value$plusargs("case=%d", case_id) || !(case_id inside {1, 3, 4})) begin
          $error("unknown sharing case");
          $fatal(1, "TEST FAILED");
        end
        p_arrive = 0;
        share_base_g = 1;
        share_base_k = (case_id == 1) ? 1 : 0;
        share_base_limit = (case_id == 1) ? 12 : 255;
        case_flag_due = 1'b0;
        case_flag_expect = '{lend: 1'b1, take: 1'b0};
      end
      "share": begin
        string limit_name;
        share_test = 1'b1;
        if (!$value$plusargs("share_g=%d", share_base_g)) share_base_g = 1;
        if (share_base_g == 0) share_base_g = GUARANTEE_MAX;
        if (!$value$plusargs("share_k=%d", share_base_k)) share_base_k = 0;
        share_base_limit = 255;
        if ($value$plusargs("share_limit=%s", limit_name)) begin
          if (limit_name == "below") share_base_limit = share_base_g - 1;
          else share_base_limit = limit_name.atoi();
        end
        if (share_base_limit < 1 || share_base_limit > 255) begin
          $error("limit %0d out of range", share_base_limit);
          $fatal(1, "TEST FAILED");
        end
        if ($test$plusargs("share_resets")) next_reset = 300;
      end
      "throughput": begin
        p_arrive = 100;
        p_multicast = 20;
      end
      "errors": next_injection = 500;
      "scrub": begin
        next_injection = 0;
        p_arrive = 40;
      end
      "reset":  next_reset = 300;
      "qm_1": begin
        directed_row   = 0;
        directed_cls   = 1;
        directed_queue = 1;
        next_injection = 200;
      end
      "qm_2": begin
        directed_row = BANK_ROWS - 1;
      end
      "mark": begin
        if (!$value$plusargs("mark=%s", mark_kind)) mark_kind = "random";
        if (!(mark_kind inside {"zero", "one", "limit", "above", "random"})) begin
          $error("unknown marking threshold %s", mark_kind);
          $fatal(1, "TEST FAILED");
        end
      end
      "one_queue": begin
        directed_row   = BANK_ROWS - 1;
        directed_cls   = NUM_CLASSES - 1;
        directed_queue = NUM_CLASSES - 1;
      end
      default: begin
        $error("unknown test %s", test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase
    $display("test %s, %0d slots, bank %0d (rows %0d to %0d, output %0d), XP_DEPTH %0d", test_name,
             slots_wanted, BANK, ROW_BASE, ROW_BASE + BANK_ROWS - 1, COLUMN, XP_DEPTH);

    inject = '0;
    reinit = '0;
    slot_reinit = '0;
    held_state = 0;
    held_row = 0;
    held_since = 0;
    arrival = '0;
    mc_alloc = '0;
    decision = '0;
    pick = '0;
    mark_cfg = '0;
    share_cfg = '{enable: 1'b0, guarantee: GUARANTEE_W'(1), shift: '0};
    uc_limit = LIMIT_W'(255);
    ctrl = '0;
    look = 1'b0;
    slot_mark = '0;
    mark_state = 32'h2545_f491;
    slot_pick = '0;
    head_checks = 0;
    phase = phase_onehot(0);
    phase_next = phase_onehot(1);
    aligned = 1'b0;
    aligned_next = 1'b0;
    mc_area = '0;
    mode = MODE_PORT;
    cycle = 0;
    slot_count = 0;
    repeat (3) @(posedge clk);
    do_reset();
    resets = 0;

    while (slot_count < slots_wanted) begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        break;
      end

      watch_errors();
      check_scrub();
      if (phase_now < 0) check_waiting();
      if (share_test) share_watch();
      if (init_window) share_init_window();
      if (phase_now == 0) check_phase0();
      if (share_test && phase_now == 2) share_check_flags();
      if (test_name == "share_case" && phase_now == 2) case_check_flags();
      if (phase_now == 2) check_heads();
      if (phase_now == SLOT_CYCLES - 1) begin
        check_phase7();
        slot_count++;
        if (test_name == "random" || test_name == "errors" || test_name == "reset"
            || test_name == "mark") begin
          p_arrive = ((slot_count / 200) % 2 == 0) ? 70 : 15;
        end
        force_all_rows = 1'b0;
        if (test_name == "qm_2") begin
          // One item to an empty queue of row 3 every other slot
          directed_cls = (slot_count % 2 == 0) ? $urandom_range(NUM_CLASSES - 1) : -1;
          if (directed_cls >= 0) directed_queue = directed_cls;
        end
      end

      if (next_reset >= 0 && slot_count >= next_reset && phase_now == $urandom_range(7)) begin
        do_reset();
        next_reset = slot_count + $urandom_range(100, 400);
        continue;
      end

      next_clock(1'b1);
      if (test_name == "errors" || test_name == "scrub" || test_name == "qm_1") begin
        drive_injection();
      end

      // Marking settings change only at the start of phase 0
      if (phase_now == 0) begin
        slot_mark = next_mark();
        mark_cfg <= slot_mark;
      end

      slot_reinit = '0;
      if (phase_now == SLOT_CYCLES - 1 && init_done && held_state == 1 && model.row_cells(
              held_row
          ) == 0 && !model.fenced[model.xp(
              held_row, 0
          )] && !(dec_pending && dec_row == held_row)
          && (!share_test || reinit_ready(held_row))) begin
        // The drained row is reinitialized as a disable would
        slot_reinit[held_row] = 1'b1;
        held_state = 2;
      end
      if (phase_now == 2 && held_state == 2) begin
        int area;
        area = $urandom_range(MC_AREA_MAX);
        mc_area[held_row] <= COUNT_W'(area);
        model.move_area(held_row, area);
        if (share_test) begin
          smodel.unicast[held_row] = XP_DEPTH - area;
          smodel.pending[held_row] = 1'b1;
        end
        moved[held_row] = area < MC_AREA_MAX;
        area_moves++;
        held_state = 3;
        held_since = slot_count;
      end
      if (phase_now == 0 && held_state == 3 && slot_count > held_since + 2) begin
        held_state = 0;
        if (share_test) reopen_row(held_row);
      end
      if (phase_now == 0 && held_state == 0 && !drain_running && !(share_test && any_row_shut())
          && (test_name == "random" || test_name == "reset" || test_name == "share")
          && $urandom_range(
              999
          ) < 3) begin
        held_row   = $urandom_range(BANK_ROWS - 1);
        held_state = 1;
      end
      if (phase_now == SLOT_CYCLES - 1 && init_done) begin
        for (int row = 0; row < BANK_ROWS; row++) begin
          // A fenced crosspoint is reinitialized once the scrubber has passed its bad word
          if (fenced_since[row] >= 0 && slot_count > fenced_since[row] + XP_DEPTH / 2 + 30) begin
            if (share_test) want_reinit(row);
            else slot_reinit[row] = 1'b1;
          end
          if ((test_name == "random" || test_name == "reset" || test_name == "share")
              && random_percent() == 0
              && $urandom_range(
                  3
              ) == 0) begin
            if (share_test) want_reinit(row);
            else slot_reinit[row] = 1'b1;
          end
          if (share_test && reinit_wanted[row] && reinit_ready(row)) begin
            slot_reinit[row] = 1'b1;
            reinit_wanted[row] = 1'b0;
            reopen_row(row);
          end
        end
      end
      // A drain's apply: new settings in one clock of the slot, every row reinitialized at
      // its phase 7
      if (share_test && apply_slot && phase_now == drain_change_phase) share_change();
      if (test_name == "share_case" && case_resize_area >= 0 && phase_now == 1) begin
        void'(model.reinit(0, 0));
        model.move_area(0, case_resize_area);
        mc_area[0] <= COUNT_W'(case_resize_area);
        smodel.unicast[0] = XP_DEPTH - case_resize_area;
        smodel.pending[0] = 1'b1;
      end
      if (test_name == "share_case" && case_resize_area >= 0 && phase_now == SLOT_CYCLES - 1) begin
        slot_reinit[0] = 1'b1;
      end
      if (share_test && apply_slot && !drain_direct && phase_now == SLOT_CYCLES - 1 && init_done) begin
        slot_reinit = '1;
      end
      reinit <= slot_reinit;

      if (phase_now == SLOT_CYCLES - 1 && init_done) begin
        make_arrivals();
        arrival  <= slot_arrival;
        mc_alloc <= slot_mc_alloc;
      end else begin
        arrival_t [BANK_ROWS-1:0] junk;
        junk = {BANK_ROWS{arrival_t'($urandom())}};
        for (int row = 0; row < BANK_ROWS; row++) junk[row].valid = 1'b0;
        slot_arrival = '0;
        arrival  <= junk;
        mc_alloc <= '0;
      end

      // The pick names the decision's destination and class, or a random multicast class
      if (phase_now == 1) begin
        slot_pick = '0;
        if (dec_pending) begin
          slot_pick.valid = 1'b1;
          slot_pick.cell_type = dec_record.cell_type;
          slot_pick.subport = dec_record.subport;
          slot_pick.cls = dec_record.cls;
        end else if ($urandom_range(1)) begin
          slot_pick.valid = 1'b1;
          slot_pick.cell_type = CELL_MULTICAST;
          slot_pick.cls = CLASS_W'($urandom_range(NUM_CLASSES - 1));
        end
        pick <= slot_pick;
      end else begin
        pick_t junk;
        junk = pick_t'($urandom());
        junk.valid = 1'b0;
        pick <= junk;
      end

      if (share_test) begin
        ctrl_record_t junk;
        junk = ctrl_record_t'($urandom());
        ctrl <= (phase_now == 4) ? slot_ctrl : junk;
        slot_look = phase_now == SLOT_CYCLES - 1 && init_done && random_percent() < 12;
        look <= slot_look;
      end

      if (phase_now == 4 && dec_pending) begin
        decision <= dec_record;
      end else begin
        decision_t junk;
        junk = decision_t'($urandom());
        junk.valid = 1'b0;
        decision <= junk;
      end
    end

    // Results
    $display("slots %0d, enqueues %0d, dequeues %0d, violations %0d, fence drops %0d", slot_count,
             enqueues, dequeues, violations, fence_drops);
    $display(
        "injections %0d (double %0d, into the free list %0d), single reports %0d, double reports %0d, resets %0d",
        injections, double_injections, free_list_injections, singles, doubles, resets);
    $display("reinitialized crosspoints %0d, cells lost %0d, cells dropped unfenced %0d", reinits,
             lost_cells, dropped_cells);
    $display("reinits meeting a departure %0d, an arrival %0d; discarded dequeues %0d",
             reinit_departures, reinit_arrivals, discards);
    $display("area moves %0d, unicast allocations after a move %0d, area count checks %0d",
             area_moves, moved_allocations, count_checks);
    $display("slots with an enqueue and a dequeue of one queue %0d", same_queue_slots);
    $display("multicast heads checked %0d", head_checks);
    $display("scrub write-backs checked %0d (%0d after waiting clocks)", scrub_checks,
             scrub_after_wait);
    $display("waits %0d (%0d longer than seven clocks), waiting clocks %0d", waits, long_waits,
             waiting_clocks);
    $display(
        "marking: %0d records checked (contended %0d, not %0d), backlog set %0d, clear with cells %0d, at the threshold %0d",
        mark_checks, contended_seen[1], contended_seen[0], mark_set, mark_clear, at_threshold);
    $display(
        "marking: threshold reached but last %0d, full areas leaving %0d, same-area arrivals %0d (%0d one below the threshold)",
        last_blocks, full_departures, same_area, same_area_edge);
    if (test_name == "throughput") begin
      $display(
          "throughput: %0d of %0d slots with %0d enqueues and 1 dequeue (%0.2f enqueues, %0.2f dequeues per slot)",
          full_slots, measured_slots, BANK_ROWS, real'(enqueues) / slot_count,
          real'(dequeues) / slot_count);
    end

    // Each test must have reached what it is for
    if (test_name == "random" && (violations == 0 || dequeues < slot_count / 2)) begin
      fail("random test saw no violation or too few dequeues");
    end
    if (test_name == "random" && head_checks == 0) fail("no multicast head was checked");
    if (scrub_enable && scrub_checks < slot_count) fail("too few scrub write-backs checked");
    if (stretch && (waits == 0 || long_waits == 0 || (scrub_enable && scrub_after_wait == 0))) begin
      fail("no waits, no long wait, or no scrub write-back after one");
    end
    if ((test_name == "errors" || test_name == "scrub" || test_name == "qm_1") && singles == 0) begin
      fail("no single error was reported");
    end
    if (test_name == "errors" && (doubles == 0 || fence_drops == 0)) begin
      fail("no double error was reported or no arrival met a fence");
    end
    if (test_name == "errors" && (reinits == 0 || lost_cells == 0)) begin
      fail("no fenced crosspoint was reinitialized with cells in it");
    end
    if (test_name == "random" && (reinits == 0 || dropped_cells == 0 || reinit_departures == 0
                                  || reinit_arrivals == 0)) begin
      fail("no reinit with cells, or none met a departure or an arrival");
    end
    if (test_name == "random" && (area_moves == 0 || moved_allocations == 0)) begin
      fail("no multicast area moved, or no allocation after a move");
    end
    if (dequeues > 20 && (discards == 0 || count_checks == 0)) fail("no discard or no count check");
    if (test_name == "reset" && resets < 3) fail("fewer than three resets");
    if (test_name == "random" && same_queue_slots == 0) fail("no enqueue met a dequeue");
    if (test_name == "errors" && free_list_injections == 0) fail("no free-list injection");
    if (test_name == "one_queue" && dequeues != slot_count - 1) begin
      fail("the single queue missed a slot");
    end
    if (test_name == "throughput" && full_slots != measured_slots) fail("throughput");
    if (dequeues > 20 && (mark_checks != dequeues || contended_seen[0] == 0
                          || contended_seen[1] == 0)) begin
      fail("marking fields not checked on every dequeue");
    end
    // What each threshold is for. With a threshold of 1 every unicast cell reaches it.
    if (test_name == "mark") begin
      bit reached;
      case (mark_kind)
        "zero": reached = mark_clear > 0;
        "one": reached = mark_set > 0 && last_blocks > 0;
        "limit": reached = mark_set > 0 && mark_clear > 0 && same_area_edge > 0;
        "above": reached = mark_clear > 0 && full_departures > 0;
        default:
        reached = mark_set > 0 && mark_clear > 0 && at_threshold > 0 && same_area_edge > 0
            && last_blocks > 0;
      endcase
      if (!reached || same_area == 0) fail($sformatf("marking test %s missed its cases", mark_kind));
    end

    if (test_name == "share_case") begin
      $display("case %0d: stage %0d reached, %0d case checks", case_id, case_stage, case_checks);
      if (case_stage != 99 || case_checks < 5) fail("the case did not run to its end");
    end
    if (share_test) begin
      $display("sharing: %0d resets, %0d init windows checked", resets, init_windows);
      if (init_windows == 0 || init_windows < resets) fail("flags not checked after a reset");
      if ($test$plusargs("share_resets") && resets < 3) fail("fewer than three resets");
    end
    if (share_test && test_name != "share_case") begin
      $display(
          "sharing: loans %0d, take-backs %0d, grants %0d, applies %0d (%0d with loans out), drains %0d",
          share_loans, share_takes, share_grants, share_applies, share_loan_applies, share_drains);
      $display(
          "sharing: violations %0d, flag checks %0d (lend %0d, take %0d), allocation checks %0d (%0d above G)",
          share_violations, share_flag_checks, share_lend_seen, share_take_seen, share_alloc_checks,
          share_grown);
      $display("sharing: looks %0d, marks set %0d, cleared %0d, recalls %0d, foreign records %0d, direct writes %0d, row revokes %0d",
               share_looks, share_marks, share_mark_clears, share_recalls, share_foreign,
               direct_writes, share_row_revokes);
      if (share_loans == 0 || share_grants == 0 || share_violations == 0 || share_lend_seen == 0
          || share_flag_checks == 0 || share_alloc_checks == 0 || share_foreign == 0
          || share_row_revokes == 0) begin
        fail("sharing test saw no loan, grant, violation, lend flag, foreign record or row revoke");
      end
      if (share_base_limit > share_base_g && (share_takes == 0 || share_take_seen == 0
          || share_marks == 0 || share_mark_clears == 0 || share_recalls == 0
          || share_loan_applies == 0 || share_drains == 0 || direct_writes == 0)) begin
        fail("sharing test saw no take-back, mark, mark clear, recall or apply with loans out");
      end
    end

    report_result();
    $finish;
  end

  // Proof properties as concurrent assertions: every location of every row, and each
  // queue of each row followed through a randomly picked cell
  logic track_pick;

  always @(posedge clk) track_pick <= $urandom_range(0, 3) == 0;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_props_row
    for (genvar addr = 0; addr < XP_DEPTH; addr++) begin : g_props_addr
      rdg_qm_bank_props #(
          .BANK_GROUP  (GROUP),
          .OUTPUT_INDEX(COLUMN)
      ) u_props (
          .clk_i         (clk),
          .rst_ni        (rst_n),
          .phase_i       (phase),
          .subport_mode_i(mode),
          .arrival_i     (arrival),
          .decision_i    (decision),
          .reinit_i      (reinit),
          .fence_i       (fence),
          .enqueue_i     (enqueue),
          .enqueue_addr_i(enqueue_addr),
          .dequeue_i     (dequeue),
          .active_i      (init_done && aligned),
          .track_row_i   (BANK_ROW_W'(row)),
          .track_addr_i  (ADDR_W'(addr)),
          .track_queue_i (QUEUE_W'((row * XP_DEPTH + addr) % XP_QUEUES)),
          .track_pick_i  (track_pick)
      );
    end
  end

endmodule
