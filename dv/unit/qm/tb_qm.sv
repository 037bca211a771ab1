// Queue manager testbench through the unit's ports (+test=NAME, +slots=N, +stretch)
//
// The random test also reinitializes crosspoints, rows and columns now and then, and looks
// up one crosspoint's area counts every slot. With +stretch, waiting clocks with no phase
// follow phase 7 now and then. The sharing inputs carry random settings with every enable
// clear, grants and revokes, and looks, which must change nothing, and each bank's sharing
// ports are checked against their rows and column of the unit's ports.

`timescale 1ns / 1ps

module tb_qm;

  import rdg_pkg::*;
  import rdg_qm_pkg::*;
  import qm_ref_pkg::*;
  import rdg_unit_check_pkg::fail;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic       [ SLOT_CYCLES-1:0]                                phase;
  logic       [ SLOT_CYCLES-1:0]                                phase_next;
  logic                                                         aligned;
  logic                                                         aligned_next;
  arrival_t   [  NUM_INPUTS-1:0]                                arrival;
  mc_alloc_t  [  NUM_INPUTS-1:0]                                mc_alloc;
  port_mode_e [ NUM_OUTPUTS-1:0]                                mode;
  logic       [  NUM_INPUTS-1:0][   COUNT_W-1:0]                mc_area;
  decision_t  [ NUM_OUTPUTS-1:0]                                decision;
  decision_t  [ NUM_OUTPUTS-1:0][NUM_BANK_GROUPS-1:0]           bank_decision;
  mark_cfg_t  [ NUM_OUTPUTS-1:0]                                mark_cfg;
  logic                                                         inject_done;
  logic                                                         init_done;
  logic       [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty;
  logic       [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]                fence;
  store_cmd_t [  NUM_INPUTS-1:0]                                store;
  dequeue_t   [ NUM_OUTPUTS-1:0]                                dequeue;
  logic       [  NUM_INPUTS-1:0]                                accepted;
  violation_t [  NUM_INPUTS-1:0]                                violation;
  logic       [  NUM_INPUTS-1:0]                                fence_drop;
  logic       [   NUM_BANKS-1:0]                                ram_single;
  ram_error_t [   NUM_BANKS-1:0]                                ram_double;
  logic       [   NUM_BANKS-1:0][   COUNT_W+1:0]                cells_lost;
  logic       [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]                reinit;
  occ_query_t                                                   occ_query;
  logic       [NUM_SUBPORTS-1:0][   COUNT_W-1:0]                uc_occupancy;
  share_cfg_t [ NUM_OUTPUTS-1:0]                                share_cfg;
  logic       [ NUM_OUTPUTS-1:0][   LIMIT_W-1:0]                uc_limit;
  logic       [RECALL_IDLE_W-1:0]                               recall_idle;
  logic                                                         recall_idle_write;
  ctrl_record_t                                                 ctrl;
  share_flags_t [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] share_flags;
  recall_t                                                      recall;

  // Every bank reads its own copy of its column's decision, as the arbiter registers them
  always_comb begin
    for (int column = 0; column < NUM_OUTPUTS; column++) begin
      bank_decision[column] = {NUM_BANK_GROUPS{decision[column]}};
    end
  end

  rdg_qm u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .phase_next_i  (phase_next),
      .aligned_i     (aligned),
      .aligned_next_i(aligned_next),
      .arrival_i     (arrival),
      .mc_alloc_i    (mc_alloc),
      .subport_mode_i(mode),
      .mc_area_i     (mc_area),
      .decision_i    (bank_decision),
      .pick_i        ('0),
      .mark_cfg_i    (mark_cfg),
      .reinit_i      (reinit),
      .scrub_enable_i(1'b1),
      .occ_query_i   (occ_query),
      .share_cfg_i   (share_cfg),
      .uc_limit_i    (uc_limit),
      .recall_idle_i (recall_idle),
      .recall_idle_write_i(recall_idle_write),
      .ctrl_i        (ctrl),
      .recall_taken_i(1'b0),
      .inject_i      ('0),
      .inject_done_o (inject_done),
      .init_done_o   (init_done),
      .nonempty_o    (nonempty),
      .fence_o       (fence),
      .store_o       (store),
      .dequeue_o     (dequeue),
      .mc_head_o     (),
      .accepted_o    (accepted),
      .violation_o   (violation),
      .fence_drop_o  (fence_drop),
      .ram_single_o  (ram_single),
      .ram_double_o  (ram_double),
      .cells_lost_o  (cells_lost),
      .uc_occupancy_o(uc_occupancy),
      .share_flags_o (share_flags),
      .recall_o      (recall)
  );

  // Sharing ports of every bank against the unit's ports, in every clock
  int share_wiring_checks = 0;
  int looks_seen = 0;

  for (genvar group = 0; group < NUM_BANK_GROUPS; group++) begin : g_group
    for (genvar column = 0; column < NUM_OUTPUTS; column++) begin : g_column
      always @(negedge clk) begin
        if (rst_n) begin
          share_wiring_checks++;
          if (u_dut.g_group[group].g_column[column].u_bank.share_cfg_i !== share_cfg[column]
              || u_dut.g_group[group].g_column[column].u_bank.uc_limit_i !== uc_limit[column]
              || u_dut.g_group[group].g_column[column].u_bank.ctrl_i !== ctrl
              || u_dut.g_group[group].g_column[column].u_bank.look_i !== u_dut.u_recall.look_o) begin
            fail($sformatf("bank of group %0d, column %0d: sharing inputs miswired", group,
                           column));
          end
          if (u_dut.g_group[group].g_column[column].u_bank.phase_q !== phase
              || u_dut.g_group[group].g_column[column].u_bank.aligned_q !== aligned) begin
            fail($sformatf("bank of group %0d, column %0d: phase copy differs", group, column));
          end
          for (int row = 0; row < BANK_ROWS; row++) begin
            if (share_flags[column][group*BANK_ROWS+row]
                    !== u_dut.g_group[group].g_column[column].u_bank.share_flags_o[row]
                || u_dut.u_recall.mark_i[column][group*BANK_ROWS+row]
                    !== u_dut.g_group[group].g_column[column].u_bank.recall_mark_o[row]
                || u_dut.u_recall.clear_i[column][group*BANK_ROWS+row]
                    !== u_dut.g_group[group].g_column[column].u_bank.recall_clear_o[row]) begin
              fail($sformatf("bank of group %0d, column %0d, row %0d: sharing outputs miswired",
                             group, column, row));
            end
          end
        end
      end
    end
  end

  // Nothing shares, so no flag, mark or offer may show
  always @(negedge clk) begin
    if (rst_n) begin
      if (share_flags !== '0) fail("lend or take-back flag with sharing off");
      if (u_dut.u_recall.mark_i !== '0) fail("recall mark with sharing off");
      if (recall.valid !== 1'b0) fail("recall offer with sharing off");
      if (u_dut.u_recall.look_o === 1'b1) looks_seen++;
    end
  end

  qm_ref                                        model;
  string                                        test_name;
  int                                           slots_wanted;
  int                                           cycle;
  int                                           phase_now;
  int                                           prev_phase;
  // The phase and aligned flag of the clock after the driven one, for the banks' phase copies
  int                                           phase_ahead;
  bit                                           aligned_now;
  bit                                           aligned_ahead;

  // Waiting clocks after phase 7 (phase_now is -1 in one), and the store commands seen in
  // the clock after phase 7, which hold to the end of phase 0
  bit                                           stretch;
  int                                           wait_left;
  int                                           waits;
  int                                           waiting_clocks;
  int                                           held_checks;
  store_cmd_t [ NUM_INPUTS-1:0]                 held_store;
  int                                           slot_count;

  arrival_t   [ NUM_INPUTS-1:0]                 slot_arrival;
  mc_alloc_t  [ NUM_INPUTS-1:0]                 slot_mc_alloc;

  bit                                           dec_pending        [ NUM_OUTPUTS];
  int                                           dec_row            [ NUM_OUTPUTS];
  int                                           dec_queue          [ NUM_OUTPUTS];
  int                                           dec_addr           [ NUM_OUTPUTS];
  decision_t                                    dec_record         [ NUM_OUTPUTS];

  // Marking settings of the slot, and the area count and last-cell flag of each decision
  mark_cfg_t  [NUM_OUTPUTS-1:0]                 slot_mark;
  logic       [           31:0]                 mark_state;
  int                                           dec_count          [ NUM_OUTPUTS];
  bit                                           dec_last           [ NUM_OUTPUTS];
  int                                           mark_set;
  int                                           mark_clear;
  int                                           contended_seen     [           2];

  // Releases of this slot's departures, applied after the next arrivals are taken
  int                                           release_row        [           $];
  int                                           release_column     [           $];
  int                                           release_queue      [           $];
  int                                           release_addr       [           $];

  // Reinit of the last phase 7, applied after its arrivals and departures
  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] slot_reinit;
  occ_query_t                                   slot_query;
  int                                           expected_count     [NUM_SUBPORTS];
  int                                           reinits;
  int                                           reinit_drops;
  int                                           discards;
  int                                           lookups;
  int                                           nonzero_lookups;

  int                                           enqueues;
  int                                           arrivals;
  int                                           dequeues;
  int                                           violations;
  int                                           multicast_slots;
  int                                           measured_slots;
  int                                           full_dequeue_slots;

  // The marking settings come from a generator of their own, so that the other stimulus
  // stays as it was
  function automatic int mark_random(int low, int high);
    mark_state ^= mark_state << 13;
    mark_state ^= mark_state >> 17;
    mark_state ^= mark_state << 5;
    return low + int'(mark_state % 32'(high - low + 1));
  endfunction

  // Thresholds mostly around the area size of a random row
  function automatic mark_cfg_t next_mark(int column);
    mark_cfg_t cfg;
    int size;
    cfg.class_mask = NUM_CLASSES'(mark_random(0, 255));
    cfg.contention = MARK_THRESHOLD_W'(mark_random(0, 255));
    cfg.mc_backlog = MARK_THRESHOLD_W'(mark_random(0, 255));
    size = model.size_of(mark_random(0, NUM_INPUTS - 1), column);
    cfg.uc_backlog = MARK_THRESHOLD_W'((mark_random(0, 4) != 0) ? mark_random(0, size + 2)
                                                                 : mark_random(0, 255));
    return cfg;
  endfunction

  task automatic make_arrivals();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      arrival_t  item;
      mc_alloc_t alloc;
      int        addr;
      item = arrival_t'($urandom());
      alloc = '0;
      // Random traffic alternates between overload and drain every 200 slots
      item.valid = (test_name == "throughput") ||
          ($urandom_range(99) < (((slot_count / 200) % 2 == 0) ? 80 : 4));
      addr = model.free_mc_addr(row);
      if (addr >= 0 && (test_name == "throughput" || $urandom_range(99) < 30)) begin
        item.cell_type = CELL_MULTICAST;
        item.fanout = (test_name == "throughput") ? '1 : NUM_OUTPUTS'($urandom());
        alloc.valid = item.valid;
        alloc.addr = ADDR_W'(addr);
      end else begin
        item.cell_type = CELL_UNICAST;
        // Throughput spreads each row evenly over the outputs, so no area fills in its run
        item.fanout = NUM_OUTPUTS'(1) << ((test_name == "throughput")
                    ? (row + slot_count) % NUM_OUTPUTS : $urandom_range(NUM_OUTPUTS - 1));
      end
      slot_arrival[row]  = item;
      slot_mc_alloc[row] = alloc;
    end
  endtask

  // Store commands and events of the previous slot, in the clock after its phase 7
  task automatic check_arrivals();
    int slot_enqueues;
    bit all_multicast;
    slot_enqueues = 0;
    all_multicast = 1'b1;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      arrival_t                   item;
      logic     [NUM_OUTPUTS-1:0] expect_fanout;
      bit                         expect_violation;
      int                         violation_column;
      int                         subport;
      bit                         expect_fence_drop;
      item = slot_arrival[row];
      subport = int'(item.subport);
      expect_fanout = '0;
      expect_violation = 1'b0;
      expect_fence_drop = 1'b0;
      violation_column = 0;
      if (item.valid) arrivals++;
      if (!(item.valid && item.cell_type == CELL_MULTICAST && slot_mc_alloc[row].valid)) begin
        all_multicast = 1'b0;
      end

      for (int column = 0; column < NUM_OUTPUTS; column++) begin
        if (!(item.valid && item.fanout[column])) continue;
        if (slot_reinit[column][row] && (item.cell_type == CELL_UNICAST
                                         || slot_mc_alloc[row].valid)) begin
          // A crosspoint reinitialized in the arrival's phase refuses it, as if fenced
          expect_fence_drop = 1'b1;
          reinit_drops++;
          continue;
        end
        if (item.cell_type == CELL_UNICAST) begin
          outcome_e outcome;
          outcome = model.unicast_outcome(row, column, subport);
          if (outcome == OUTCOME_ENQUEUE) expect_fanout[column] = 1'b1;
          if (outcome == OUTCOME_VIOLATION) begin
            expect_violation = 1'b1;
            violation_column = column;
          end
        end else if (slot_mc_alloc[row].valid) begin
          expect_fanout[column] = 1'b1;
        end
      end

      if (store[row].valid !== (expect_fanout != '0) || accepted[row] !== (expect_fanout != '0)
          || (expect_fanout != '0 && (store[row].fanout !== expect_fanout
                                      || store[row].cell_type !== item.cell_type))) begin
        fail($sformatf(
             "slot %0d row %0d: store %p, expected fan-out %b",
             slot_count,
             row,
             store[row],
             expect_fanout
             ));
        continue;
      end
      if (violation[row].valid !== expect_violation
          || (expect_violation && (violation[row].row != INPUT_W'(row)
              || violation[row].output_index != OUTPUT_W'(violation_column)
              || int'(violation[row].area) != model.area_of(
              violation_column, subport
          )))) begin
        fail($sformatf("slot %0d row %0d: violation %p", slot_count, row, violation[row]));
      end
      if (fence_drop[row] !== expect_fence_drop) begin
        fail($sformatf(
             "row %0d: fence drop %b, expected %b", row, fence_drop[row], expect_fence_drop));
      end
      if (expect_violation) violations++;

      if (expect_fanout != '0 && item.cell_type == CELL_MULTICAST
          && store[row].addr != slot_mc_alloc[row].addr) begin
        fail($sformatf(
             "row %0d: multicast store at %0d, expected %0d",
             row,
             store[row].addr,
             slot_mc_alloc[row].addr
             ));
      end
      for (int column = 0; column < NUM_OUTPUTS; column++) begin
        if (expect_fanout[column]) begin
          model.enqueue(row, column, item.cell_type, subport, int'(item.cls),
                        int'(store[row].addr));
          enqueues++;
          slot_enqueues++;
        end
      end
    end

    slot_arrival = '0;

    // Departures of the previous slot free their locations after its allocations
    while (release_row.size() > 0) begin
      model.free_cell(release_row.pop_front(), release_column.pop_front(),
                      release_queue.pop_front(), release_addr.pop_front());
    end

    // Then the reinit, whose crosspoints are neither fenced nor count lost cells here
    for (int column = 0; column < NUM_OUTPUTS; column++) begin
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (slot_reinit[column][row]) begin
          void'(model.reinit(row, column));
          reinits++;
        end
      end
    end
    slot_reinit = '0;

    if (test_name == "throughput" && slot_count > 0 && all_multicast) begin
      multicast_slots++;
      if (slot_enqueues != NUM_INPUTS * NUM_OUTPUTS) begin
        fail($sformatf("slot %0d: %0d enqueues", slot_count - 1, slot_enqueues));
      end
    end
  endtask

  task automatic check_flags_and_decide();
    for (int column = 0; column < NUM_OUTPUTS; column++) begin
      int candidates_row  [$];
      int candidates_queue[$];
      for (int row = 0; row < NUM_INPUTS; row++) begin
        for (int queue = 0; queue < XP_QUEUES; queue++) begin
          bit expected;
          expected = model.length(row, column, queue) > 0;
          if (nonempty[column][row][queue] !== expected) begin
            fail($sformatf(
                 "slot %0d crosspoint (%0d, %0d) queue %0d: non-empty %b",
                 slot_count,
                 row,
                 column,
                 queue,
                 nonempty[column][row][queue]
                 ));
          end
          if (expected) begin
            candidates_row.push_back(row);
            candidates_queue.push_back(queue);
          end
        end
      end
      if (fence[column] !== '0) fail("fence without an error");

      dec_pending[column] = 1'b0;
      if (candidates_row.size() > 0 && (test_name == "throughput" || $urandom_range(99) < 90)) begin
        int pick;
        int queue;
        pick = $urandom_range(candidates_row.size() - 1);
        queue = candidates_queue[pick];
        dec_pending[column] = 1'b1;
        dec_row[column] = candidates_row[pick];
        dec_queue[column] = queue;
        dec_addr[column] = model.dequeue(dec_row[column], column, queue);
        // The head has already left the reference queue
        dec_last[column] = model.length(dec_row[column], column, queue) == 0;
        dec_count[column] = (queue < UC_QUEUES)
            ? model.occupancy[model.xp(dec_row[column], column)][queue/NUM_CLASSES] : 0;
        dec_record[column] = decision_t'($urandom());
        dec_record[column].valid = 1'b1;
        dec_record[column].row = INPUT_W'(dec_row[column]);
        dec_record[column].cell_type = (queue >= UC_QUEUES) ? CELL_MULTICAST : CELL_UNICAST;
        dec_record[column].cls = CLASS_W'(queue % NUM_CLASSES);
        if (queue < UC_QUEUES) dec_record[column].subport = SUBPORT_W'(queue / NUM_CLASSES);
      end
    end
  endtask

  task automatic check_dequeues();
    int slot_dequeues;
    slot_dequeues = 0;
    for (int column = 0; column < NUM_OUTPUTS; column++) begin
      if (dec_pending[column]) begin
        if (dequeue[column].valid !== 1'b1 || dequeue[column].addr != ADDR_W'(dec_addr[column])
            || dequeue[column].row != INPUT_W'(dec_row[column])
            || dequeue[column].cell_type != dec_record[column].cell_type
            || dequeue[column].cls != dec_record[column].cls
            || dequeue[column].discard != dec_record[column].discard) begin
          fail($sformatf(
               "slot %0d output %0d: dequeue %p, expected row %0d addr %0d",
               slot_count,
               column,
               dequeue[column],
               dec_row[column],
               dec_addr[column]
               ));
        end
        begin
          int  threshold;
          bit  expected;
          threshold = int'(slot_mark[column].uc_backlog);
          expected = dec_record[column].cell_type == CELL_UNICAST && !dec_last[column]
                  && threshold != 0 && dec_count[column] >= threshold;
          if (dequeue[column].contended !== dec_record[column].contended
              || dequeue[column].last !== dec_last[column]
              || dequeue[column].uc_backlog !== expected) begin
            fail($sformatf(
                 "slot %0d output %0d: contended %b last %b backlog %b, expected %b %b %b (count %0d, threshold %0d)",
                 slot_count, column, dequeue[column].contended, dequeue[column].last,
                 dequeue[column].uc_backlog, dec_record[column].contended, dec_last[column],
                 expected, dec_count[column], threshold));
          end
          contended_seen[dec_record[column].contended]++;
          if (expected) mark_set++;
          else if (dec_record[column].cell_type == CELL_UNICAST && !dec_last[column]) mark_clear++;
        end
        dequeues++;
        slot_dequeues++;
        if (dequeue[column].discard) discards++;
        release_row.push_back(dec_row[column]);
        release_column.push_back(column);
        release_queue.push_back(dec_queue[column]);
        release_addr.push_back(dec_addr[column]);
      end else if (dequeue[column].valid !== 1'b0) begin
        fail($sformatf("output %0d: dequeue without a decision", column));
      end
    end
    if (test_name == "throughput" && slot_count >= 1) begin
      measured_slots++;
      if (slot_dequeues == NUM_OUTPUTS) full_dequeue_slots++;
    end
  endtask

  // Area counts of the queried crosspoint before this slot's departures, valid during phase 3
  task automatic note_lookup();
    for (int area = 0; area < NUM_SUBPORTS; area++) begin
      expected_count[area] = slot_query.valid ?
          model.occupancy[model.xp(slot_query.row, slot_query.output_index)][area] : 0;
    end
  endtask

  task automatic check_lookup();
    for (int area = 0; area < NUM_SUBPORTS; area++) begin
      if (int'(uc_occupancy[area]) !== expected_count[area]) begin
        fail($sformatf(
             "slot %0d lookup (%0d, %0d) area %0d: %0d, expected %0d",
             slot_count,
             slot_query.row,
             slot_query.output_index,
             area,
             uc_occupancy[area],
             expected_count[area]
             ));
      end
    end
    if (slot_query.valid) lookups++;
    if (slot_query.valid && expected_count.sum() != 0) nonzero_lookups++;
  endtask

  // Arrival events last only the clock after phase 7, and the store commands stay from then
  // to the end of phase 0
  task automatic check_outside_arrivals();
    logic [NUM_INPUTS-1:0] violation_valid;
    for (int row = 0; row < NUM_INPUTS; row++) violation_valid[row] = violation[row].valid;
    if (accepted !== '0 || fence_drop !== '0 || violation_valid !== '0) begin
      fail($sformatf("slot %0d phase %0d: arrival event outside the clock after phase 7",
                     slot_count, phase_now));
    end
    if (phase_now <= 0) begin
      if (store !== held_store) begin
        fail($sformatf("slot %0d phase %0d: store commands not held", slot_count, phase_now));
      end
    end else if (store !== '0) begin
      fail($sformatf("slot %0d phase %0d: store command after phase 0", slot_count, phase_now));
    end
    if (phase_now != 3 && uc_occupancy !== '0) begin
      fail($sformatf("slot %0d phase %0d: occupancy outside phase 3", slot_count, phase_now));
    end
  endtask

  function automatic logic [SLOT_CYCLES-1:0] phase_bits(int index);
    return (index < 0) ? '0 : phase_onehot(index);
  endfunction

  function automatic int next_wait();
    int clocks;
    clocks = $urandom_range(1, 7);
    while ($urandom_range(3) == 0) clocks += $urandom_range(1, 8);
    return clocks;
  endfunction

  // Reinit of a crosspoint, a row or a column, now and then
  function automatic logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] random_reinit();
    logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] result;
    int row;
    int column;
    result = '0;
    if (test_name != "random" || $urandom_range(99) >= 3) return result;
    row = $urandom_range(NUM_INPUTS - 1);
    column = $urandom_range(NUM_OUTPUTS - 1);
    case ($urandom_range(
        2
    ))
      0: result[column][row] = 1'b1;
      1: for (int o = 0; o < NUM_OUTPUTS; o++) result[o][row] = 1'b1;
      default: result[column] = '1;
    endcase
    return result;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("slots=%d", slots_wanted)) slots_wanted = 1000;
    stretch = $test$plusargs("stretch");
    wait_left = 0;
    waits = 0;
    waiting_clocks = 0;
    held_checks = 0;
    held_store = '0;
    model = new(NUM_INPUTS, NUM_OUTPUTS);
    $display("test %s, %0d slots, %0d inputs, %0d outputs, XP_DEPTH %0d", test_name, slots_wanted,
             NUM_INPUTS, NUM_OUTPUTS, XP_DEPTH);

    for (int column = 0; column < NUM_OUTPUTS; column++) begin
      mode[column] = (test_name == "throughput") ? MODE_PORT : port_mode_e'($urandom_range(1));
      model.mode[column] = mode[column];
    end
    for (int row = 0; row < NUM_INPUTS; row++) begin
      int area;
      area = (test_name == "throughput") ? MC_AREA_MAX : $urandom_range(MC_AREA_MAX);
      mc_area[row] = COUNT_W'(area);
      model.mc_area[row] = area;
    end

    // In reset the inputs show the timer's reset values
    phase = phase_onehot(0);
    phase_next = phase_onehot(1);
    aligned = 1'b0;
    aligned_next = 1'b0;
    arrival = '0;
    mc_alloc = '0;
    decision = '0;
    mark_cfg = '0;
    slot_mark = '0;
    mark_state = 32'h2545_f491;
    reinit = '0;
    slot_reinit = '0;
    occ_query = '0;
    slot_query = '0;
    // Register reset values: SHARE 0x100 and a limit of 1
    for (int column = 0; column < NUM_OUTPUTS; column++) begin
      share_cfg[column] = '0;
      share_cfg[column].guarantee = GUARANTEE_W'(1);
      uc_limit[column] = LIMIT_W'(1);
    end
    recall_idle = RECALL_IDLE_W'($urandom_range(3, 1));
    recall_idle_write = 1'b0;
    ctrl = '0;
    for (int area = 0; area < NUM_SUBPORTS; area++) expected_count[area] = 0;
    slot_arrival = '0;
    slot_count = 0;
    cycle = 0;
    repeat (3) @(posedge clk);
    // Aligned from the phase 0 of the second slot, as the timer shows it after an edge
    rst_n <= 1'b1;
    phase_now = 0;
    phase_ahead = 1;
    aligned_now = 1'b0;
    aligned_ahead = 1'b0;
    prev_phase = -1;

    while (slot_count < slots_wanted) begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        break;
      end
      if (ram_single !== '0 || ram_double !== '0) fail("memory error without injection");
      if (cells_lost !== '0) fail("cells lost without a reinit");

      if (prev_phase == SLOT_CYCLES - 1) begin
        if (init_done) check_arrivals();
        held_store = store;
        if (phase_now != 3 && uc_occupancy !== '0) fail("occupancy outside phase 3");
      end else begin
        check_outside_arrivals();
      end
      if (phase_now == 0 && held_store != '0) held_checks++;
      if (phase_now == 0 && init_done) begin
        note_lookup();
        check_flags_and_decide();
      end
      if (phase_now == 3 && init_done) check_lookup();
      if (phase_now == SLOT_CYCLES - 1 && init_done) begin
        check_dequeues();
        slot_count++;
      end

      // Next clock, and the one after it, with waiting clocks after phase 7 now and then
      prev_phase = phase_now;
      phase_now = phase_ahead;
      aligned_now = aligned_ahead;
      if (phase_now < 0) waiting_clocks++;
      if (stretch && phase_now == SLOT_CYCLES - 1 && init_done && $urandom_range(99) < 40) begin
        wait_left = next_wait();
        waits++;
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
      // Marking settings change only at the start of phase 0
      if (phase_now == 0) begin
        for (int column = 0; column < NUM_OUTPUTS; column++) slot_mark[column] = next_mark(column);
        mark_cfg <= slot_mark;
      end
      if (phase_now == SLOT_CYCLES - 1 && init_done) begin
        make_arrivals();
        arrival  <= slot_arrival;
        mc_alloc <= slot_mc_alloc;
        slot_reinit = random_reinit();
        reinit <= slot_reinit;
      end else begin
        arrival  <= '0;
        mc_alloc <= '0;
        reinit   <= '0;
      end
      if (phase_now == 0 && init_done) begin
        slot_query = occ_query_t'($urandom());
        slot_query.valid = $urandom_range(9) != 0;
        if (!slot_query.valid) slot_query = '0;
        occ_query <= slot_query;
      end else begin
        occ_query_t junk;
        junk = occ_query_t'($urandom());
        junk.valid = 1'b0;
        occ_query <= junk;
      end
      for (int column = 0; column < NUM_OUTPUTS; column++) begin
        decision[column] <= (phase_now == 4 && dec_pending[column]) ? dec_record[column] : '0;
      end

      // Sharing inputs, with every enable clear
      if (phase_now == 0 && $urandom_range(9) == 0) begin
        int column;
        share_cfg_t cfg;
        column = $urandom_range(NUM_OUTPUTS - 1);
        cfg = share_cfg_t'($urandom());
        cfg.enable = 1'b0;
        cfg.guarantee = GUARANTEE_W'($urandom_range(GUARANTEE_MAX, 1));
        share_cfg[column] <= cfg;
        uc_limit[column] <= LIMIT_W'($urandom_range(255, 1));
      end
      ctrl <= (phase_now == 4) ? ctrl_record_t'($urandom()) : '0;
      recall_idle_write <= 1'b0;
      if ($urandom_range(199) == 0) begin
        recall_idle <= RECALL_IDLE_W'($urandom_range(3));
        recall_idle_write <= 1'b1;
      end
    end

    $display("slots %0d, arrivals %0d, enqueues %0d, dequeues %0d, violations %0d", slot_count,
             arrivals, enqueues, dequeues, violations);
    if (test_name == "throughput") begin
      $display(
          "throughput: %0d slots with every row multicast to every output, %0d enqueues each (%0d per bank)",
          multicast_slots, NUM_INPUTS * NUM_OUTPUTS, BANK_ROWS);
      $display("throughput: %0d of %0d slots with a dequeue on every output", full_dequeue_slots,
               measured_slots);
      if (multicast_slots < 8 || full_dequeue_slots != measured_slots || violations != 0) begin
        fail("throughput");
      end
    end
    $display("reinitialized crosspoints %0d, arrivals refused by a reinit %0d, discards %0d",
             reinits, reinit_drops, discards);
    $display("occupancy lookups %0d (%0d with cells)", lookups, nonzero_lookups);
    $display("waits %0d, waiting clocks %0d, store commands checked at phase 0 %0d", waits,
             waiting_clocks, held_checks);
    if (held_checks == 0 || (stretch && waits == 0)) fail("no held store commands or no waits");
    $display("marking: contended %0d, not %0d; unicast backlog set %0d, clear behind other cells %0d",
             contended_seen[1], contended_seen[0], mark_set, mark_clear);
    if (test_name == "random" && (mark_set == 0 || mark_clear == 0 || contended_seen[0] == 0
                                  || contended_seen[1] == 0)) begin
      fail("marking fields not seen both ways");
    end
    if (test_name == "random" && (violations == 0 || dequeues < slot_count)) begin
      fail("random test saw no violation or too few dequeues");
    end
    if (test_name == "random" && (reinits == 0 || reinit_drops == 0 || discards == 0)) begin
      fail("random test saw no reinit, no arrival refused by one, or no discard");
    end
    if (lookups < slot_count / 2 || (test_name == "random" && nonzero_lookups == 0)) begin
      fail("too few lookups");
    end

    $display("sharing wiring checks %0d, looks %0d", share_wiring_checks, looks_seen);
    if (share_wiring_checks == 0 || looks_seen == 0) fail("no sharing wiring check or no look");
    report_result();
    $finish;
  end

endmodule
