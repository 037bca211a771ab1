// Multicast address manager testbench
//
// A pool model predicts every allocation, violation, fence release and release record.
// The testbench keeps the queued copies of every allocated cell per output, row and class,
// and departs them in order. A directed part runs the cases where requests meet, then
// random traffic runs in epochs of different load, with a reset in mid-traffic, and at the
// end we drain everything and refill each row's whole pool.
//
// Reinits of crosspoints, rows and columns come now and then at phase 7. The model clears
// their bits after the slot's departures and counts, per row, the addresses they emptied;
// their records may come on any lane whose output has no departure record due, in any
// later slot, and at every phase 7 a row with records due must send one on its immediate
// bit when neither an immediate release from the header receiver nor a fenced fan-out
// needs it. The rows with records due are checked at phase 7. Every slot one row's
// occupancy is looked up and checked against the live addresses plus the reinit records
// not yet seen, counting those seen in that slot.
//
// The multicast backlog of a row and output is the number of its addresses whose bit for
// that output is set in the pool model. Every count of the DUT is compared with it at phase
// 4 of every slot. With +mark each output gets a new multicast backlog threshold at every
// phase 0 (off, 1, the decided row's backlog, one above it, or random), and mc_backlog_o
// is checked at phase 7 against the backlog of the decided row at phase 4.
//
// One epoch puts waiting clocks with no phase after phase 7 now and then, as slot strobes
// out of phase make them, and +stretch does so in every random epoch.

