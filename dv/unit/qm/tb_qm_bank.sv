// Queue bank testbench against reference queues (+test=NAME, +slots=N, +no_scrub, +stretch,
// and for the marking test +mark=zero|one|limit|above|random and +mode=port|subport)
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
  logic                                                        aligned;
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
      .aligned_i       (aligned),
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

      if (test_name == "qm_1" || test_name == "qm_2" || test_name == "one_queue") begin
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
      slot_arrival[row]  = item;
      slot_mc_alloc[row] = alloc;
    end
  endtask

  // Checks at the end of phase 7: allocations, then the dequeue and its release
  task automatic check_phase7();
    slot_enqueues = 0;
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
            || random_percent() < p_decide)) begin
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
    rst_n <= 1'b0;
    aligned <= 1'b0;
    phase <= '0;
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
      phase <= phase_onehot($urandom_range(SLOT_CYCLES - 1));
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
    rst_n   <= 1'b1;
    aligned <= 1'b1;
    phase   <= phase_onehot(0);
    phase_now  = 0;
    prev_phase = -1;
    resets++;

    // The init sweep ends within XP_DEPTH + 8 clocks
    wait_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      wait_cycles++;
      prev_phase = phase_now;
      phase_now = (phase_now + 1) % SLOT_CYCLES;
      phase <= phase_onehot(phase_now);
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
    phase = '0;
    aligned = 1'b0;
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
      if (phase_now == 0) check_phase0();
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

      // Next clock, a waiting one after phase 7 now and then
      if (stretch && phase_now == SLOT_CYCLES - 1 && init_done && random_percent() < 40) begin
        wait_left = next_wait();
        waits++;
        if (wait_left > SLOT_CYCLES - 1) long_waits++;
      end
      prev_phase = phase_now;
      if (wait_left > 0) begin
        wait_left--;
        waiting_clocks++;
        phase_now = -1;
        phase <= '0;
      end else begin
        phase_now = (phase_now + 1) % SLOT_CYCLES;
        phase <= phase_onehot(phase_now);
      end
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
          )] && !(dec_pending && dec_row == held_row)) begin
        // The drained row is reinitialized as a disable would
        slot_reinit[held_row] = 1'b1;
        held_state = 2;
      end
      if (phase_now == 2 && held_state == 2) begin
        int area;
        area = $urandom_range(MC_AREA_MAX);
        mc_area[held_row] <= COUNT_W'(area);
        model.move_area(held_row, area);
        moved[held_row] = area < MC_AREA_MAX;
        area_moves++;
        held_state = 3;
        held_since = slot_count;
      end
      if (phase_now == 0 && held_state == 3 && slot_count > held_since + 2) held_state = 0;
      if (phase_now == 0 && held_state == 0 && (test_name == "random" || test_name == "reset")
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
            slot_reinit[row] = 1'b1;
          end
          if ((test_name == "random" || test_name == "reset") && random_percent() == 0
              && $urandom_range(
                  3
              ) == 0) begin
            slot_reinit[row] = 1'b1;
          end
        end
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
