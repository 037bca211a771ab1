// Output arbiter against a slot model written from the specification

module tb_oarb;

  import rdg_pkg::*;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned MaxWeight = 255;
  localparam longint ValueBound = NUM_INPUTS * MaxWeight;

  // Context word layout of the specification: a field of four values and a parity bit per four
  // rows. Value bits hold plus or minus NUM_INPUTS * 255.
  localparam int unsigned ValueBits = $clog2(NUM_INPUTS * MaxWeight + 1) + 1;
  localparam int unsigned FieldBits = 4 * ValueBits + 1;
  localparam int unsigned WordBits = NUM_INPUTS / 4 * FieldBits;
  localparam int unsigned WatchdogCycles = 1_000_000;

  // Class scheduler bounds and units
  localparam int CellUnits = 256;
  localparam int OwedFloor = -1024;
  localparam int OwedCeiling = 1023;
  localparam int ClassValueMin = -4096;
  localparam int ClassValueMax = 4095;

  // Stuck bit of the parity test: bit 5 of row 1's value in the word of SP1, class 2
  localparam int unsigned StuckDest = 1;
  localparam int unsigned StuckClass = 2;
  localparam int unsigned StuckBit = ValueBits + 5;

  `include "rdg_oarb_drive.svh"

  logic                                        clear;
  logic                                        clear_now;
  logic                                        next_clear;
  inject_t                                     inject;
  logic                                        inject_done;
  logic                                        context_parity;
  pick_t                                       pick;
  decision_t                                   decision;
  decision_t  [NUM_BANK_GROUPS-1:0]            bank_decision;

  // Sharing flags of the queue banks, drawn anew at the end of every phase 1 when
  // +share_flags is given, and the copy that the decision of the slot must carry
  share_flags_t [NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] share_flags;
  share_flags_t [NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] flags_seen;
  bit                                          flags_on;
  int unsigned                                 flag_decisions [3];

  // Settings that take effect at the next slot boundary, as a commit or the drain sequencer does
  logic       [NUM_CLASSES-1:0]                next_class_mode;
  logic       [NUM_CLASSES-1:0][          7:0] next_class_min_bw;
  logic                                        next_flush;
  mark_cfg_t                                   next_mark_cfg;

  rdg_oarb dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (aligned),
      .output_enable_i(output_enable),
      .subport_mode_i (mode),
      .nonempty_i     (nonempty),
      .fence_i        (fence),
      .area_credit_i  (area_credit),
      .weight_i       (weight),
      .class_mode_i   (class_mode),
      .class_min_bw_i (class_min_bw),
      .flush_i        (flush),
      .clear_i        (clear_now),
      .inject_i       (inject),
      .shape_i        ('0),
      .mark_cfg_i     (mark_cfg),
      .share_flags_i  (share_flags),
      .all_left_i     (all_left),
      .inject_done_o  (inject_done),
      .context_parity_o(context_parity),
      .shaped_o       (),
      .pick_o         (pick),
      .decision_o     (decision),
      .bank_decision_o(bank_decision),
      .drained_o      (drained)
  );

  `include "rdg_oarb_drained_model.svh"

  // A clear set at the end of phase 7 is driven in the phase 0 clock only, as the drain
  // sequencer drives it
  assign clear_now = clear & phase[PH_DECIDE_START];

  // Scheduler model
  longint       model_value            [  NUM_AREAS] [NUM_CLASSES] [NUM_INPUTS];
  bit           model_valid            [  NUM_AREAS] [NUM_CLASSES];
  int unsigned  model_pointer          [  NUM_AREAS] [NUM_CLASSES];
  bit           model_corrupt          [  NUM_AREAS] [NUM_CLASSES];
  bit           model_injected;
  int unsigned  model_parity_errors;
  int unsigned  model_inject_writes;
  int unsigned  model_turn;
  bit           expected_valid;
  decision_t    expected;
  bit           sample_eligible        [  NUM_AREAS] [NUM_CLASSES] [NUM_INPUTS];

  // Stuck bit of the memory (stuck_bit < 0 for none) and injection requests
  int           stuck_bit;
  int unsigned  stuck_dest;
  int unsigned  stuck_class;
  bit           stuck_value;
  bit           inject_armed;
  int unsigned  inject_bit;
  int unsigned  parity_events;
  int unsigned  inject_dones;
  int unsigned  context_row_count      [  NUM_AREAS] [NUM_CLASSES] [NUM_INPUTS];
  int unsigned  context_row_wait       [  NUM_AREAS] [NUM_CLASSES] [NUM_INPUTS];
  int unsigned  context_row_longest    [  NUM_AREAS] [NUM_CLASSES] [NUM_INPUTS];
  int unsigned  context_decisions      [  NUM_AREAS] [NUM_CLASSES];
  int           model_owed             [  NUM_AREAS] [NUM_CLASSES];
  int           model_class_value      [  NUM_AREAS] [NUM_CLASSES];
  int unsigned  model_step;
  bit           decision_pending;
  int unsigned  model_step_of_decision;

  // Run state
  int unsigned  busy_slots;
  int unsigned  idle_slots;
  int unsigned  window_open;
  int unsigned  served_count           [ NUM_INPUTS];
  int unsigned  dest_count             [  NUM_AREAS];
  int unsigned  masked_slots;
  int unsigned  class_count            [NUM_CLASSES];
  int unsigned  step_count             [          4];
  int unsigned  discard_count;
  int unsigned  owed_ceiling_hits;
  int unsigned  behind_count           [NUM_CLASSES];
  bit           watched_row            [ NUM_INPUTS];
  int unsigned  window_decisions;
  int           first_watched;

  // Contention of the decisions: the count at the sample, and how it stood to the threshold
  int unsigned  expected_count;
  int unsigned  contended_count;
  int unsigned  mark_at_threshold;
  int unsigned  mark_below_threshold;
  int unsigned  mark_off_contended;
  int unsigned  mark_above_inputs;
  int unsigned  mark_discards;
  int unsigned  mark_changes;

  // Egress area of a queue
  function automatic int unsigned area_of(int unsigned queue);
    if (queue >= UC_QUEUES) return McDest;
    return (mode == MODE_SUBPORT) ? queue / NUM_CLASSES : 0;
  endfunction

  // Multi-layer class pick of a destination and its accounting
  function automatic int model_class(int dest);
    bit eligible[NUM_CLASSES];
    int chosen;
    int weight_sum;
    int owed;
    int value;
    chosen = -1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      eligible[cls] = 1'b0;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (sample_eligible[dest][cls][row]) eligible[cls] = 1'b1;
      end
    end

    // Behind, then strict, then the largest value
    for (int cls = 0; cls < NUM_CLASSES && chosen < 0; cls++) begin
      if (eligible[cls] && model_owed[dest][cls] > 0) begin
        chosen = cls;
        model_step = 1;
      end
    end
    for (int cls = 0; cls < NUM_CLASSES && chosen < 0; cls++) begin
      if (eligible[cls] && class_mode[cls]) begin
        chosen = cls;
        model_step = 2;
      end
    end
    if (chosen < 0) begin
      model_step = 3;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (eligible[cls] && (chosen < 0 ||
                              model_class_value[dest][cls] > model_class_value[dest][chosen])) begin
          chosen = cls;
        end
      end
    end

    weight_sum = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (eligible[cls]) weight_sum += int'(class_min_bw[cls]) + 1;
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      owed = model_owed[dest][cls];
      if (eligible[cls]) owed += int'(class_min_bw[cls]);
      if (cls == chosen) owed -= CellUnits;
      if (owed > OwedCeiling) begin
        owed = OwedCeiling;
        owed_ceiling_hits++;
      end
      if (owed < OwedFloor) owed = OwedFloor;
      model_owed[dest][cls] = owed;
      if (model_step == 3) begin
        value = model_class_value[dest][cls];
        if (eligible[cls]) value += int'(class_min_bw[cls]) + 1;
        if (cls == chosen) value -= weight_sum;
        if (value > ClassValueMax) value = ClassValueMax;
        if (value < ClassValueMin) value = ClassValueMin;
        if (eligible[cls] && value > weight_sum + int'(class_min_bw[cls]) + 1) begin
          value = weight_sum + int'(class_min_bw[cls]) + 1;
        end
        if (eligible[cls] && value < -weight_sum) value = -weight_sum;
        model_class_value[dest][cls] = value;
      end
    end
    return chosen;
  endfunction

  // Start row of a context: floor(NUM_INPUTS (4 c + d) / 32) mod NUM_INPUTS
  function automatic int unsigned start_of(int unsigned dest, int unsigned cls);
    return (NUM_INPUTS * (4 * cls + dest) / 32) % NUM_INPUTS;
  endfunction

  function automatic void model_clear();
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        model_valid[dest][cls] = 1'b0;
        model_pointer[dest][cls] = start_of(dest, cls);
        model_corrupt[dest][cls] = 1'b0;
      end
    end
  endfunction

  // Bit of a stored context word
  function automatic bit word_bit(int unsigned dest, int unsigned cls, int unsigned position);
    int unsigned field;
    int unsigned offset;
    bit          parity;
    longint      value;
    field  = position / FieldBits;
    offset = position % FieldBits;
    if (offset < 4 * ValueBits) begin
      value = model_value[dest][cls][4*field+offset/ValueBits];
      return value[offset%ValueBits];
    end
    parity = 1'b0;
    for (int index = 0; index < 4 * ValueBits; index++) begin
      value  = model_value[dest][cls][4*field+index/ValueBits];
      parity = parity ^ value[index%ValueBits];
    end
    return parity;
  endfunction

  // The crosspoint rule of the specification; returns the winning row
  function automatic int pick_crosspoint(int unsigned dest, int unsigned cls);
    longint key        [NUM_INPUTS];
    longint weight_sum;
    int     best_row;
    int     start;
    bit     parity_bad;

    parity_bad = model_valid[dest][cls] && (model_corrupt[dest][cls] ||
        (stuck_bit >= 0 && dest == stuck_dest && cls == stuck_class &&
         word_bit(dest, cls, stuck_bit) != stuck_value));
    if (!model_valid[dest][cls]) begin
      for (int row = 0; row < NUM_INPUTS; row++) model_value[dest][cls][row] = 0;
    end

    // After a parity error every value counts as zero and the pointer names the winner
    if (parity_bad) begin
      for (int row = 0; row < NUM_INPUTS; row++) model_value[dest][cls][row] = 0;
      model_parity_errors++;
    end
    best_row = -1;
    weight_sum = 0;
    start = start_of(dest, cls);
    for (int step = 0; step < NUM_INPUTS; step++) begin
      int row;
      row = (start + step) % NUM_INPUTS;
      if (!sample_eligible[dest][cls][row]) continue;
      weight_sum += weight[row];
      key[row] = model_value[dest][cls][row] + weight[row];
      if (best_row < 0 || key[row] > key[best_row]) best_row = row;
    end
    if (parity_bad) begin
      best_row = -1;
      for (int step = 0; step < NUM_INPUTS && best_row < 0; step++) begin
        int row;
        row = (model_pointer[dest][cls] + step) % NUM_INPUTS;
        if (sample_eligible[dest][cls][row]) best_row = row;
      end
      model_pointer[dest][cls] = (best_row + 1) % NUM_INPUTS;
    end
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (!sample_eligible[dest][cls][row]) continue;
      if (row == best_row) key[row] -= weight_sum;
      if (key[row] > weight_sum) key[row] = weight_sum;
      if (key[row] < -weight_sum) key[row] = -weight_sum;
      model_value[dest][cls][row] = key[row];
    end
    model_valid[dest][cls] = 1'b1;

    // The write of this decision takes a pending injection
    model_corrupt[dest][cls] = 1'b0;
    if (inject_armed && !model_injected) begin
      model_injected = 1'b1;
      model_inject_writes++;
      model_corrupt[dest][cls] = inject_bit < WordBits;
    end

    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (model_value[dest][cls][row] > ValueBound || model_value[dest][cls][row] < -ValueBound) begin
        fail($sformatf("model value %0d of row %0d is outside the stored range",
                       model_value[dest][cls][row], row));
      end
    end
    return best_row;
  endfunction

  // Model decision from the inputs sampled at phase 0
  function automatic void model_decide();
    bit     dest_open;
    bit     dest_backlog [NUM_AREAS];
    int     turns;
    int     chosen_dest;
    int     chosen_turn;
    int     chosen_class;
    int     best_row;

    expected_valid = 1'b0;
    expected = '0;
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      dest_open = (area_credit[dest] || flush) && output_enable &&
          (dest == 0 || dest == McDest || mode == MODE_SUBPORT);
      dest_backlog[dest] = 1'b0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int row = 0; row < NUM_INPUTS; row++) begin
          sample_eligible[dest][cls][row] = dest_open && !fence[row] &&
              nonempty[row][queue_of(dest, cls)];
          dest_backlog[dest] |= sample_eligible[dest][cls][row];
        end
      end
    end

    // Destination: the first turn from the pointer that has something
    // One pointer of eight turns serves both modes, and in port mode every even turn is SP0.
    turns = 2 * NUM_SUBPORTS;
    chosen_dest = -1;
    chosen_turn = 0;
    for (int step = 0; step < turns && chosen_dest < 0; step++) begin
      int turn;
      int dest;
      turn = (model_turn + step) % turns;
      dest = (turn % 2 == 1) ? McDest : (mode == MODE_SUBPORT) ? turn / 2 : 0;
      if (dest_backlog[dest]) begin
        chosen_dest = dest;
        chosen_turn = turn;
      end
    end
    if (chosen_dest < 0) return;
    model_turn = (chosen_turn + 1) % turns;

    chosen_class = model_class(chosen_dest);

    // Crosspoint: smooth weighted round robin in the context of the destination and class
    best_row = pick_crosspoint(chosen_dest, chosen_class);

    expected_valid = 1'b1;
    expected.valid = 1'b1;
    expected.discard = flush;
    expected.cell_type = (chosen_dest == McDest) ? CELL_MULTICAST : CELL_UNICAST;
    expected.row = INPUT_W'(best_row);
    expected.subport = (chosen_dest == McDest) ? '0 : SUBPORT_W'(chosen_dest);
    expected.cls = CLASS_W'(chosen_class);

    // Contention: rows whose queue of the decided destination and class holds a cell, unfenced
    expected_count = 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (nonempty[row][queue_of(chosen_dest, chosen_class)] && !fence[row]) expected_count++;
    end
    expected.contended = mark_cfg.contention != 0 && expected_count >= mark_cfg.contention;
  endfunction

  function automatic void model_reset();
    model_clear();
    model_injected = 1'b0;
    model_parity_errors = 0;
    model_inject_writes = 0;
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        model_owed[dest][cls] = 0;
        model_class_value[dest][cls] = 0;
      end
    end
    model_turn = 0;
    expected_valid = 1'b0;
  endfunction

  // Decision check and departure at the end of phase 4
  function automatic void check_decision();
    int unsigned queue;
    int unsigned area;
    // Every queue bank's copy carries the model's decision too
    for (int unsigned group = 0; group < NUM_BANK_GROUPS; group++) begin
      if (bank_decision[group].valid !== expected_valid ||
          (expected_valid && bank_decision[group] !== expected)) begin
        fail($sformatf("copy of bank group %0d: valid %b row %0d, model valid %b row %0d", group,
                       bank_decision[group].valid, bank_decision[group].row, expected_valid,
                       expected.row));
        return;
      end
    end
    if (decision.valid !== expected_valid) begin
      fail($sformatf("decision valid %b, model %b", decision.valid, expected_valid));
      return;
    end
    if (!expected_valid) begin
      idle_slots++;
      return;
    end
    if (decision !== expected) begin
      fail($sformatf(
           {
             "decision type %0d row %0d sub-port %0d class %0d discard %0d contended %0d ",
             "lend %0d take %0d, ",
             "model type %0d row %0d sub-port %0d class %0d discard %0d contended %0d ",
             "lend %0d take %0d (%0d rows, threshold %0d)"
           },
           decision.cell_type,
           decision.row,
           decision.subport,
           decision.cls,
           decision.discard,
           decision.contended,
           decision.lend,
           decision.take,
           expected.cell_type,
           expected.row,
           expected.subport,
           expected.cls,
           expected.discard,
           expected.contended,
           expected.lend,
           expected.take,
           expected_count,
           mark_cfg.contention
           ));
      return;
    end
    busy_slots++;
    count_contention();
    queue = (decision.cell_type == CELL_MULTICAST) ? UC_QUEUES + decision.cls :
        decision.subport * NUM_CLASSES + decision.cls;
    area = area_of(queue);
    if (queue_count[decision.row][queue] == 0) begin
      fail($sformatf("decision of empty queue %0d of row %0d", queue, decision.row));
    end else begin
      queue_count[decision.row][queue]--;
    end
    if (decision.discard) begin
      discard_count++;
    end else begin
      if (outstanding[area] >= limit[area]) begin
        fail($sformatf("decision to area %0d without egress credit", area));
      end
      outstanding[area]++;
    end
    if (window_open != 0) begin
      served_count[decision.row]++;
      dest_count[area]++;
      class_count[decision.cls]++;
      step_count[model_step_of_decision]++;
      if (model_step_of_decision == 1) behind_count[decision.cls]++;
      window_decisions++;
      if (first_watched < 0 && watched_row[decision.row]) first_watched = window_decisions;

      // Service of each row in the decisions of its context
      context_decisions[area][decision.cls]++;
      context_row_count[area][decision.cls][decision.row]++;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (row == decision.row) begin
          context_row_wait[area][decision.cls][row] = 0;
        end else if (sample_eligible[area][decision.cls][row]) begin
          context_row_wait[area][decision.cls][row]++;
          if (context_row_wait[area][decision.cls][row] >
              context_row_longest[area][decision.cls][row]) begin
            context_row_longest[area][decision.cls][row] = context_row_wait[area][decision.cls][row];
          end
        end else begin
          context_row_wait[area][decision.cls][row] = 0;
        end
      end
    end
  endfunction

  // How the count of a checked decision stood to its threshold
  function automatic void count_contention();
    int unsigned threshold;
    threshold = mark_cfg.contention;
    if (expected_count == 0) fail("decision with no eligible row in the model's count");
    if (decision.contended) contended_count++;
    if (threshold != 0 && expected_count == threshold) mark_at_threshold++;
    if (threshold != 0 && expected_count + 1 == threshold) mark_below_threshold++;
    if (threshold == 0 && expected_count >= 2) mark_off_contended++;
    if (threshold > NUM_INPUTS) mark_above_inputs++;
    if (decision.discard && decision.contended) mark_discards++;
  endfunction

  // The pick in phase 1 names the destination and class of the decision
  function automatic void check_pick();
    logic expected_pick;
    expected_pick = decision_pending && expected_valid;
    if (pick.valid !== expected_pick) begin
      fail($sformatf("pick valid %b, model %b", pick.valid, expected_pick));
    end else if (expected_pick && (pick.cell_type !== expected.cell_type ||
                                   pick.subport !== expected.subport || pick.cls !== expected.cls)) begin
      fail($sformatf(
           "pick type %0d sub-port %0d class %0d, model type %0d sub-port %0d class %0d",
           pick.cell_type,
           pick.subport,
           pick.cls,
           expected.cell_type,
           expected.subport,
           expected.cls
           ));
    end
  endfunction

  // Slot engine
  // Every aligned slot decides, however long the wait after its phase 7, and nothing is valid
  // in a waiting clock.
  always @(posedge clk) begin
    if (rst_n && aligned) begin
      bit strobe;
      strobe = draw_strobe();
      if (phase_index != PH_DECISION && decision.valid !== 1'b0) begin
        fail((phase_index == Waiting) ? "decision valid in a waiting clock" :
                                        $sformatf("decision valid in phase %0d", phase_index));
      end
      if (phase_index != 1 && pick.valid !== 1'b0) begin
        fail((phase_index == Waiting) ? "pick valid in a waiting clock" :
                                        $sformatf("pick valid in phase %0d", phase_index));
      end
      case (phase_index)
        0: begin
          if (clear) model_clear();
          clear <= 1'b0;
          if (inject_armed && !inject.arm) begin
            inject <= '{arm: 1'b1, context_ram: 1'b1, bank: '0,
                        bit_index: INJECT_BIT_W'(inject_bit), default: '0};
          end
          model_step = 0;
          model_decide();
          decision_pending = 1'b1;
          model_step_of_decision = model_step;
          for (int area = 0; area < NUM_AREAS; area++) begin
            if (!area_credit[area]) masked_slots++;
          end
        end
        1: begin
          check_pick();
          if (flags_on) begin
            for (int row = 0; row < NUM_INPUTS; row++) begin
              for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
                case ($urandom_range(2))
                  0: flags_seen[row][subport] = '{lend: 1'b0, take: 1'b0};
                  1: flags_seen[row][subport] = '{lend: 1'b1, take: 1'b0};
                  default: flags_seen[row][subport] = '{lend: 1'b0, take: 1'b1};
                endcase
              end
            end
            share_flags <= flags_seen;
          end
        end
        4: begin
          decision_pending = 1'b0;
          if (expected_valid && expected.cell_type == CELL_UNICAST) begin
            expected.lend = flags_seen[expected.row][expected.subport].lend;
            expected.take = flags_seen[expected.row][expected.subport].take;
            if (decision.valid === 1'b1) begin
              flag_decisions[expected.lend ? 1 : expected.take ? 2 : 0]++;
            end
          end
          check_decision();
          drive_flags();
        end
        7: begin
          slot_end();
          if (parity_events != model_parity_errors) begin
            fail($sformatf("%0d context parity errors, model %0d", parity_events,
                           model_parity_errors));
            parity_events = model_parity_errors;
          end
          clear <= next_clear;
          next_clear = 1'b0;
          drive_flags();
          // A commit cuts M of every changed class to at most zero
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            if (next_class_mode[cls] == class_mode[cls] &&
                next_class_min_bw[cls] == class_min_bw[cls]) begin
              continue;
            end
            for (int dest = 0; dest < NUM_AREAS; dest++) begin
              if (model_owed[dest][cls] > 0) model_owed[dest][cls] = 0;
            end
          end
          class_mode   <= next_class_mode;
          class_min_bw <= next_class_min_bw;
          flush        <= next_flush;
          if (next_mark_cfg != mark_cfg) mark_changes++;
          mark_cfg     <= next_mark_cfg;
          slot++;
        end
        default: ;
      endcase
      next_phase(strobe);
    end
    toggle_fences();
  end

  // Parity events, injection done and the stuck memory bit
  always @(posedge clk) begin
    if (rst_n && context_parity === 1'b1) parity_events++;
    if (rst_n && inject_done === 1'b1) begin
      inject_dones++;
      inject <= '0;
      inject_armed = 1'b0;
      model_injected = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (stuck_bit == StuckBit && rst_n) begin
      dut.u_wrr.u_context.g_macro.g_depth[0].g_width[StuckBit/64].g_64x64.u_macro.u_model.
          memory_q[StuckDest*8+StuckClass][StuckBit%64] = stuck_value;
    end
  end

  // Helpers of the scenarios
  task automatic reset_dut(bit first);
    @(posedge clk);
    rst_n   <= 1'b0;
    aligned <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    decision_pending = 1'b0;
    // Release with phase 0 in the first clock after reset
    restart_phases();
    aligned <= 1'b1;
    rst_n <= 1'b1;
    if (first) drive_flags();
    @(posedge clk);
  endtask

  task automatic open_window();
    for (int row = 0; row < NUM_INPUTS; row++) served_count[row] = 0;
    for (int area = 0; area < NUM_AREAS; area++) dest_count[area] = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) class_count[cls] = 0;
    for (int step = 0; step < 4; step++) step_count[step] = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) behind_count[cls] = 0;
    window_decisions = 0;
    first_watched = -1;
    for (int area = 0; area < NUM_AREAS; area++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        context_decisions[area][cls] = 0;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          context_row_count[area][cls][row] = 0;
          context_row_wait[area][cls][row] = 0;
          context_row_longest[area][cls][row] = 0;
        end
      end
    end
    busy_slots = 0;
    idle_slots = 0;
    window_open = 1;
  endtask

  // Scenarios
  task automatic run_single_queue();
    int unsigned row;
    int unsigned queue;
    mode <= MODE_SUBPORT;
    open_credit();
    row   = $urandom_range(NUM_INPUTS - 1);
    queue = $urandom_range(XP_QUEUES - 1);
    $display("queue %0d of row %0d fed one cell per slot", queue, row);
    feed[row][queue] = 100;
    wait_slots(2);
    open_window();
    wait_slots(2000);
    if (idle_slots != 0)
      fail($sformatf("%0d idle slots with one cell arriving per slot", idle_slots));
    if (served_count[row] != busy_slots) fail("a decision left the fed queue");
    $display("fed every slot: %0d busy of %0d slots", busy_slots, busy_slots + idle_slots);
    feed[row][queue] = 50;
    wait_slots(2000);
    feed[row][queue] = 0;
    wait_slots(20);
    if (queue_count[row][queue] != 0) fail("queue not drained after the feed stopped");
  endtask

  task automatic run_rotation();
    mode <= MODE_SUBPORT;
    open_credit();
    for (int row = 0; row < NUM_INPUTS; row += 3) begin
      feed[row][queue_of(0, 3)] = FeedSaturate;
      feed[(row+1)%NUM_INPUTS][queue_of(1, 5)] = FeedSaturate;
    end
    wait_slots(4);
    open_window();
    wait_slots(1000);
    $display("SP0 and SP1 loaded: %0d busy of %0d slots, SP0 %0d, SP1 %0d", busy_slots,
             busy_slots + idle_slots, dest_count[0], dest_count[1]);
    if (idle_slots != 0) fail("idle slots with SP0 and SP1 loaded");
    if (dest_count[0] != dest_count[1]) fail("SP0 and SP1 not served in turn");
    clear_traffic();
    feed[NUM_INPUTS-1][queue_of(2, 0)] = FeedSaturate;
    feed[0][queue_of(2, 7)] = FeedSaturate;
    wait_slots(600);
    open_window();
    wait_slots(1000);
    $display("SP2 alone: %0d busy of %0d slots", busy_slots, busy_slots + idle_slots);
    if (idle_slots != 0 || dest_count[2] != busy_slots) fail("idle slots with SP2 alone loaded");
    clear_traffic();
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      feed[dest][queue_of(dest, dest)] = FeedSaturate;
    end
    wait_slots(2);
    open_window();
    wait_slots(800);
    $display("all destinations loaded: SP0 %0d SP1 %0d SP2 %0d SP3 %0d MC %0d", dest_count[0],
             dest_count[1], dest_count[2], dest_count[3], dest_count[McDest]);
    if (dest_count[McDest] != 400 || dest_count[0] != 100 || dest_count[3] != 100) begin
      fail("pattern SP, MC, SP, MC not followed with every destination loaded");
    end
  endtask

  task automatic run_strict();
    mode <= ($urandom_range(1) == 1) ? MODE_SUBPORT : MODE_PORT;
    open_credit();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        feed[row][queue_of(0, cls)] = 1 + (cls * 3);
        feed[row][queue_of(McDest, cls)] = 1 + cls;
      end
    end
    open_window();
    wait_slots(3000);
    $display("strict priority: %0d busy slots", busy_slots);
  endtask

  task automatic run_credit();
    mode <= MODE_SUBPORT;
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 1 + $urandom_range(3);
      free_percent[area] = 10 + 10 * area;
    end
    limit[1] = 1;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) feed[row][queue] = 3;
    end
    open_window();
    wait_slots(3000);
    $display("egress credit: %0d busy, %0d idle, %0d area-slots without credit", busy_slots,
             idle_slots, masked_slots);
    if (masked_slots == 0) fail("credit never ran out");
  endtask

  task automatic run_fence();
    mode <= MODE_SUBPORT;
    open_credit();
    fence_percent = 20;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue += 5) feed[row][queue] = 4;
    end
    open_window();
    wait_slots(3000);
    $display("fences: %0d busy, %0d idle", busy_slots, idle_slots);
  endtask

  // Shares of the selected rows over the window against their programmed weights
  function automatic void check_shares(int unsigned programmed[NUM_INPUTS],
                                       bit selected[NUM_INPUTS], int unsigned window);
    int unsigned total;
    real         ideal;
    real         deviation;
    real         worst;
    total = 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (selected[row]) total += programmed[row];
    end
    worst = 0.0;
    $display("row  weight  ideal_cells  served  share_error_%%");
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (!selected[row]) continue;
      ideal = real'(window) * programmed[row] / total;
      deviation = (served_count[row] - ideal) / ideal * 100.0;
      $display("%3d  %6d  %11.2f  %6d  %13.3f", row, programmed[row], ideal, served_count[row],
               deviation);
      if ((served_count[row] > ideal ? served_count[row] - ideal : ideal - served_count[row]) >
          ((0.02 * ideal > 1.0) ? 0.02 * ideal : 1.0)) begin
        fail($sformatf("row %0d share off its weight by %.3f%%", row, deviation));
      end
      if (ideal >= 100.0 && (deviation > worst || -deviation > worst)) begin
        worst = (deviation > 0.0) ? deviation : -deviation;
      end
    end
    $display("weighted shares over %0d slots: worst error %.3f%% among rows of 100 cells or more",
             window, worst);
    if (busy_slots != window) fail("output idle while the rows were saturated");
  endfunction

  task automatic run_shares();
    int unsigned programmed[NUM_INPUTS];
    bit          selected  [NUM_INPUTS];
    int unsigned cls;
    mode <= MODE_PORT;
    open_credit();
    cls = 2;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      programmed[row] = 1 + (row * (MaxWeight - 1)) / (NUM_INPUTS - 1);
      weight[row] <= WEIGHT_W'(programmed[row]);
      selected[row] = 1'b1;
      feed[row][queue_of(0, cls)] = FeedSaturate;
    end
    wait_slots(500);
    open_window();
    wait_slots(10_000);
    check_shares(programmed, selected, 10_000);

    // Weights 1 and 255 alone
    // Values left from the first window are credit and debt that take up to the sum of the
    // first weights over 256 cells to settle, so the warm-up is as long as the window.
    clear_traffic();
    for (int row = 0; row < NUM_INPUTS; row++) selected[row] = 1'b0;
    selected[0] = 1'b1;
    selected[NUM_INPUTS-1] = 1'b1;
    feed[0][queue_of(0, cls)] = FeedSaturate;
    feed[NUM_INPUTS-1][queue_of(0, cls)] = FeedSaturate;
    wait_slots(10_000);
    open_window();
    wait_slots(10_000);
    check_shares(programmed, selected, 10_000);
  endtask

  // New weights on saturated rows: the values left by the old weights must not hold the light
  // rows back once every weight is 1
  task automatic run_weight_commit();
    int unsigned programmed[NUM_INPUTS];
    int unsigned light;
    int unsigned bound;
    mode <= MODE_PORT;
    open_credit();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      programmed[row] = (row < NUM_INPUTS / 2) ? 1 : MaxWeight;
      weight[row] <= WEIGHT_W'(programmed[row]);
      feed[row][queue_of(0, 0)] = FeedSaturate;
      watched_row[row] = row < NUM_INPUTS / 2;
    end
    wait_slots(2000);

    // Commit at a slot boundary
    @(posedge clk iff phase_index == SLOT_CYCLES - 1);
    for (int row = 0; row < NUM_INPUTS; row++) weight[row] <= WEIGHT_W'(1);
    open_window();
    while (window_decisions < 10_000) @(posedge clk);
    window_open = 0;

    // The first decision clamps the light rows to minus the weight sum, and they all pass the
    // heavy rows once each of those has won once more
    bound = 2 * NUM_INPUTS;
    light = 0;
    for (int row = 0; row < NUM_INPUTS / 2; row++) light += served_count[row];
    $display("weights 1 and %0d set to 1: first light-row pick after %0d decisions, %0d of %0d",
             MaxWeight, first_watched, light, window_decisions);
    if (idle_slots != 0) fail("output idle while the rows were saturated");
    if (first_watched < 0 || first_watched > bound) begin
      fail($sformatf("first light-row pick after %0d decisions, bound %0d", first_watched, bound));
    end
    if (light < 4_900 || light > 5_100) begin
      fail($sformatf("light rows got %0d of 10,000 decisions, expected 5,000 within 2%%", light));
    end
  endtask

  // A row at weight 1 left alone with a heavy row after the others go ineligible
  task automatic run_shrink();
    int unsigned bound;
    int unsigned weight_sum;
    longint      stop;
    mode <= MODE_PORT;
    open_credit();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      weight[row] <= WEIGHT_W'((row == 0) ? 1 : MaxWeight);
      feed[row][queue_of(0, 0)] = FeedSaturate;
      watched_row[row] = row == 0;
    end

    // Wait for a pick of row 0, which leaves it deep below zero
    open_window();
    stop = slot + 4 * NUM_INPUTS * MaxWeight;
    while (first_watched < 0 && slot < stop) @(posedge clk);
    if (first_watched < 0) fail("row 0 never picked among the saturated rows");
    $display("row 0 picked after %0d decisions among %0d rows", first_watched, NUM_INPUTS);

    // Fence every row but 0 and 1 at a slot boundary
    @(posedge clk iff phase_index == SLOT_CYCLES - 1);
    for (int row = 2; row < NUM_INPUTS; row++) fence[row] <= 1'b1;
    open_window();
    wait_slots(2000);

    // After the first decision row 0 is at -W or above and row 1 at W or below. Row 0 gains 1 a
    // decision and row 1 loses 1 a win, so row 0 wins within 3W / 2 + 2 decisions.
    weight_sum = 1 + MaxWeight;
    bound = 3 * weight_sum / 2 + 2;
    $display("eligible set cut to rows 0 and 1: row 0 picked after %0d decisions, bound %0d",
             first_watched, bound);
    if (first_watched < 0 || first_watched > bound) fail("row 0 waited too long after the cut");
    if (served_count[0] < 2000 / weight_sum - 2) fail("row 0 below its share after the cut");
    fence <= '0;
  endtask

  task automatic run_random();
    mode <= (test_name == "random_port") ? MODE_PORT : MODE_SUBPORT;
    for (int row = 0; row < NUM_INPUTS; row++) weight[row] <= WEIGHT_W'(1 + $urandom_range(254));
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 1 + $urandom_range(7);
      free_percent[area] = 30 + $urandom_range(70);
    end
    fence_percent = 2;
    realign_permille = 3;
    for (int round = 0; round < 6; round++) begin
      clear_traffic();
      for (int pick = 0; pick < 40; pick++) begin
        feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] = ($urandom_range(3) == 0) ?
            FeedSaturate : byte'(1 + $urandom_range(30));
      end
      output_enable <= $urandom_range(5) != 0;
      wait_slots(300 + $urandom_range(300));
      if (round == 3) begin
        $display("reset in mid-traffic at slot %0d", slot);
        reset_dut(1'b0);
      end
    end
    output_enable <= 1'b1;
    $display("random %s: %0d busy slots", test_name, busy_slots);
    check_strobes();
  endtask

  // Class settings, committed at the next slot boundary
  task automatic set_classes(logic [NUM_CLASSES-1:0] strict, int unsigned minimum[NUM_CLASSES]);
    next_class_mode = strict;
    for (int cls = 0; cls < NUM_CLASSES; cls++) next_class_min_bw[cls] = 8'(minimum[cls]);
    wait_slots(2);
  endtask

  // Saturated queues of the given classes on sub-port 0, two rows per class
  task automatic flood_classes(bit active[NUM_CLASSES]);
    clear_traffic();
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (!active[cls]) continue;
      feed[(2*cls)%NUM_INPUTS][queue_of(0, cls)]   = FeedSaturate;
      feed[(2*cls+1)%NUM_INPUTS][queue_of(0, cls)] = FeedSaturate;
    end
  endtask

  // Class shares over a window against the shares the specification gives, in 1/1,000,000
  // of the window; a negative share is not checked
  function automatic void check_class_shares(string label, int ppm[NUM_CLASSES], int window);
    real ideal;
    real slack;
    $display("%s: steps %0d behind, %0d strict, %0d weighted", label, step_count[1], step_count[2],
             step_count[3]);
    $display("class  expected  served");
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (ppm[cls] < 0) continue;
      ideal = real'(window) * ppm[cls] / 1_000_000.0;
      slack = 4.0 + 0.005 * ideal;
      $display("%5d  %8.1f  %6d", cls, ideal, class_count[cls]);
      if (class_count[cls] > ideal + slack || class_count[cls] < ideal - slack) begin
        fail($sformatf(
             "%s: class %0d served %0d, expected %.1f", label, cls, class_count[cls], ideal));
      end
    end
    if (busy_slots != window) fail($sformatf("%s: output idle with saturated classes", label));
  endfunction

  function automatic int share_ppm(int unsigned numerator, int unsigned denominator);
    return int'((longint'(numerator) * 1_000_000) / denominator);
  endfunction

  // Run one saturated class mix and check its shares
  task automatic class_window(string label, bit active[NUM_CLASSES], int ppm[NUM_CLASSES]);
    int window = 4096;
    flood_classes(active);
    wait_slots(300);
    open_window();
    wait_slots(window);
    check_class_shares(label, ppm, window);
  endtask

  task automatic run_class_strict();
    int unsigned minimum[NUM_CLASSES] = '{0, 0, 20, 0, 64, 0, 0, 10};
    bit          active [NUM_CLASSES] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int          ppm    [NUM_CLASSES];
    mode <= MODE_PORT;
    open_credit();
    set_classes('1, minimum);
    for (int cls = 0; cls < NUM_CLASSES; cls++) ppm[cls] = share_ppm(minimum[cls], 256);
    ppm[0] = share_ppm(256 - 94, 256);
    class_window("all strict, classes 0 to 7", active, ppm);
    active[0] = 1'b0;
    ppm[1] = ppm[0];
    ppm[0] = 0;
    class_window("all strict, classes 1 to 7", active, ppm);
  endtask

  task automatic run_class_weighted();
    int unsigned minimum[NUM_CLASSES] = '{0, 1, 10, 30, 50, 60, 40, 20};
    bit          active [NUM_CLASSES] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int          ppm    [NUM_CLASSES];
    int unsigned total;
    mode <= MODE_PORT;
    open_credit();
    set_classes('0, minimum);
    total = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) total += minimum[cls] + 1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) ppm[cls] = share_ppm(minimum[cls] + 1, total);
    class_window("all weighted", active, ppm);
    active[5] = 1'b0;
    active[3] = 1'b0;
    total = total - 61 - 31;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      ppm[cls] = active[cls] ? share_ppm(minimum[cls] + 1, total) : 0;
    end
    class_window("all weighted, 3 and 5 idle", active, ppm);
  endtask

  task automatic run_class_mixed();
    int unsigned minimum[NUM_CLASSES] = '{5, 0, 30, 0, 0, 0, 70, 0};
    bit          active [NUM_CLASSES] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int          ppm    [NUM_CLASSES];
    mode <= MODE_PORT;
    open_credit();
    set_classes(8'b0001_0010, minimum);
    for (int cls = 0; cls < NUM_CLASSES; cls++) ppm[cls] = share_ppm(minimum[cls], 256);
    ppm[1] = share_ppm(256 - 105, 256);
    class_window("strict 1 and 4 over weighted", active, ppm);
    active[1] = 1'b0;
    ppm[4] = ppm[1];
    ppm[1] = 0;
    class_window("strict 4 over weighted", active, ppm);
    active[4] = 1'b0;
    ppm = '{
        share_ppm(6, 111),
        0,
        share_ppm(31, 111),
        share_ppm(1, 111),
        0,
        share_ppm(1, 111),
        share_ppm(71, 111),
        share_ppm(1, 111)
    };
    class_window("weighted only", active, ppm);
  endtask

  task automatic run_class_minimum();
    int unsigned minimum[NUM_CLASSES] = '{0, 0, 0, 64, 0, 32, 0, 128};
    bit          active [NUM_CLASSES] = '{1, 0, 0, 1, 0, 1, 0, 1};
    int          ppm    [NUM_CLASSES];
    mode <= MODE_PORT;
    open_credit();
    set_classes(8'b0000_0001, minimum);
    for (int cls = 0; cls < NUM_CLASSES; cls++) ppm[cls] = share_ppm(minimum[cls], 256);
    ppm[0] = share_ppm(32, 256);
    class_window("strict class 0 flooding", active, ppm);
    // Every class strict: the minimums still hold against class 0
    set_classes('1, minimum);
    class_window("every class strict, class 0 flooding", active, ppm);
  endtask

  task automatic run_class_extremes();
    int unsigned minimum[NUM_CLASSES];
    bit          active [NUM_CLASSES];
    int          ppm    [NUM_CLASSES];
    mode <= MODE_PORT;
    open_credit();

    // Weights 1 and 256 from minimums 0 and 255
    minimum = '{0, 255, 0, 0, 0, 0, 0, 0};
    active  = '{1, 1, 0, 0, 0, 0, 0, 0};
    set_classes('0, minimum);
    ppm = '{share_ppm(1, 257), share_ppm(256, 257), 0, 0, 0, 0, 0, 0};
    class_window("weighted, minimums 0 and 255", active, ppm);

    // Minimum 1 against a strict flood
    minimum = '{0, 0, 0, 0, 0, 0, 0, 1};
    active  = '{1, 0, 0, 0, 0, 0, 0, 1};
    set_classes(8'b0000_0001, minimum);
    ppm = '{share_ppm(255, 256), 0, 0, 0, 0, 0, 0, share_ppm(1, 256)};
    class_window("minimum 1 under a strict flood", active, ppm);

    // Minimum 255 against a strict flood
    minimum = '{0, 0, 255, 0, 0, 0, 0, 0};
    active  = '{1, 0, 1, 0, 0, 0, 0, 0};
    set_classes(8'b0000_0001, minimum);
    ppm = '{share_ppm(1, 256), 0, share_ppm(255, 256), 0, 0, 0, 0, 0};
    class_window("minimum 255 under a strict flood", active, ppm);

    // Minimums of 0 give every weighted class the weight 1
    minimum = '{0, 0, 0, 0, 0, 0, 0, 0};
    active  = '{1, 1, 1, 1, 1, 1, 1, 1};
    set_classes('0, minimum);
    for (int cls = 0; cls < NUM_CLASSES; cls++) ppm[cls] = share_ppm(1, NUM_CLASSES);
    class_window("weighted, minimums 0", active, ppm);

    // Minimum 1 and 255 weighted, 0 strict
    minimum = '{1, 255, 0, 0, 0, 0, 0, 0};
    active  = '{1, 1, 1, 0, 0, 0, 0, 0};
    set_classes(8'b0000_0100, minimum);
    ppm = '{share_ppm(1, 256), share_ppm(255, 256), 0, 0, 0, 0, 0, 0};
    class_window("minimums 1 and 255 over a strict class", active, ppm);
  endtask

  task automatic run_class_oversubscribed();
    int unsigned minimum[NUM_CLASSES] = '{0, 0, 200, 0, 0, 100, 0, 50};
    bit          active [NUM_CLASSES] = '{1, 0, 1, 0, 0, 1, 0, 1};
    int          ppm    [NUM_CLASSES];
    mode <= MODE_PORT;
    open_credit();
    set_classes(8'b0000_0001, minimum);
    ppm = '{0, 0, share_ppm(200, 256), 0, 0, share_ppm(56, 256), 0, 0};
    owed_ceiling_hits = 0;
    class_window("minimums summing to 350", active, ppm);
    if (owed_ceiling_hits == 0) fail("owed service never reached its ceiling");
    // The ceiling bounds how long class 7 keeps its lead once the minimums fit again
    minimum = '{0, 0, 100, 0, 0, 50, 0, 50};
    set_classes(8'b0000_0001, minimum);
    ppm = '{
        share_ppm(56, 256),
        0,
        share_ppm(100, 256),
        0,
        0,
        share_ppm(50, 256),
        0,
        share_ppm(50, 256)
    };
    class_window("minimums summing to 200 after 350", active, ppm);
  endtask

  // A class held behind its oversubscribed minimum gets minimum 0: it is not behind after the
  // commit, and its M is cut to zero in the phase 0 after the settings change
  task automatic run_class_minimum_zero();
    int unsigned minimum[NUM_CLASSES] = '{0, 255, 0, 200, 0, 0, 0, 0};
    bit          active [NUM_CLASSES] = '{0, 1, 0, 1, 0, 1, 0, 0};
    int          ppm    [NUM_CLASSES];
    mode <= MODE_PORT;
    open_credit();
    set_classes(8'b0010_0000, minimum);
    flood_classes(active);
    owed_ceiling_hits = 0;
    wait_slots(300);
    if (owed_ceiling_hits == 0) fail("class 3 never held at the ceiling of M");
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      $display("destination %0d: M of class 3 is %0d before the commit", dest, model_owed[dest][3]);
    end
    if (model_owed[0][3] <= 0) fail("class 3 not behind before the commit");

    // Minimum 0 for class 3, then strict for class 1
    minimum[3] = 0;
    next_class_min_bw[3] = 8'(minimum[3]);
    wait_slots(1);
    open_window();
    wait_slots(400);
    $display("class 3 at minimum 0: %0d behind picks, %0d picks", behind_count[3], class_count[3]);
    if (behind_count[3] != 0) fail("class 3 picked as behind after its minimum went to 0");
    next_class_mode = 8'b0010_0010;
    wait_slots(1);
    open_window();
    wait_slots(400);
    $display("class 1 strict: %0d behind picks, %0d picks", behind_count[1], class_count[1]);
    ppm = '{0, share_ppm(256, 256), 0, 0, 0, 0, 0, 0};
    check_class_shares("minimum 0 and a strict class after a commit", ppm, 400);
  endtask

  // Random class settings committed in mid-traffic on every destination
  task automatic run_class_commit();
    int unsigned minimum[NUM_CLASSES];
    logic [NUM_CLASSES-1:0] strict;
    int unsigned choices[6] = '{0, 0, 1, 5, 20, 40};
    mode <= MODE_SUBPORT;
    for (int row = 0; row < NUM_INPUTS; row++) weight[row] <= WEIGHT_W'(1 + $urandom_range(254));
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 2 + $urandom_range(6);
      free_percent[area] = 50 + $urandom_range(50);
    end
    realign_permille = (test_name == "class_commit_realign") ? 3 : 0;
    open_window();
    for (int round = 0; round < 24; round++) begin
      if (round % 4 == 0) begin
        clear_traffic();
        for (int pick = 0; pick < 48; pick++) begin
          feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] =
              ($urandom_range(2) == 0) ? FeedSaturate : byte'(5 + $urandom_range(40));
        end
      end
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        minimum[cls] = ($urandom_range(7) == 0) ? 255 : choices[$urandom_range(5)];
      end
      strict = (round % 3 == 0) ? '0 : NUM_CLASSES'($urandom() & $urandom());
      next_class_mode = strict;
      for (int cls = 0; cls < NUM_CLASSES; cls++) next_class_min_bw[cls] = 8'(minimum[cls]);
      if (round == 13 || round == 18) begin
        @(posedge clk iff phase_index == SLOT_CYCLES - 1);
        mode <= (round == 13) ? MODE_PORT : MODE_SUBPORT;
      end
      if (round == 20 && realign_permille != 0) begin
        $display("reset in mid-traffic at slot %0d", slot);
        reset_dut(1'b0);
      end
      wait_slots(50 + $urandom_range(350));
    end
    $display(
        "class settings committed 24 times: %0d busy, steps %0d behind, %0d strict, %0d weighted",
        busy_slots, step_count[1], step_count[2], step_count[3]);
    if (step_count[1] == 0 || step_count[2] == 0 || step_count[3] == 0) begin
      fail("a step of the class pick was never taken");
    end
    if (realign_permille != 0) check_strobes();
  endtask

  // Flush: egress credit ignored and every decision discarded
  task automatic run_flush();
    int unsigned sent_before[NUM_AREAS];
    int unsigned left;
    int unsigned minimum[NUM_CLASSES] = '{0, 10, 0, 40, 0, 0, 100, 0};
    mode <= MODE_SUBPORT;
    set_classes(8'b0000_0011, minimum);
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 3;
      free_percent[area] = 0;
    end
    for (int pick = 0; pick < 60; pick++) begin
      feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] =
          byte'(1 + $urandom_range(3));
    end
    wait_slots(400);
    clear_traffic();
    for (int area = 0; area < NUM_AREAS; area++) sent_before[area] = outstanding[area];
    left = 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) left += queue_count[row][queue];
    end
    $display("credit used up with %0d cells queued", left);
    if (left == 0) fail("no cells queued before the flush");

    // Drain under flush
    next_flush = 1'b1;
    wait_slots(2);
    open_window();
    discard_count = 0;
    wait_slots(left + 20);
    next_flush = 1'b0;
    wait_slots(2);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) begin
        if (queue_count[row][queue] != 0) fail("queue not empty after the flush");
      end
    end
    for (int area = 0; area < NUM_AREAS; area++) begin
      if (outstanding[area] != sent_before[area]) fail("a discarded decision used egress credit");
    end
    $display("flush: %0d cells discarded in %0d busy slots", discard_count, busy_slots);
    if (discard_count == 0 || discard_count > left) fail("flush discards do not match the queues");

    // Flush toggled in mid-traffic, with credit coming back
    for (int area = 0; area < NUM_AREAS; area++) free_percent[area] = 40;
    realign_permille = 2;
    for (int round = 0; round < 12; round++) begin
      clear_traffic();
      for (int pick = 0; pick < 40; pick++) begin
        feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] = ($urandom_range(3) == 0) ?
            FeedSaturate : byte'(1 + $urandom_range(30));
      end
      next_flush = $urandom_range(1);
      wait_slots(100 + $urandom_range(200));
    end
    next_flush = 1'b0;
    realign_permille = 0;
    wait_slots(2);
    $display("flush toggled: %0d discarded in total", discard_count);
    check_strobes();
  endtask

  // Plane switch-over: the drained bit beside arrivals, departures, fences, credit holds and a
  // flush. The model in rdg_oarb_drained_model.svh checks the bit in every clock; the steps
  // below add the outcome each one must reach.
  task automatic check_drained(string label, bit expected);
    if (drained !== expected) begin
      fail($sformatf("%s: drained %b, expected %b", label, drained, expected));
    end
  endtask

  // Returns in phase 6, so that credit limits changed now apply from the next phase 0 sample
  // for the arbiter and for the decision check alike.
  task automatic to_phase6();
    do @(posedge clk); while (!(aligned && phase_index == 5));
  endtask

  task automatic run_drained();
    int unsigned row;
    int unsigned other;
    mode <= MODE_SUBPORT;
    open_credit();
    row = $urandom_range(NUM_INPUTS - 1);
    other = (row + 1) % NUM_INPUTS;

    // Empty column, every input left, then none
    all_left_percent = 100;
    wait_slots(3);
    check_drained("empty column, all left", 1'b1);
    all_left_percent = 0;
    wait_slots(2);
    check_drained("empty column, not all left", 1'b0);

    // One arrival: the slot that serves it is not drained, the one after is again
    all_left_percent = 100;
    wait_slots(2);
    feed[row][queue_of(1, 2)] = 100;
    wait_slots(1);
    feed[row][queue_of(1, 2)] = 0;
    wait_slots(1);
    @(posedge clk);
    check_drained("slot of the departure", 1'b0);
    wait_slots(1);
    @(posedge clk);
    check_drained("slot after the departure", 1'b1);

    // Cells on a fenced row do not count, and they count again when the fence goes
    fence[row] <= 1'b1;
    feed[row][queue_of(McDest, 4)] = 100;
    feed[row][queue_of(0, 0)] = 100;
    wait_slots(3);
    feed[row][queue_of(McDest, 4)] = 0;
    feed[row][queue_of(0, 0)] = 0;
    wait_slots(3);
    check_drained("cells on a fenced row only", 1'b1);

    // No egress credit: the cells hold the column busy without a decision
    to_phase6();
    for (int area = 0; area < NUM_AREAS; area++) limit[area] = 0;
    fence[row] <= 1'b0;
    feed[other][queue_of(2, 7)] = 100;
    wait_slots(2);
    feed[other][queue_of(2, 7)] = 0;
    wait_slots(4);
    check_drained("cells held back by credit", 1'b0);

    // A flush discards them all, and the column drains
    next_flush = 1'b1;
    wait_slots(12);
    check_drained("column emptied by a flush", 1'b1);
    next_flush = 1'b0;
    to_phase6();
    open_credit();
    wait_slots(2);

    // Random arrivals and departures, fences, credit and all_left, with stretched slots
    all_left_percent = 70;
    fence_percent = 5;
    realign_permille = 3;
    for (int round = 0; round < 20; round++) begin
      clear_traffic();
      for (int pick = 0; pick < 4; pick++) begin
        feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] =
            byte'($urandom_range(25));
      end
      to_phase6();
      for (int area = 0; area < NUM_AREAS; area++) begin
        limit[area] = $urandom_range(3);
        free_percent[area] = 20 + $urandom_range(60);
      end
      wait_slots(150);
    end
    clear_traffic();
    to_phase6();
    open_credit();
    fence_percent = 0;
    realign_permille = 0;
    fence <= '0;
    wait_slots(40);
    check_strobes();
    if (drained_slots == 0 || drained_blocked == 0 || drained_fenced == 0 || busy_held == 0 ||
        busy_decided == 0) begin
      fail("a drained outcome was never seen");
    end
  endtask

  // Crosspoint contexts
  // Row shares of one context over the window, within 2% of the weights or one cell
  function automatic void check_context_rows(string label, int unsigned dest, int unsigned cls,
                                             int unsigned programmed[NUM_INPUTS],
                                             bit selected[NUM_INPUTS]);
    int unsigned total;
    real         ideal;
    total = 0;
    for (int row = 0; row < NUM_INPUTS; row++) if (selected[row]) total += programmed[row];
    $display("%s: %0d decisions of destination %0d class %0d", label,
             context_decisions[dest][cls], dest, cls);
    $display("row  weight  ideal  served  longest_wait");
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (!selected[row]) continue;
      ideal = real'(context_decisions[dest][cls]) * programmed[row] / total;
      $display("%3d  %6d  %5.1f  %6d  %12d", row, programmed[row], ideal,
               context_row_count[dest][cls][row], context_row_longest[dest][cls][row]);
      if ((context_row_count[dest][cls][row] > ideal ? context_row_count[dest][cls][row] - ideal :
           ideal - context_row_count[dest][cls][row]) > ((0.02 * ideal > 1.0) ? 0.02 * ideal : 1.0)) begin
        fail($sformatf("%s: row %0d got %0d decisions of its class, expected %.1f", label, row,
                       context_row_count[dest][cls][row], ideal));
      end
    end
  endfunction

  // A strict class in a fixed rotation against a weighted class with a minimum on the same rows.
  // With one set of values per destination, the class-3 picks fell on one row every time.
  task automatic run_class_rotation();
    int unsigned minimum   [NUM_CLASSES] = '{0, 0, 0, 64, 0, 0, 0, 0};
    int unsigned programmed[NUM_INPUTS];
    bit          selected  [NUM_INPUTS];
    int unsigned bound;
    mode <= MODE_PORT;
    open_credit();
    set_classes(8'b0000_0001, minimum);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      programmed[row] = 1;
      selected[row] = row < 4;
      if (row < 4) begin
        feed[row][queue_of(0, 0)] = FeedSaturate;
        feed[row][queue_of(0, 3)] = FeedSaturate;
      end
    end
    wait_slots(100);
    open_window();
    wait_slots(8000);
    check_context_rows("strict class 0 against class 3", 0, 3, programmed, selected);
    check_context_rows("strict class 0 against class 3", 0, 0, programmed, selected);
    if (class_count[3] < 1950 || class_count[3] > 2050) begin
      fail($sformatf("class 3 got %0d of 8,000 decisions, expected 2,000", class_count[3]));
    end

    // The wait bound of the specification for four rows of weight 1: 4 + 2 * 3 * 4
    bound = 4 + 2 * 3 * 4;
    for (int row = 0; row < 4; row++) begin
      if (context_row_longest[0][3][row] > bound) begin
        fail($sformatf("row %0d of class 3 waited %0d decisions of its class, bound %0d", row,
                       context_row_longest[0][3][row], bound));
      end
    end
  endtask

  // Weights 1, 2, 254 and 255 in one class, beside the same rows at other weights in another
  task automatic run_weight_extremes();
    int unsigned programmed[NUM_INPUTS];
    bit          selected  [NUM_INPUTS];
    int unsigned minimum   [NUM_CLASSES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int unsigned extremes  [4] = '{1, 2, 254, 255};
    mode <= MODE_PORT;
    open_credit();
    set_classes('0, minimum);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      programmed[row] = (row < 4) ? extremes[row] : 1;
      selected[row] = row < 4;
      weight[row] <= WEIGHT_W'(programmed[row]);
      if (row < 4) begin
        feed[row][queue_of(0, 5)] = FeedSaturate;
        feed[row][queue_of(0, 6)] = FeedSaturate;
      end
    end
    feed[4][queue_of(0, 6)] = FeedSaturate;
    open_window();
    wait_slots(2 * 10 * 512);
    check_context_rows("weights 1, 2, 254, 255", 0, 5, programmed, selected);
    selected[4] = 1'b1;
    check_context_rows("same rows and row 4 at weight 1", 0, 6, programmed, selected);
  endtask

  // Weight commits, flushes, clears and class changes in the middle of random traffic
  task automatic run_commit_clear();
    int unsigned minimum[NUM_CLASSES];
    mode <= MODE_SUBPORT;
    for (int pick = 0; pick < 120; pick++) begin
      feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] =
          byte'(5 + $urandom_range(60));
    end
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 8;
      free_percent[area] = 70;
    end
    realign_permille = 5;
    for (int round = 0; round < 12; round++) begin
      wait_slots(150 + $urandom_range(100));
      @(posedge clk iff phase_index == SLOT_CYCLES - 1);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        weight[row] <= WEIGHT_W'($urandom_range(3) == 0 ? MaxWeight : 1 + $urandom_range(MaxWeight - 1));
      end
      if (round % 3 == 1) next_clear = 1'b1;
      if (round % 4 == 2) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) minimum[cls] = $urandom_range(40);
        set_classes(NUM_CLASSES'($urandom), minimum);
      end
      if (round % 5 == 3) begin
        next_flush = 1'b1;
        wait_slots(20);
        next_flush = 1'b0;
      end
    end
    realign_permille = 0;
    $display("commits and clears in traffic: %0d discarded", discard_count);
    check_strobes();
  endtask

  // A stuck bit in the word of one context: every row of that context keeps being served
  task automatic run_context_stuck();
    int unsigned programmed[NUM_INPUTS];
    bit          selected  [NUM_INPUTS];
    int unsigned minimum   [NUM_CLASSES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    mode <= MODE_SUBPORT;
    open_credit();
    set_classes('0, minimum);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      programmed[row] = (row % 4 == 0) ? MaxWeight : 1 + row;
      selected[row] = 1'b1;
      weight[row] <= WEIGHT_W'(programmed[row]);
      feed[row][queue_of(StuckDest, StuckClass)] = FeedSaturate;
      feed[row][queue_of(StuckDest, 0)] = FeedSaturate;
    end
    for (int value = 1; value >= 0; value--) begin
      int unsigned errors_before;
      stuck_value = 1'(value);
      stuck_bit = StuckBit;
      wait_slots(50);
      open_window();
      errors_before = parity_events;
      wait_slots(8 * NUM_INPUTS * 40);
      $display("bit %0d of the word stuck at %0d: %0d parity errors, %0d decisions of the context",
               StuckBit, value, parity_events, context_decisions[StuckDest][StuckClass]);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        $display("  row %0d weight %0d served %0d longest wait %0d", row, programmed[row],
                 context_row_count[StuckDest][StuckClass][row],
                 context_row_longest[StuckDest][StuckClass][row]);
      end
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (context_row_count[StuckDest][StuckClass][row] == 0) begin
          fail($sformatf("row %0d of the stuck context never served", row));
        end
      end
      if (parity_events == errors_before) begin
        fail($sformatf("bit stuck at %0d raised no parity error", value));
      end
    end

    if (context_decisions[StuckDest][StuckClass] == 0) fail("stuck context not decided");
    stuck_bit = -1;
  endtask

  // Injection into the next context write, within the word and beyond it
  task automatic run_context_inject();
    int unsigned armings;
    mode <= MODE_SUBPORT;
    open_credit();
    for (int pick = 0; pick < 100; pick++) begin
      feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] =
          byte'(10 + $urandom_range(80));
    end
    wait_slots(100);
    armings = 0;
    for (int round = 0; round < 40; round++) begin
      // The bit field reaches bit 255, beyond the word only at the smaller sizes
      if (round % 8 == 7 && WordBits < 256) begin
        inject_bit = WordBits + $urandom_range(255 - WordBits);
      end else begin
        inject_bit = $urandom_range(((WordBits < 256) ? WordBits : 256) - 1);
      end
      inject_armed = 1'b1;
      armings++;
      while (inject_armed) @(posedge clk);
      wait_slots(5 + $urandom_range(30));
    end
    wait_slots(20);
    $display("%0d injections done of %0d, %0d parity errors seen", inject_dones, armings,
             parity_events);
    if (inject_dones != armings) fail("injection not done once per arming");
    if (parity_events == 0) fail("no injection raised a parity error");
  endtask

  // Every queue saturated in sub-port mode, every class weighted alike, equal weights
  task automatic run_subport_saturated();
    int unsigned programmed[NUM_INPUTS];
    bit          selected  [NUM_INPUTS];
    int unsigned minimum   [NUM_CLASSES] = '{8, 8, 8, 8, 8, 8, 8, 8};
    mode <= MODE_SUBPORT;
    open_credit();
    set_classes('0, minimum);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      programmed[row] = 1;
      selected[row] = 1'b1;
      for (int queue = 0; queue < XP_QUEUES; queue++) feed[row][queue] = FeedSaturate;
    end
    wait_slots(2);
    open_window();
    wait_slots(10_000);
    check_shares(programmed, selected, 10_000);
  endtask

  // Contention
  // Contention settings of the output, applied at the next slot boundary. The backlog
  // thresholds and the class mask are not the arbiter's, so they take random values.
  function automatic void set_contention(int unsigned threshold);
    next_mark_cfg = '{
        contention: MARK_THRESHOLD_W'(threshold),
        uc_backlog: MARK_THRESHOLD_W'($urandom),
        mc_backlog: MARK_THRESHOLD_W'($urandom),
        class_mask: NUM_CLASSES'($urandom)
    };
  endfunction

  // Contended decisions of one fixed threshold over a window: none, every one, or not checked
  typedef enum {
    CONTENDED_NONE,
    CONTENDED_ALL,
    CONTENDED_SOME
  } contended_share_e;

  task automatic mark_window(string label, int unsigned threshold, int unsigned slots,
                             contended_share_e share);
    set_contention(threshold);
    wait_slots(2);
    open_window();
    contended_count = 0;
    wait_slots(slots);
    window_open = 0;
    $display("%s, threshold %0d: %0d contended of %0d decisions", label, threshold,
             contended_count, busy_slots);
    if (busy_slots == 0) fail($sformatf("%s: no decision", label));
    if ((share == CONTENDED_NONE && contended_count != 0) ||
        (share == CONTENDED_ALL && contended_count != busy_slots)) begin
      fail($sformatf("%s, threshold %0d: %0d contended of %0d decisions, expected %s", label,
                     threshold, contended_count, busy_slots,
                     (share == CONTENDED_NONE) ? "none" : "every one"));
    end
  endtask

  function automatic int unsigned queued_cells();
    int unsigned cells = 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) cells += queue_count[row][queue];
    end
    return cells;
  endfunction

  // A few hot queues, each fed by a random set of rows at random rates
  function automatic void hot_traffic(int unsigned queues);
    int unsigned dest;
    int unsigned cls;
    int unsigned rows;
    clear_traffic();
    for (int pick = 0; pick < queues; pick++) begin
      dest = $urandom_range(NUM_AREAS - 1);
      cls = $urandom_range(NUM_CLASSES - 1);
      rows = 1 + $urandom_range(NUM_INPUTS - 1);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if ($urandom_range(NUM_INPUTS - 1) < rows) begin
          feed[row][queue_of(dest, cls)] = ($urandom_range(2) == 0) ? FeedSaturate :
              byte'(5 + $urandom_range(60));
        end
      end
    end
  endfunction

  task automatic run_mark();
    int unsigned hot_rows;
    int unsigned low_rows;
    int unsigned choice;
    int unsigned threshold;
    int unsigned minimum[NUM_CLASSES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    mode <= MODE_SUBPORT;
    open_credit();
    set_classes('0, minimum);

    // One saturated queue on a fixed set of rows: the count is that set at every sample
    hot_rows = NUM_INPUTS / 2 + 1;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (row < hot_rows) feed[(row + 3) % NUM_INPUTS][queue_of(1, 4)] = FeedSaturate;
    end
    wait_slots(4);
    mark_window("one queue", 0, 100, CONTENDED_NONE);
    mark_window("one queue", 1, 100, CONTENDED_ALL);
    mark_window("one queue", hot_rows - 1, 100, CONTENDED_ALL);
    mark_window("one queue", hot_rows, 100, CONTENDED_ALL);
    mark_window("one queue", hot_rows + 1, 100, CONTENDED_NONE);
    mark_window("one queue", NUM_INPUTS, 100, CONTENDED_NONE);

    // Every row: the count reaches NUM_INPUTS and never a threshold above it
    for (int row = 0; row < NUM_INPUTS; row++) feed[row][queue_of(1, 4)] = FeedSaturate;
    wait_slots(4);
    mark_window("every row", NUM_INPUTS, 100, CONTENDED_ALL);
    mark_window("every row", NUM_INPUTS + 1, 100, CONTENDED_NONE);
    mark_window("every row", 255, 100, CONTENDED_NONE);

    // Two classes and multicast beside each other, each counted on its own rows, once the queues
    // of the last window have drained
    clear_traffic();
    wait_slots(1);
    for (int waited = 0; waited < 4 * NUM_INPUTS * SaturateLevel && queued_cells() != 0; waited++) begin
      wait_slots(1);
    end
    if (queued_cells() != 0) fail("queues not drained after the feed stopped");
    low_rows = 2;
    for (int row = 0; row < hot_rows; row++) feed[row][queue_of(0, 2)] = FeedSaturate;
    for (int row = 0; row < low_rows; row++) feed[NUM_INPUTS - 1 - row][queue_of(0, 5)] = FeedSaturate;
    for (int row = 0; row <= low_rows; row++) feed[2 * row + 1][queue_of(McDest, 6)] = FeedSaturate;
    wait_slots(8);
    mark_window("classes 2 and 5 and multicast", low_rows + 1, 400, CONTENDED_SOME);
    if (contended_count != busy_slots - class_count[5] || class_count[5] == 0 ||
        dest_count[McDest] == 0) begin
      fail($sformatf("threshold %0d: %0d contended of %0d decisions, %0d of them of class 5",
                     low_rows + 1, contended_count, busy_slots, class_count[5]));
    end

    // Random thresholds changed at slot boundaries over random traffic, fences and strobes
    fence_percent = 20;
    realign_permille = 2;
    open_window();
    for (int round = 0; round < 40; round++) begin
      if (round % 5 == 0) hot_traffic(2 + $urandom_range(3));
      if (round == 27) next_flush = 1'b1;
      if (round == 29) next_flush = 1'b0;
      for (int change = 0; change < 10; change++) begin
        choice = $urandom_range(7);
        case (choice)
          0: threshold = 0;
          1: threshold = 1;
          2: threshold = 2 + $urandom_range(2);
          3: threshold = NUM_INPUTS;
          4: threshold = NUM_INPUTS + 1 + $urandom_range(255 - NUM_INPUTS - 1);
          default: threshold = 1 + $urandom_range(NUM_INPUTS - 1);
        endcase
        set_contention(threshold);
        wait_slots(1 + $urandom_range(6));
      end
    end
    window_open = 0;
    fence_percent = 0;
    realign_permille = 0;
    fence <= '0;
    set_contention(0);
    wait_slots(4);
    $display("contention: %0d contended decisions, %0d at the threshold, %0d one below it",
             contended_count, mark_at_threshold, mark_below_threshold);
    $display("contention: %0d of two rows or more with the threshold at 0, %0d above NUM_INPUTS",
             mark_off_contended, mark_above_inputs);
    $display("contention: %0d flush discards contended, %0d changes of the settings",
             mark_discards, mark_changes);
    if (mark_at_threshold == 0 || mark_below_threshold == 0 || mark_off_contended == 0 ||
        mark_above_inputs == 0 || contended_count == 0 || mark_discards == 0) begin
      fail("a case of the contention compare was never reached");
    end
    check_strobes();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_subport";
    $display("test %s, %0d inputs", test_name, NUM_INPUTS);
    slot = 0;
    cycles = 0;
    watchdog_cycles = WatchdogCycles;
    phase_index = 0;
    window_open = 0;
    masked_slots = 0;
    fence_percent = 0;
    realign_permille = 0;
    realigns = 0;
    rst_n = 1'b0;
    aligned = 1'b0;
    output_enable = 1'b1;
    mode = MODE_SUBPORT;
    fence = '0;
    class_mode = '1;
    class_min_bw = '0;
    flush = 1'b0;
    mark_cfg = '0;
    clear = 1'b0;
    next_clear = 1'b0;
    inject = '0;
    stuck_bit = -1;
    stuck_dest = StuckDest;
    stuck_class = StuckClass;
    stuck_value = 1'b1;
    inject_armed = 1'b0;
    inject_bit = 0;
    parity_events = 0;
    inject_dones = 0;
    next_class_mode = '1;
    next_class_min_bw = '0;
    next_flush = 1'b0;
    next_mark_cfg = '0;
    expected_count = 0;
    contended_count = 0;
    mark_at_threshold = 0;
    mark_below_threshold = 0;
    mark_off_contended = 0;
    mark_above_inputs = 0;
    mark_discards = 0;
    mark_changes = 0;
    discard_count = 0;
    owed_ceiling_hits = 0;
    for (int row = 0; row < NUM_INPUTS; row++) watched_row[row] = 1'b0;
    window_decisions = 0;
    first_watched = -1;
    model_step = 0;
    model_step_of_decision = 0;
    clear_traffic();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      weight[row] = 8'd1;
      for (int queue = 0; queue < XP_QUEUES; queue++) queue_count[row][queue] = 0;
    end
    for (int area = 0; area < NUM_AREAS; area++) begin
      outstanding[area] = 0;
      limit[area] = 255;
      free_percent[area] = 100;
    end
    nonempty = '0;
    area_credit = '0;
    flags_on = $test$plusargs("share_flags");
    share_flags = '0;
    flags_seen = '0;
    for (int kind = 0; kind < 3; kind++) flag_decisions[kind] = 0;
    reset_dut(1'b1);

    case (test_name)
      "single_queue": run_single_queue();
      "rotation": run_rotation();
      "strict": run_strict();
      "credit": run_credit();
      "fence": run_fence();
      "shares": run_shares();
      "random_port", "random_subport": run_random();
      "class_strict": run_class_strict();
      "class_weighted": run_class_weighted();
      "class_mixed": run_class_mixed();
      "class_minimum": run_class_minimum();
      "class_extremes": run_class_extremes();
      "class_oversubscribed": run_class_oversubscribed();
      "class_commit", "class_commit_realign": run_class_commit();
      "class_minimum_zero": run_class_minimum_zero();
      "weight_commit": run_weight_commit();
      "shrink": run_shrink();
      "flush": run_flush();
      "class_rotation": run_class_rotation();
      "weight_extremes": run_weight_extremes();
      "commit_clear": run_commit_clear();
      "context_stuck": run_context_stuck();
      "context_inject": run_context_inject();
      "subport_saturated": run_subport_saturated();
      "mark": run_mark();
      "drained": run_drained();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    report_drained();

    // Random flags: unicast decisions with lend, with take and with neither
    if (flags_on) begin
      $display("sharing flags: %0d unicast decisions with lend, %0d with take, %0d with neither",
               flag_decisions[1], flag_decisions[2], flag_decisions[0]);
      if (flag_decisions[0] == 0 || flag_decisions[1] == 0 || flag_decisions[2] == 0) begin
        fail("the random flags missed a kind of decision");
      end
    end

    report_result();
    $finish;
  end

  // Proof property as a concurrent assertion, one copy per context and row
  for (genvar index = 0; index < rdg_oarb_pkg::NUM_CONTEXTS; index++) begin : g_props
    for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_row
      rdg_oarb_props u_props (
          .clk_i           (clk),
          .rst_ni          (rst_n),
          .phase_i         (phase),
          .aligned_i       (aligned),
          .subport_mode_i  (mode),
          .nonempty_i      (nonempty),
          .fence_i         (fence),
          .area_credit_i   (area_credit),
          .weight_i        (weight),
          .flush_i         (flush),
          .clear_i         (clear_now),
          .context_parity_i(context_parity),
          .decision_i      (decision),
          .track_row_i     (INPUT_W'(row)),
          .track_dest_i    (rdg_oarb_pkg::DEST_W'(index / NUM_CLASSES)),
          .track_class_i   (CLASS_W'(index % NUM_CLASSES))
      );
    end
  end

endmodule