module tb_mcam;

  import rdg_pkg::*;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned NI = NUM_INPUTS;
  localparam int unsigned NO = NUM_OUTPUTS;
  localparam int unsigned AreaMax = MC_AREA_MAX;
  localparam int unsigned LastPhase = SLOT_CYCLES - 1;
  localparam int unsigned ReleasePhase = 4;
  localparam int unsigned Waiting = SLOT_CYCLES;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned MaxReports = 30;
  localparam int unsigned CountW = rdg_mcam_pkg::MC_COUNT_W;

  // DUT
  logic                                      clk = 1'b0;
  logic                                      rst_n;
  logic       [SLOT_CYCLES-1:0]              phase;
  logic                                      aligned;
  arrival_t   [         NI-1:0]              arrival;
  logic       [         NO-1:0][     NI-1:0] fence;
  logic       [         NI-1:0][COUNT_W-1:0] mc_area;
  dequeue_t   [         NO-1:0]              dequeue;
  mc_alloc_t  [         NI-1:0]              mc_alloc;
  violation_t [         NI-1:0]              violation;
  logic       [         NI-1:0]              fence_release;
  logic       [         NI-1:0]              fence_drop;
  mc_record_t [         NO-1:0]              mc_release;
  logic       [         NO-1:0][     NI-1:0] reinit;
  occ_query_t                                occ_query;
  logic       [    COUNT_W-1:0]              mc_occupancy;
  logic       [         NI-1:0]              immediate;
  pick_t      [         NO-1:0]              pick;
  mc_head_t   [         NO-1:0][     NI-1:0] mc_head;
  decision_t  [         NO-1:0]              decision;
  logic       [         NI-1:0]              reinit_release;
  logic       [         NI-1:0]              records_pending;
  mark_cfg_t  [         NO-1:0]              mark_cfg;
  logic       [         NO-1:0]              mc_backlog;

  always #5 clk = ~clk;

  rdg_mcam u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (aligned),
      .arrival_i      (arrival),
      .fence_i        (fence),
      .mc_area_i      (mc_area),
      .pick_i         (pick),
      .mc_head_i      (mc_head),
      .decision_i     (decision),
      .dequeue_i      (dequeue),
      .reinit_i       (reinit),
      .occ_query_i    (occ_query),
      .immediate_i    (immediate),
      .mc_alloc_o     (mc_alloc),
      .violation_o    (violation),
      .fence_release_o(fence_release),
      .reinit_release_o(reinit_release),
      .records_pending_o(records_pending),
      .fence_drop_o   (fence_drop),
      .mc_release_o   (mc_release),
      .mc_occupancy_o (mc_occupancy),
      .mark_cfg_i     (mark_cfg),
      .mc_backlog_o   (mc_backlog)
  );

  // Slot timing as the slot timer gives it: slot_phase is Waiting in a waiting clock, and
  // a strobe requested at phase 0 aligns the unit from the next phase 0
  int unsigned                  cycle;
  int unsigned                  slot_phase;
  bit                           slot_aligned;
  bit                           strobe_request;
  bit                           align_pending;
  bit                           in_reset;
  int unsigned                  wait_permille;
  int unsigned                  stretch_permille;
  int unsigned                  wait_left;

  // Pool model: fan-out bits per row and address, and the queued copies
  logic        [NO-1:0]         pool                    [NI] [AreaMax];
  int unsigned                  copies                  [NO] [     NI] [NUM_CLASSES][$];
  int unsigned                  area                    [NI];

  // Reinit and deferred records still to come, per row, the deferred ones of this slot,
  // the reinit clears due at phase 3 and the bits before them
  int unsigned                  reinit_pending          [NI];
  int unsigned                  deferred                [NI];
  logic        [NO-1:0]         reinit_cleared          [NI];
  logic        [NO-1:0]         bits_before             [NI] [AreaMax];

  // Departures: planned at phase 1, decided at phase 4, their bits cleared after phase 7
  bit                           plan_valid              [NO];
  int unsigned                  plan_row                [NO];
  int unsigned                  plan_cls                [NO];
  pick_t                        picked                  [NO];
  logic        [NI-1:0]         fence_at_pick           [NO];
  bit                           dep_valid               [NO];
  int unsigned                  dep_row                 [NO];
  int unsigned                  dep_addr                [NO];
  bit                           dep_slot_open;
  bit                           expected_lane           [NO];
  int unsigned                  expected_lane_row       [NO];
  int                           directed_depart         [NO];

  // Occupancy lookup of this slot
  bit                           lookup_valid;
  int unsigned                  lookup_row;
  int unsigned                  lookup_answer;
  int unsigned                  lookup_expect;

  // Expectations
  bit                           expect_violation        [NI];
  bit                           expect_fence_drop       [NI];
  bit                           next_violation          [NI];
  bit                           next_fence_drop         [NI];
  int unsigned                  released_last_slot      [NI] [      $];
  int unsigned                  released_now            [NI] [      $];
  bit                           step_alloc              [NI];
  int unsigned                  step_addr               [NI];
  logic        [NO-1:0]         step_bits               [NI];

  // What the DUT gave in the last slot, for the directed checks
  bit                           seen_alloc              [NI];
  int unsigned                  seen_alloc_addr         [NI];
  bit                           seen_violation          [NI];
  bit                           seen_fence_release      [NI];
  bit                           seen_release            [NO];
  int unsigned                  seen_release_row        [NO];

  // Traffic settings
  int unsigned                  arrival_permille;
  int unsigned                  multicast_percent;
  int unsigned                  departure_percent;
  int unsigned                  fence_permille;
  int unsigned                  reinit_permille;
  int unsigned                  area_change_percent;
  int unsigned                  fanout_style;
  bit                           lockstep;
  bit                           junk;
  bit                           directed;
  bit                           first_slot_check;
  arrival_t                     directed_arrival        [NI];
  logic        [NO-1:0][NI-1:0] directed_reinit;

  // Counts
  int unsigned                  count_alloc;
  int unsigned                  count_violation;
  int unsigned                  count_violation_no_area;
  int unsigned                  count_fence_release;
  int unsigned                  count_partial_fence;
  int unsigned                  count_release;
  int unsigned                  count_shared_release;
  int unsigned                  count_shared_upper_lane;
  int unsigned                  count_same_slot;
  int unsigned                  count_reuse;
  int unsigned                  count_first_slot;
  int unsigned                  count_refill;
  int unsigned                  count_resets;
  int unsigned                  count_waits;
  int unsigned                  count_long_waits;
  int unsigned                  count_waiting_clocks;
  int unsigned                  count_reinit;
  int unsigned                  count_reinit_release;
  int unsigned                  count_reinit_record;
  int unsigned                  count_reinit_multi;
  int unsigned                  count_reinit_spread;
  int unsigned                  count_reinit_departure;
  int unsigned                  count_reinit_arrival;
  int unsigned                  count_lookup;
  int unsigned                  count_lookup_pending;
  int unsigned                  count_immediate_record;
  int unsigned                  count_deferred_reinit;
  int unsigned                  count_deferred_lookup;
  int unsigned                  count_immediate_blocked;
  int unsigned                  immediate_permille;

  // Congestion marking: thresholds of this slot, the backlog flags due at phase 7
  bit                           mark_test;
  bit                           planned_early           [NO];
  int unsigned                  threshold_kind          [NO];
  bit                           backlog_expect          [NO];
  int unsigned                  count_backlog_checked;
  int unsigned                  count_backlog_set;
  int unsigned                  count_threshold_off;
  int unsigned                  count_threshold_one;
  int unsigned                  count_threshold_exact;
  int unsigned                  count_threshold_above;
  int unsigned                  count_threshold_random;
  int unsigned                  count_flush_clear;
  int unsigned                  count_backlog_max;

  function automatic void fail(input string text);
    rdg_unit_check_pkg::fail($sformatf("cycle %0d phase %0d: %s", cycle, slot_phase, text));
  endfunction

  // Model functions
  function automatic int lowest_free(input int unsigned row);
    for (int unsigned addr = 0; addr < area[row] && addr < AreaMax; addr++) begin
      if (pool[row][addr] == '0) return addr;
    end
    return -1;
  endfunction

  function automatic bit row_empty(input int unsigned row);
    for (int unsigned addr = 0; addr < AreaMax; addr++) begin
      if (pool[row][addr] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned queued_total();
    int unsigned total = 0;
    for (int unsigned o = 0; o < NO; o++) begin
      for (int unsigned row = 0; row < NI; row++) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          total += copies[o][row][cls].size();
        end
      end
    end
    return total;
  endfunction

  function automatic logic [NO-1:0] fence_column(input int unsigned row);
    logic [NO-1:0] column;
    for (int unsigned o = 0; o < NO; o++) column[o] = fence[o][row];
    return column;
  endfunction

  function automatic int unsigned random_area();
    int unsigned pick = $urandom_range(99);
    if (pick < 10) return 0;
    if (pick < 20) return 1;
    if (pick < 35) return $urandom_range(3, 2);
    if (pick < 55) return AreaMax;
    return $urandom_range(AreaMax, 1);
  endfunction

  function automatic logic [NO-1:0] random_fanout();
    logic [NO-1:0] bits;
    case (fanout_style)
      1: bits = '1;
      2: bits = NO'(1) << $urandom_range(NO - 1);
      3: bits = (NO'(1) << $urandom_range(NO - 1)) | (NO'(1) << $urandom_range(NO - 1));
      default: bits = NO'($urandom());
    endcase
    if (bits == '0) bits = NO'(1) << $urandom_range(NO - 1);
    return bits;
  endfunction

  function automatic arrival_t multicast_arrival(input logic [NO-1:0] bits);
    arrival_t result;
    result.valid = 1'b1;
    result.cell_type = CELL_MULTICAST;
    result.fanout = bits;
    result.cls = CLASS_W'($urandom_range(NUM_CLASSES - 1));
    result.subport = '0;
    return result;
  endfunction

  function automatic arrival_t unicast_arrival();
    arrival_t result;
    result.valid = 1'b1;
    result.cell_type = CELL_UNICAST;
    result.fanout = NO'(1) << $urandom_range(NO - 1);
    result.cls = CLASS_W'($urandom());
    result.subport = SUBPORT_W'($urandom());
    return result;
  endfunction

  function automatic arrival_t junk_arrival();
    arrival_t result;
    result = arrival_t'({$urandom(), $urandom()});
    return result;
  endfunction

  function automatic dequeue_t junk_dequeue();
    dequeue_t result;
    result = dequeue_t'({$urandom(), $urandom()});
    return result;
  endfunction

  // Plans this slot's departure of output o at phase 1: lowest row and class first in
  // lockstep, so that the copies of a cell leave together, else from a random queue. A
  // fenced crosspoint is never decided, as the arbiter masks it.
  function automatic void plan_departure(input int unsigned o);
    int unsigned start;
    int unsigned queues;
    plan_valid[o] = 1'b0;
    queues = NI * NUM_CLASSES;
    start  = lockstep ? 0 : $urandom_range(queues - 1);
    for (int unsigned step = 0; step < queues; step++) begin
      int unsigned index = (start + step) % queues;
      int unsigned row = index / NUM_CLASSES;
      int unsigned cls = index % NUM_CLASSES;
      if (copies[o][row][cls].size() > 0 && !fence[o][row]) begin
        plan_valid[o] = 1'b1;
        plan_row[o] = row;
        plan_cls[o] = cls;
        return;
      end
    end
  endfunction

  function automatic void plan_directed(input int unsigned o, input int unsigned row);
    plan_valid[o] = 1'b0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      if (copies[o][row][cls].size() > 0) begin
        plan_valid[o] = 1'b1;
        plan_row[o] = row;
        plan_cls[o] = cls;
        return;
      end
    end
    fail($sformatf("directed case has no copy for output %0d row %0d", o, row));
  endfunction

  function automatic int unsigned directed_head(input int unsigned o, input int unsigned row);
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      if (copies[o][row][cls].size() > 0) return copies[o][row][cls][0];
    end
    return AreaMax;
  endfunction

  task automatic reset_model();
    for (int unsigned row = 0; row < NI; row++) begin
      for (int unsigned addr = 0; addr < AreaMax; addr++) pool[row][addr] = '0;
      for (int unsigned o = 0; o < NO; o++) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) copies[o][row][cls].delete();
      end
      expect_violation[row] = 1'b0;
      expect_fence_drop[row] = 1'b0;
      next_violation[row] = 1'b0;
      next_fence_drop[row] = 1'b0;
      released_last_slot[row].delete();
      released_now[row].delete();
      reinit_pending[row] = 0;
      deferred[row] = 0;
      reinit_cleared[row] = '0;
    end
    for (int unsigned o = 0; o < NO; o++) begin
      plan_valid[o] = 1'b0;
      dep_valid[o] = 1'b0;
      picked[o] = '0;
    end
    dep_slot_open = 1'b0;
    lookup_valid = 1'b0;
    for (int unsigned o = 0; o < NO; o++) begin
      backlog_expect[o] = 1'b0;
      planned_early[o] = 1'b0;
    end
  endtask

  function automatic int unsigned live_count(input int unsigned row);
    int unsigned count = 0;
    for (int unsigned addr = 0; addr < AreaMax; addr++) begin
      if (pool[row][addr] != '0) count++;
    end
    return count;
  endfunction

  function automatic int unsigned backlog(input int unsigned row, input int unsigned o);
    int unsigned count = 0;
    for (int unsigned addr = 0; addr < AreaMax; addr++) begin
      if (pool[row][addr][o]) count++;
    end
    return count;
  endfunction

  function automatic logic [NO-1:0] reinit_column(input int unsigned row);
    logic [NO-1:0] column;
    for (int unsigned o = 0; o < NO; o++) column[o] = reinit[o][row];
    return column;
  endfunction

  // Inputs of one clock
  task automatic drive_inputs();
    bit arrival_clock;
    arrival_clock = rst_n && slot_aligned && slot_phase == LastPhase;

    for (int unsigned row = 0; row < NI; row++) begin
      arrival[row] = junk ? junk_arrival() : '0;
      if (arrival_clock) begin
        arrival[row] = '0;
        if (directed) begin
          arrival[row] = directed_arrival[row];
          directed_arrival[row] = '0;
        end else if (first_slot_check || $urandom_range(999) < arrival_permille) begin
          if (first_slot_check || $urandom_range(99) < multicast_percent) begin
            arrival[row] = multicast_arrival(random_fanout());
          end else begin
            arrival[row] = unicast_arrival();
          end
        end
      end
    end

    // Marking settings change at phase 0 only. For the thresholds that depend on the
    // decided row's backlog, the random departures of a mark test are planned here.
    for (int unsigned o = 0; o < NO; o++) begin
      if (rst_n && slot_aligned && slot_phase == 0 && mark_test) begin
        int unsigned count;
        plan_valid[o] = 1'b0;
        planned_early[o] = 1'b0;
        if (!directed && $urandom_range(99) < departure_percent) begin
          plan_departure(o);
          planned_early[o] = 1'b1;
        end
        count = plan_valid[o] ? backlog(plan_row[o], o) : $urandom_range(AreaMax);
        mark_cfg[o] = mark_cfg_t'({$urandom(), $urandom()});
        threshold_kind[o] = $urandom_range(5);
        case (threshold_kind[o])
          0: mark_cfg[o].mc_backlog = '0;
          1: mark_cfg[o].mc_backlog = 8'd1;
          2: mark_cfg[o].mc_backlog = 8'(count);
          3: mark_cfg[o].mc_backlog = 8'(count + 1);
          4: mark_cfg[o].mc_backlog = 8'($urandom_range(AreaMax + 1));
          default: mark_cfg[o].mc_backlog = 8'($urandom_range(255));
        endcase
      end
    end

    // Pick at phase 1: the plan of each output, or a pick that is not multicast. An early
    // plan whose crosspoint was fenced since phase 0 is made again.
    for (int unsigned o = 0; o < NO; o++) begin
      pick[o] = junk ? pick_t'($urandom()) : '0;
      pick[o].valid = 1'b0;
      if (rst_n && slot_aligned && slot_phase == 1) begin
        if (directed) begin
          plan_valid[o] = 1'b0;
          if (directed_depart[o] >= 0) plan_directed(o, directed_depart[o]);
          directed_depart[o] = -1;
        end else if (mark_test) begin
          if (!planned_early[o]) begin
            plan_valid[o] = 1'b0;
          end else if (plan_valid[o] && fence[o][plan_row[o]]) begin
            plan_departure(o);
          end
        end else begin
          plan_valid[o] = 1'b0;
          if ($urandom_range(99) < departure_percent) begin
            plan_departure(o);
          end
        end
        planned_early[o] = 1'b0;
        pick[o] = '0;
        if (plan_valid[o]) begin
          pick[o].valid = 1'b1;
          pick[o].cell_type = CELL_MULTICAST;
          pick[o].cls = CLASS_W'(plan_cls[o]);
        end else if ($urandom_range(1)) begin
          pick[o].valid = 1'b1;
          pick[o].cell_type = CELL_UNICAST;
          pick[o].cls = CLASS_W'($urandom());
        end
        picked[o] = pick[o];
        for (int unsigned row = 0; row < NI; row++) fence_at_pick[o][row] = fence[o][row];
      end
    end

    // Heads of the picked classes from phase 2, as the queue banks register them at the end
    // of phase 1; a head that is not valid carries any address
    if (rst_n && slot_aligned && slot_phase == 2) begin
      for (int unsigned o = 0; o < NO; o++) begin
        for (int unsigned row = 0; row < NI; row++) begin
          int unsigned cls = picked[o].cls;
          mc_head[o][row].valid = picked[o].valid && picked[o].cell_type == CELL_MULTICAST
                               && copies[o][row][cls].size() > 0 && !fence_at_pick[o][row];
          mc_head[o][row].addr = mc_head[o][row].valid ? ADDR_W'(copies[o][row][cls][0])
                                                       : ADDR_W'($urandom());
        end
      end
    end

    // Decisions at phase 4, dequeues of them at phase 7
    for (int unsigned o = 0; o < NO; o++) begin
      decision[o] = junk ? decision_t'($urandom()) : '0;
      decision[o].valid = 1'b0;
      dequeue[o] = junk ? junk_dequeue() : '0;
      dequeue[o].valid = 1'b0;
      if (rst_n && slot_aligned && slot_phase == ReleasePhase) begin
        decision[o] = '0;
        if (plan_valid[o]) begin
          decision[o].valid = 1'b1;
          decision[o].cell_type = CELL_MULTICAST;
          decision[o].row = INPUT_W'(plan_row[o]);
          decision[o].cls = CLASS_W'(plan_cls[o]);
          decision[o].discard = $urandom_range(7) == 0;
        end else if (picked[o].valid) begin
          decision[o].valid = 1'b1;
          decision[o].cell_type = CELL_UNICAST;
          decision[o].row = INPUT_W'($urandom_range(NI - 1));
        end
      end
      if (arrival_clock && dep_valid[o] && dep_slot_open) begin
        dequeue[o] = '0;
        dequeue[o].valid = 1'b1;
        dequeue[o].cell_type = CELL_MULTICAST;
        dequeue[o].row = INPUT_W'(dep_row[o]);
        dequeue[o].addr = ADDR_W'(dep_addr[o]);
      end
    end

    // Reinit of a crosspoint, a row or a column, only at phase 7
    reinit = '0;
    if (arrival_clock && !directed && $urandom_range(999) < reinit_permille) begin
      int unsigned o = $urandom_range(NO - 1);
      int unsigned row = $urandom_range(NI - 1);
      case ($urandom_range(
          2
      ))
        0: reinit[o][row] = 1'b1;
        1: for (int unsigned column = 0; column < NO; column++) reinit[column][row] = 1'b1;
        default: reinit[o] = '1;
      endcase
    end
    if (arrival_clock && directed) begin
      reinit = directed_reinit;
      directed_reinit = '0;
    end

    // Immediate releases of the header receiver, valid at phase 7 only
    immediate = '0;
    if (arrival_clock && !directed) begin
      for (int unsigned row = 0; row < NI; row++) begin
        immediate[row] = $urandom_range(999) < immediate_permille;
      end
    end

    // Occupancy query at phase 0
    occ_query = junk ? occ_query_t'($urandom()) : '0;
    occ_query.valid = 1'b0;
    if (rst_n && slot_aligned && slot_phase == 0 && $urandom_range(9) != 0) begin
      occ_query.valid = 1'b1;
      occ_query.row = INPUT_W'($urandom_range(NI - 1));
      occ_query.output_index = OUTPUT_W'($urandom());
    end

    // Fences may change in any clock
    if (!directed && fence_permille > 0 && $urandom_range(999) < fence_permille) begin
      int unsigned o = $urandom_range(NO - 1);
      int unsigned row = $urandom_range(NI - 1);
      fence[o][row] = !fence[o][row];
    end

    // Areas change only while the row holds no address, at phase 0
    if (rst_n && slot_phase == 0 && $urandom_range(99) < area_change_percent) begin
      int unsigned row = $urandom_range(NI - 1);
      if (row_empty(row)) area[row] = random_area();
    end
    for (int unsigned row = 0; row < NI; row++) mc_area[row] = COUNT_W'(area[row]);
  endtask

  // Clears the bits of the planned departures once they are decided
  function automatic void clear_departures();
    for (int unsigned o = 0; o < NO; o++) begin
      if (dep_valid[o]) begin
        if (!pool[dep_row[o]][dep_addr[o]][o]) begin
          fail($sformatf("testbench departs a copy that is not held: output %0d row %0d addr %0d",
                         o, dep_row[o], dep_addr[o]));
        end
        pool[dep_row[o]][dep_addr[o]][o] = 1'b0;
      end
      dep_valid[o] = 1'b0;
    end
    dep_slot_open = 1'b0;
  endfunction

  // Every backlog count of the DUT against the pool model, at the sample point of the
  // slot's decision
  function automatic void check_backlog_counts();
    for (int unsigned row = 0; row < NI; row++) begin
      for (int unsigned o = 0; o < NO; o++) begin
        if (u_dut.copy_count[row][o] !== CountW'(backlog(row, o))) begin
          fail($sformatf("row %0d output %0d backlog count %0d, expected %0d", row, o,
                         u_dut.copy_count[row][o], backlog(row, o)));
        end
      end
    end
  endfunction

  // The multicast backlog flag of each output's decision of this slot, due at phase 7
  function automatic void expect_backlog();
    for (int unsigned o = 0; o < NO; o++) begin
      int unsigned count;
      int unsigned threshold;
      backlog_expect[o] = 1'b0;
      if (!plan_valid[o]) continue;
      count = backlog(plan_row[o], o);
      threshold = mark_cfg[o].mc_backlog;
      backlog_expect[o] = threshold != 0 && count >= threshold;
      if (count > count_backlog_max) count_backlog_max = count;
      if (!mark_test) continue;
      if (threshold == 0) count_threshold_off++;
      else if (threshold == 1) count_threshold_one++;
      else if (threshold == count) count_threshold_exact++;
      else if (threshold == count + 1) count_threshold_above++;
      else count_threshold_random++;
      if (decision[o].discard && count > 0) count_flush_clear++;
    end
  endfunction

  // Checks of one clock and the model's step at the edge that ends it
  task automatic check_and_step();
    bit arrival_clock;
    arrival_clock = rst_n && slot_aligned && slot_phase == LastPhase;

    // Multicast backlog flags, valid during phase 7 only
    for (int unsigned o = 0; o < NO; o++) begin
      if (arrival_clock) begin
        if (mc_backlog[o] !== backlog_expect[o]) begin
          fail($sformatf("output %0d multicast backlog %b, expected %b (threshold %0d)", o,
                         mc_backlog[o], backlog_expect[o], mark_cfg[o].mc_backlog));
        end
        count_backlog_checked++;
        if (backlog_expect[o]) count_backlog_set++;
      end else if (mc_backlog[o] !== 1'b0 && !(arrival_clock && backlog_expect[o])) begin
        fail($sformatf("output %0d multicast backlog %b outside its phase 7", o, mc_backlog[o]));
      end
      if (arrival_clock) backlog_expect[o] = 1'b0;
    end

    // Registered events of the clock after phase 7
    for (int unsigned row = 0; row < NI; row++) begin
      if (violation[row].valid !== expect_violation[row]) begin
        fail($sformatf(
             "row %0d violation %b, expected %b", row, violation[row].valid, expect_violation[row]
             ));
      end else if (expect_violation[row]) begin
        if (violation[row].row !== INPUT_W'(row) || violation[row].output_index !== '0 ||
            violation[row].area !== AREA_W'(MC_AREA_INDEX)) begin
          fail($sformatf("row %0d violation record %p", row, violation[row]));
        end
      end
      if (fence_drop[row] !== expect_fence_drop[row]) begin
        fail($sformatf(
             "row %0d fence drop %b, expected %b", row, fence_drop[row], expect_fence_drop[row]));
      end
      if (violation[row].valid === 1'b1) seen_violation[row] = 1'b1;
    end

    // Occupancy lookup: the row's live addresses and records due as they stand at phase 1
    if (rst_n && slot_phase == 0) begin
      lookup_valid = slot_aligned && occ_query.valid;
      lookup_row   = occ_query.row;
    end
    if (rst_n && slot_phase == 1) begin
      lookup_expect = live_count(lookup_row) + reinit_pending[lookup_row];
    end

    // Reinit clears at phase 3: an address left with no bit is released by the reinit. The
    // bits before them still count for this slot's releases at phase 4.
    if (rst_n && slot_phase == 3) begin
      for (int unsigned row = 0; row < NI; row++) begin
        int unsigned released;
        for (int unsigned addr = 0; addr < AreaMax; addr++) bits_before[row][addr] = pool[row][addr];
        if (reinit_cleared[row] == '0) continue;
        released = 0;
        for (int unsigned addr = 0; addr < AreaMax; addr++) begin
          if (pool[row][addr] != '0 && (pool[row][addr] & ~reinit_cleared[row]) == '0) begin
            released++;
          end
          pool[row][addr] &= ~reinit_cleared[row];
        end
        reinit_pending[row] += released;
        count_reinit_release += released;
        if (released >= 2) count_reinit_multi++;
        reinit_cleared[row] = '0;
      end
    end

    // Releases during phase 4. An address that this slot's departures empty is released on
    // the lane of the lowest of them when all of its bits before the reinit clears leave
    // now and the grant walker does not look up its row; otherwise it is deferred.
    for (int unsigned o = 0; o < NO; o++) expected_lane[o] = 1'b0;
    if (rst_n && slot_aligned && slot_phase == ReleasePhase) begin
      if (dep_slot_open) clear_departures();
      check_backlog_counts();
      expect_backlog();
      for (int unsigned o = 0; o < NO; o++) begin
        dep_valid[o] = plan_valid[o];
        if (plan_valid[o]) begin
          dep_row[o] = plan_row[o];
          dep_addr[o] = copies[o][plan_row[o]][plan_cls[o]].pop_front();
        end
        plan_valid[o] = 1'b0;
      end
      dep_slot_open = 1'b1;
      for (int unsigned o = 0; o < NO; o++) begin
        logic [NO-1:0] leaving;
        int unsigned   row;
        int unsigned   addr;
        if (!dep_valid[o]) continue;
        row = dep_row[o];
        addr = dep_addr[o];
        leaving = '0;
        for (int unsigned other = 0; other < NO; other++) begin
          leaving[other] = dep_valid[other] && dep_row[other] == row && dep_addr[other] == addr;
        end
        if ((leaving & ((NO'(1) << o) - 1)) != '0) continue;
        if ((pool[row][addr] & ~leaving) != '0) continue;
        released_now[row].push_back(addr);
        if ((bits_before[row][addr] & ~leaving) != '0) begin
          deferred[row]++;
          count_deferred_reinit++;
        end else if (lookup_valid && lookup_row == row) begin
          deferred[row]++;
          count_deferred_lookup++;
        end else begin
          expected_lane[o] = 1'b1;
          expected_lane_row[o] = row;
          count_release++;
          if (!$onehot(leaving)) begin
            count_shared_release++;
            if (o > 0) count_shared_upper_lane++;
          end
        end
      end
    end

    for (int unsigned o = 0; o < NO; o++) begin
      bit lane_of_departure;
      lane_of_departure = picked[o].valid && picked[o].cell_type == CELL_MULTICAST;
      if (rst_n && slot_phase == ReleasePhase && lane_of_departure) begin
        if (mc_release[o].valid !== expected_lane[o]) begin
          fail($sformatf("lane %0d release %b, expected %b", o, mc_release[o].valid,
                         expected_lane[o]));
        end else if (expected_lane[o] && mc_release[o].row !== INPUT_W'(expected_lane_row[o]))
        begin
          fail($sformatf("lane %0d release of row %0d, expected row %0d", o, mc_release[o].row,
                         expected_lane_row[o]));
        end
      end else if (mc_release[o].valid === 1'b1) begin
        // A record on a lane that carries no departure releases an address of a reinit or
        // a deferred one
        if (slot_phase != ReleasePhase) begin
          fail($sformatf("lane %0d record outside phase 4", o));
        end
        if (mc_release[o].row >= NI || reinit_pending[mc_release[o].row] == 0) begin
          fail($sformatf("lane %0d record of row %0d, no release due", o, mc_release[o].row));
        end else begin
          reinit_pending[mc_release[o].row]--;
          count_reinit_record++;
          if (reinit_pending[mc_release[o].row] > 0) count_reinit_spread++;
          if (lookup_valid && mc_release[o].row == lookup_row) lookup_expect--;
        end
      end
      if (mc_release[o].valid === 1'b1) begin
        seen_release[o] = 1'b1;
        seen_release_row[o] = mc_release[o].row;
      end
    end

    // Occupancy answer of phase 3, checked once this slot's records are in
    if (rst_n && slot_aligned && slot_phase == 3) begin
      lookup_answer = mc_occupancy;
    end else if (mc_occupancy !== '0) begin
      fail($sformatf("occupancy %0d outside phase 3", mc_occupancy));
    end
    if (rst_n && slot_phase == ReleasePhase) begin
      if (lookup_valid && lookup_answer != lookup_expect) begin
        fail($sformatf("row %0d occupancy %0d, expected %0d (%0d records due)", lookup_row,
                       lookup_answer, lookup_expect, reinit_pending[lookup_row]));
      end
      if (lookup_valid) count_lookup++;
      if (lookup_valid && reinit_pending[lookup_row] > 0) count_lookup_pending++;
    end

    // Allocations, violations and fence releases of phase 7
    for (int unsigned row = 0; row < NI; row++) begin
      bit            expect_alloc;
      bit            expect_release;
      int            addr;
      logic [NO-1:0] bits;

      expect_alloc = 1'b0;
      expect_release = 1'b0;
      addr = -1;
      bits = '0;
      next_violation[row] = 1'b0;
      next_fence_drop[row] = 1'b0;
      if (arrival_clock && arrival[row].valid && arrival[row].cell_type == CELL_MULTICAST) begin
        bits = arrival[row].fanout & ~fence_column(row) & ~reinit_column(row);
        if (reinit_column(row) != '0) count_reinit_arrival++;
        if (bits == '0) begin
          expect_release = 1'b1;
          next_fence_drop[row] = 1'b1;
          count_fence_release++;
        end else begin
          addr = lowest_free(row);
          if (addr >= 0) begin
            expect_alloc = 1'b1;
            if (bits != arrival[row].fanout) count_partial_fence++;
          end else begin
            next_violation[row] = 1'b1;
            count_violation++;
            if (area[row] == 0) count_violation_no_area++;
          end
        end
      end

      if (mc_alloc[row].valid !== expect_alloc) begin
        fail($sformatf("row %0d allocation %b, expected %b", row, mc_alloc[row].valid, expect_alloc
             ));
      end else if (expect_alloc) begin
        if (mc_alloc[row].addr !== ADDR_W'(addr)) begin
          fail($sformatf("row %0d allocated %0d, expected %0d", row, mc_alloc[row].addr, addr));
        end
        if (mc_alloc[row].addr < AreaMax && pool[row][mc_alloc[row].addr] != '0) begin
          fail($sformatf("row %0d allocated live address %0d", row, mc_alloc[row].addr));
        end
      end
      if (fence_release[row] !== expect_release) begin
        fail($sformatf(
             "row %0d fence release %b, expected %b", row, fence_release[row], expect_release));
      end

      // Records due: on the immediate bit at phase 7, the deferred ones of this slot after it
      if (arrival_clock) begin
        bit expect_pending;
        bit expect_record;
        expect_pending = reinit_pending[row] > 0 || deferred[row] > 0;
        expect_record = reinit_pending[row] > 0 && !immediate[row] && !expect_release;
        if (records_pending[row] !== expect_pending) begin
          fail($sformatf("row %0d records pending %b, expected %b (%0d due, %0d deferred)", row,
                         records_pending[row], expect_pending, reinit_pending[row],
                         deferred[row]));
        end
        if (reinit_release[row] !== expect_record) begin
          fail($sformatf("row %0d reinit record on the immediate bit %b, expected %b", row,
                         reinit_release[row], expect_record));
        end
        if (reinit_pending[row] > 0 && !expect_record) count_immediate_blocked++;
      end else if (reinit_release[row] === 1'b1 && !arrival_clock) begin
        fail($sformatf("row %0d reinit record on the immediate bit outside phase 7", row));
      end
      if (arrival_clock && reinit_release[row] === 1'b1) begin
        if (reinit_pending[row] == 0) begin
          fail($sformatf("row %0d reinit record on the immediate bit, none due", row));
        end else begin
          reinit_pending[row]--;
          count_immediate_record++;
        end
      end
      if (arrival_clock) begin
        reinit_pending[row] += deferred[row];
        deferred[row] = 0;
      end

      if (arrival_clock) begin
        seen_alloc[row] = mc_alloc[row].valid === 1'b1;
        seen_alloc_addr[row] = mc_alloc[row].addr;
        seen_fence_release[row] = fence_release[row] === 1'b1;
        seen_violation[row] = 1'b0;
      end

      // Allocation takes effect at the edge, after this slot's lookups
      step_alloc[row] = expect_alloc;
      if (expect_alloc) begin
        count_alloc++;
        if (first_slot_check) count_first_slot++;
        for (int k = 0; k < released_last_slot[row].size(); k++) begin
          if (released_last_slot[row][k] == addr) count_reuse++;
        end
        pool[row][addr] = bits;
        step_addr[row]  = addr;
        step_bits[row]  = bits;
      end
    end

    if (arrival_clock) begin
      for (int unsigned row = 0; row < NI; row++) begin
        released_last_slot[row] = released_now[row];
        released_now[row].delete();
        if (arrival[row].valid && arrival[row].cell_type == CELL_MULTICAST &&
            arrival[row].fanout != '0) begin
          for (int unsigned o = 0; o < NO; o++) begin
            if (dep_valid[o] && dep_row[o] == row) count_same_slot++;
          end
        end
      end

      // The departures' bits clear after the allocations, which did not see them free
      if (dep_slot_open) clear_departures();

      // The reinit: its crosspoints lose their queued copies now and their bits at phase 3
      for (int unsigned row = 0; row < NI; row++) begin
        logic [NO-1:0] cleared;
        cleared = reinit_column(row);
        if (cleared == '0) continue;
        count_reinit++;
        reinit_cleared[row] |= cleared;
        for (int unsigned o = 0; o < NO; o++) begin
          if (!cleared[o]) continue;
          for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) copies[o][row][cls].delete();
          if (dep_row[o] == row && dequeue[o].valid) count_reinit_departure++;
        end
      end

      // Copies of this slot's cells join their queues after the slot's departures
      for (int unsigned row = 0; row < NI; row++) begin
        if (step_alloc[row]) begin
          for (int unsigned o = 0; o < NO; o++) begin
            if (step_bits[row][o]) copies[o][row][arrival[row].cls].push_back(step_addr[row]);
          end
        end
      end
      first_slot_check = 1'b0;
    end

    for (int unsigned row = 0; row < NI; row++) begin
      expect_violation[row]  = next_violation[row];
      expect_fence_drop[row] = next_fence_drop[row];
    end
  endtask

  // One clock: the phase advances at the falling edge, inputs follow, checks settle
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
    // The first clock after reset is phase 0, and waiting clocks follow phase 7 now and then
    // once a strobe has come
    if (!rst_n) begin
      slot_phase    = 0;
      slot_aligned  = 1'b0;
      align_pending = 1'b0;
      wait_left     = 0;
      in_reset      = 1'b1;
    end else begin
      if (in_reset) begin
        slot_phase = 0;
      end else if (slot_phase == LastPhase && (slot_aligned || align_pending)
                   && $urandom_range(999) < wait_permille) begin
        wait_left = $urandom_range(7, 1);
        while ($urandom_range(3) == 0) wait_left += $urandom_range(8, 1);
        count_waits++;
        if (wait_left >= SLOT_CYCLES) count_long_waits++;
        slot_phase = Waiting;
      end else if (slot_phase == Waiting) begin
        if (wait_left == 0) slot_phase = 0;
      end else begin
        slot_phase = (slot_phase + 1) % SLOT_CYCLES;
      end
      if (slot_phase == Waiting) begin
        wait_left--;
        count_waiting_clocks++;
      end
      in_reset = 1'b0;
      if (slot_phase == 0 && align_pending) begin
        slot_aligned  = 1'b1;
        align_pending = 1'b0;
      end
      if (slot_phase == 0 && strobe_request) begin
        align_pending  = 1'b1;
        strobe_request = 1'b0;
      end
    end
    phase   = (slot_phase == Waiting) ? '0 : phase_onehot(slot_phase);
    aligned = slot_aligned;
    drive_inputs();
    #1;
    check_and_step();
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  // Runs to the end of the next aligned phase 7
  task automatic next_slot();
    do tick(); while (!(slot_aligned && slot_phase == LastPhase));
  endtask

  task automatic slots(input int unsigned count);
    repeat (count) next_slot();
  endtask

  task automatic check(input string what, input bit ok);
    if (!ok) fail(what);
  endtask

  // Directed cases

  task automatic directed_cases();
    directed = 1'b1;
    directed_reinit = '0;
    for (int unsigned row = 0; row < NI; row++) area[row] = 0;
    area[0] = 1;
    area[1] = 2;
    area[2] = 0;
    area[3] = AreaMax;
    fence   = '0;
    next_slot();

    // Three outputs leave one address in the same slot: lane 1 gets the record
    directed_arrival[1] = multicast_arrival(NO'(4'b1110));
    next_slot();
    check("three-way allocation at address 0", seen_alloc[1] && seen_alloc_addr[1] == 0);
    for (int unsigned o = 1; o <= 3; o++) directed_depart[o] = 1;
    next_slot();
    next_slot();
    check("shared release on lane 1 only",
          seen_release[1] && seen_release_row[1] == 1 && !seen_release[2] && !seen_release[3]);
    seen_release = '{default: 1'b0};

    // Allocation and release in one row and slot: the address is not reused in that slot
    directed_arrival[0] = multicast_arrival(NO'(1));
    next_slot();
    check("row 0 allocation", seen_alloc[0] && seen_alloc_addr[0] == 0);
    directed_depart[0] = 0;
    directed_arrival[0] = multicast_arrival(NO'(4'b0100));
    next_slot();
    check("no reuse in the release slot", !seen_alloc[0]);
    directed_arrival[0] = multicast_arrival(NO'(4'b0100));
    tick();
    check("violation when the pool is empty", seen_violation[0]);
    next_slot();
    check("reuse in the next slot", seen_alloc[0] && seen_alloc_addr[0] == 0);
    check("release of row 0 on lane 0", seen_release[0] && seen_release_row[0] == 0);
    directed_depart[2] = 0;
    next_slot();

    // Row without a multicast area, then fully fenced
    directed_arrival[2] = multicast_arrival(NO'(4'b0011));
    next_slot();
    tick();
    check("violation without an area", seen_violation[2]);
    fence[0][2] = 1'b1;
    fence[1][2] = 1'b1;
    directed_arrival[2] = multicast_arrival(NO'(4'b0011));
    next_slot();
    check("fence release", seen_fence_release[2] && !seen_alloc[2]);
    tick();
    check("no violation for a fenced fan-out", !seen_violation[2]);

    // Partly fenced fan-out keeps its other copies
    fence[0][3] = 1'b1;
    directed_arrival[3] = multicast_arrival(NO'(4'b0011));
    next_slot();
    check("partly fenced allocation", seen_alloc[3] && seen_alloc_addr[3] == 0);
    directed_arrival[3] = multicast_arrival(NO'(4'b1000));
    next_slot();
    check("next address", seen_alloc[3] && seen_alloc_addr[3] == 1);
    seen_release = '{default: 1'b0};
    directed_depart[1] = 3;
    directed_depart[3] = 3;
    next_slot();
    next_slot();
    check("two releases of row 3", seen_release[1] && seen_release[3]);

    // Exhaustion of a two-address pool
    directed_arrival[1] = multicast_arrival(NO'(1));
    next_slot();
    directed_arrival[1] = multicast_arrival(NO'(2));
    next_slot();
    directed_arrival[1] = multicast_arrival(NO'(4));
    next_slot();
    tick();
    check("violation of a full pool", seen_violation[1]);
    directed_depart[0] = 1;
    directed_depart[1] = 1;
    next_slot();
    fence = '0;
    slots(2);

    // Reinit of (3, 0) meets a departure of (3, 1) and an arrival of row 3 in one slot
    for (int unsigned count = 0; count < 4; count++) begin
      logic [NO-1:0] bits[4] = '{NO'(1), NO'(3), NO'(2), NO'(5)};
      directed_arrival[3] = multicast_arrival(bits[count]);
      directed_arrival[3].cls = '0;
      next_slot();
      check("row 3 allocation before the reinit", seen_alloc[3] && seen_alloc_addr[3] == count);
    end
    directed_depart[1] = 3;
    check("departure of address 1", directed_head(1, 3) == 1);
    directed_arrival[3] = multicast_arrival(NO'(3));
    directed_arrival[3].cls = '0;
    directed_reinit[0][3] = 1'b1;
    seen_release = '{default: 1'b0};
    next_slot();
    check("arrival beside the reinit takes address 4", seen_alloc[3] && seen_alloc_addr[3] == 4);
    // Output 2 leaves address 3 in the next slot, after the reinit cleared its bit of output
    // 0 at phase 3, so its release is deferred
    directed_depart[2] = 3;
    ticks(4);
    check("addresses 0 and 1 wait for reinit records", reinit_pending[3] == 2);
    check("the new copy skips the reinitialized output", pool[3][4] == NO'(2));
    next_slot();
    check("address 3 deferred beside the reinit", reinit_pending[3] >= 1 && deferred[3] == 0
          && count_deferred_reinit > 0);
    slots(4);
    check("reinit records of row 3 sent", reinit_pending[3] == 0);
    directed_depart[1] = 3;
    next_slot();
    directed_depart[1] = 3;
    slots(3);
    check("directed cases leave no copies", queued_total() == 0);
    directed = 1'b0;
  endtask

  // Reset at a random point of a random clock, then an arrival on every row in the
  // first slot after it
  task automatic reset_in_traffic();
    int unsigned hold;
    ticks($urandom_range(6 * SLOT_CYCLES, 1));
    #($urandom_range(1) ? 2 : 6);
    rst_n = 1'b0;
    count_resets++;
    reset_model();
    fence = '0;
    #1;
    check("outputs clear when reset asserts",
          violation == '0 && fence_drop == '0 && mc_release == '0);
    hold = $urandom_range(5, 2);
    repeat (hold) begin
      tick();
      check("outputs clear in reset",
            mc_alloc == '0 && violation == '0 && fence_drop == '0 &&
            mc_release == '0 && fence_release == '0);
    end
    rst_n = 1'b1;
    strobe_request = 1'b1;
    first_slot_check = 1'b1;
    next_slot();
    for (int unsigned row = 0; row < NI; row++) begin
      if (area[row] > 0)
        check($sformatf("row %0d first slot allocation", row),
              seen_alloc[row] && seen_alloc_addr[row] == 0);
    end
  endtask

  // Stops arrivals, lets every copy leave, then fills each row's whole area
  task automatic drain_and_refill();
    int unsigned guard;
    arrival_permille = 0;
    departure_percent = 100;
    lockstep = 1'b0;
    fence_permille = 0;
    // The fences drop between slots without arrivals, since the model reads them at phase 7
    next_slot();
    fence = '0;
    guard = 0;
    while (queued_total() > 0 && guard < 4 * NI * AreaMax) begin
      next_slot();
      guard++;
    end
    check("copies left after the drain", queued_total() == 0);
    slots(2);
    for (int unsigned row = 0; row < NI; row++) begin
      check($sformatf("row %0d still waits for %0d reinit records", row, reinit_pending[row]),
            reinit_pending[row] == 0);
    end
    for (int unsigned row = 0; row < NI; row++) begin
      check($sformatf("row %0d holds addresses after the drain", row), row_empty(row));
    end

    directed = 1'b1;
    fence = '0;
    for (int unsigned count = 0; count <= AreaMax; count++) begin
      for (int unsigned row = 0; row < NI; row++) begin
        directed_arrival[row] = multicast_arrival(NO'(1) << ((row + count) % NO));
      end
      next_slot();
      for (int unsigned row = 0; row < NI; row++) begin
        if (count < area[row]) begin
          check($sformatf("row %0d refill %0d", row, count),
                seen_alloc[row] && seen_alloc_addr[row] == count);
          count_refill++;
        end else begin
          check($sformatf("row %0d refill beyond its area", row), !seen_alloc[row]);
        end
      end
    end
    tick();
    for (int unsigned row = 0; row < NI; row++) begin
      check($sformatf("row %0d violation after its area", row), seen_violation[row]);
    end
    directed = 1'b0;

    guard = 0;
    while (queued_total() > 0 && guard < 4 * NI * AreaMax) begin
      next_slot();
      guard++;
    end
    slots(2);
    check("copies left after the refill", queued_total() == 0);
    for (int unsigned row = 0; row < NI; row++) begin
      check($sformatf("row %0d holds addresses after the refill", row), row_empty(row));
    end
  endtask

  // The load is the copies offered to each output per slot, in percent of one
  task automatic epoch(input string name, input int unsigned count, input int unsigned load,
                       input int unsigned depart, input int unsigned style, input bit step_lock,
                       input int unsigned fence_rate);
    real mean_copies;
    fanout_style = style;
    case (style)
      1: mean_copies = NO;
      2: mean_copies = 1.0;
      3: mean_copies = 2.0 - 1.0 / NO;
      default: mean_copies = NO / 2.0;
    endcase
    arrival_permille = int'(10.0 * load * NO / (NI * mean_copies * multicast_percent / 100.0));
    if (arrival_permille > 1000) arrival_permille = 1000;
    departure_percent = depart;
    lockstep = step_lock;
    fence_permille = fence_rate;
    $display("epoch %s: %0d slots, load %0d%%, arrivals %0d per mille, departures %0d%%", name,
             count, load, arrival_permille, depart);
    slots(count);
  endtask

  initial begin
    int unsigned slot_count;
    if (!$value$plusargs("slots=%d", slot_count)) slot_count = 400;
    $display("%0d inputs, %0d outputs, multicast area up to %0d, %0d slots per epoch", NI, NO,
             AreaMax, slot_count);

    cycle = 0;
    rdg_unit_check_pkg::report_limit = MaxReports;
    slot_phase = 0;
    slot_aligned = 1'b0;
    strobe_request = 1'b0;
    align_pending = 1'b0;
    in_reset = 1'b1;
    stretch_permille = $test$plusargs("stretch") ? 300 : 0;
    wait_permille = 0;
    wait_left = 0;
    directed = 1'b0;
    first_slot_check = 1'b0;
    junk = 1'b1;
    multicast_percent = 90;
    area_change_percent = 0;
    arrival_permille = 0;
    departure_percent = 0;
    fanout_style = 0;
    lockstep = 1'b0;
    fence_permille = 0;
    reinit_permille = 0;
    immediate_permille = 0;
    immediate = '0;
    reinit = '0;
    occ_query = '0;
    mark_cfg = '0;
    mark_test = $test$plusargs("mark");
    count_backlog_max = 0;
    directed_reinit = '0;
    fence = '0;
    phase = '0;
    aligned = 1'b0;
    arrival = '0;
    dequeue = '0;
    foreach (directed_arrival[row]) directed_arrival[row] = '0;
    foreach (directed_depart[o]) directed_depart[o] = -1;
    pick = '0;
    mc_head = '0;
    decision = '0;
    for (int unsigned row = 0; row < NI; row++) area[row] = random_area();
    mc_area = '0;
    reset_model();

    rst_n = 1'b0;
    ticks(3);
    rst_n = 1'b1;

    // Traffic before alignment is ignored
    ticks(3 * SLOT_CYCLES);
    check("nothing allocated before alignment", count_alloc == 0 && count_violation == 0);
    strobe_request = 1'b1;
    next_slot();

    directed_cases();
    wait_permille = stretch_permille;

    for (int unsigned row = 0; row < NI; row++) area[row] = random_area();
    area_change_percent = 20;
    reinit_permille = 30;
    immediate_permille = 300;
    epoch("light", slot_count, 50, 100, 0, 1'b0, 5);
    epoch("overload", slot_count / 2, 300, 60, 0, 1'b0, 5);
    epoch("drain", slot_count, 30, 100, 2, 1'b0, 5);
    epoch("lockstep", slot_count, 90, 100, 1, 1'b1, 0);
    reset_in_traffic();
    epoch("after reset", slot_count / 2, 80, 100, 2, 1'b0, 20);
    epoch("pairs", slot_count, 90, 100, 3, 1'b1, 10);
    epoch("balanced", slot_count, 90, 100, 0, 1'b0, 2);
    wait_permille = 400;
    epoch("waiting clocks", slot_count / 2, 90, 100, 0, 1'b0, 2);
    wait_permille = stretch_permille;
    slots(2);
    area_change_percent = 0;
    drain_and_refill();

    $display("allocations %0d, violations %0d (%0d without an area), fence releases %0d,",
             count_alloc, count_violation, count_violation_no_area, count_fence_release);
    $display("partly fenced %0d, releases %0d, shared %0d (%0d above lane 0),",
             count_partial_fence, count_release, count_shared_release, count_shared_upper_lane);
    $display("release beside an arrival %0d, reuse in the next slot %0d, first slot %0d,",
             count_same_slot, count_reuse, count_first_slot);
    $display("refilled addresses %0d, resets %0d, waits %0d (%0d of eight clocks or more, %0d clocks)",
             count_refill, count_resets, count_waits, count_long_waits, count_waiting_clocks);
    $display(
        "rows reinitialized %0d, releasing %0d addresses (%0d records, %0d while more were due),",
        count_reinit, count_reinit_release, count_reinit_record, count_reinit_spread);
    $display("several addresses in one reinit %0d, beside a departure %0d (%0d addresses emptied",
             count_reinit_multi, count_reinit_departure, count_deferred_reinit);
    $display("by both), beside an arrival %0d; lookups %0d (%0d with reinit records due)",
             count_reinit_arrival, count_lookup, count_lookup_pending);
    $display("reinit records on the immediate bit %0d, rows with records due and the bit busy %0d",
             count_immediate_record, count_immediate_blocked);
    $display("releases deferred beside a reinit %0d, for a lookup of the row %0d",
             count_deferred_reinit, count_deferred_lookup);
    $display("multicast backlog flags checked %0d, set %0d, largest backlog %0d", count_backlog_checked,
             count_backlog_set, count_backlog_max);
    $display("thresholds off %0d, 1 %0d, the backlog %0d, one above %0d, other %0d; flushes %0d",
             count_threshold_off, count_threshold_one, count_threshold_exact,
             count_threshold_above, count_threshold_random, count_flush_clear);
    if (mark_test) begin
      check("every marking case was seen",
            count_backlog_set > 0 && count_threshold_off > 0 && count_threshold_one > 0 &&
            count_threshold_exact > 0 && count_threshold_above > 0 &&
            count_threshold_random > 0 && count_flush_clear > 0 && count_backlog_max > 2);
    end
    check("every case was seen",
          count_alloc > 0 && count_violation > 0 && count_violation_no_area > 0 &&
          count_fence_release > 0 && count_partial_fence > 0 && count_release > 0 &&
          count_shared_release > 0 && count_shared_upper_lane > 0 && count_same_slot > 0 &&
          count_reuse > 0 && count_first_slot > 0 && count_refill > 0 && count_resets > 0 &&
          count_waits > 0 && count_long_waits > 0 && count_reinit_multi > 0 && count_reinit_spread > 0 &&
          count_reinit_departure > 0 && count_deferred_reinit > 0 && count_reinit_arrival > 0 &&
          count_lookup_pending > 0 && count_immediate_record > 0 && count_immediate_blocked > 0 &&
          count_deferred_lookup > 0);

    report_result();
    $finish;
  end

  // Proof properties as concurrent assertions, one copy per row
  for (genvar row = 0; row < NI; row++) begin : g_props
    rdg_mcam_props u_props (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .phase_i     (phase),
        .aligned_i   (aligned),
        .arrival_i   (arrival),
        .fence_i     (fence),
        .mc_area_i   (mc_area),
        .dequeue_i   (dequeue),
        .reinit_i    (reinit),
        .mc_alloc_i  (mc_alloc),
        .violation_i (violation),
        .mc_release_i(mc_release),
        .track_row_i (INPUT_W'(row))
    );
  end

endmodule

// Backlog counts against their bits, in every row at every size
bind rdg_mcam_row rdg_mcam_count_props u_count_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fanout_i    (fanout_q),
    .copy_count_i(copy_count_q)
);
