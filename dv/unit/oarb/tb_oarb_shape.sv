// Output arbiter with rate shaping against a bucket and turn model written from the specification

module tb_oarb_shape;

  import rdg_pkg::*;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned NumDests = NUM_SUBPORTS + 1;
  localparam int unsigned Turns = 2 * NUM_SUBPORTS;
  localparam longint Cell = longint'(1) << TOKEN_FRAC_W;
  localparam int unsigned TopRate = SHAPE_RATE_MAX;
  localparam int unsigned MaxDepth = 255;
  localparam int unsigned DrainLimit = 2000;

  // Window lengths in slots
  // A bucket of rate 0 or 1 needs 65,536 slots of refill for the cell after its first D, so
  // the slow window holds exactly D + 1 cells of every such bucket.
  localparam int unsigned RateWindow = 1500;
  localparam int unsigned SlowWindow = 66_000;
  localparam int unsigned Depth1Window = 10_000;
  localparam int unsigned TopRateWindow = 200_000;
  localparam int unsigned TurnWindow = 10_000;
  localparam int unsigned OffWindow = 1000;

  `include "rdg_oarb_drive.svh"

  shape_cfg_t [NUM_BUCKETS-1:0]                shape;
  logic                                        shaped;
  logic                                        inject_done;
  logic                                        context_parity;
  pick_t                                       pick;
  decision_t                                   decision;

  // Settings that take effect at the next slot boundary, as a commit or the drain sequencer does
  shape_cfg_t [NUM_BUCKETS-1:0]                next_shape;
  port_mode_e                                  next_mode;
  logic                                        next_flush;
  logic                                        next_enable;

  rdg_oarb dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .aligned_i       (aligned),
      .output_enable_i (output_enable),
      .subport_mode_i  (mode),
      .nonempty_i      (nonempty),
      .fence_i         (fence),
      .area_credit_i   (area_credit),
      .weight_i        (weight),
      .class_mode_i    (class_mode),
      .class_min_bw_i  (class_min_bw),
      .flush_i         (flush),
      .clear_i         (1'b0),
      .inject_i        ('0),
      .shape_i         (shape),
      .mark_cfg_i      (mark_cfg),
      .share_flags_i   ('0),
      .all_left_i      (all_left),
      .inject_done_o   (inject_done),
      .context_parity_o(context_parity),
      .shaped_o        (shaped),
      .pick_o          (pick),
      .decision_o      (decision),
      .bank_decision_o (),
      .drained_o       (drained)
  );

  `include "rdg_oarb_drained_model.svh"

  // Bucket properties on every shaper, and our own buckets on the arbiter's ports
  bind rdg_oarb_shaper rdg_oarb_shaper_props u_shaper_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .aligned_i     (aligned_i),
      .subport_mode_i(subport_mode_i),
      .cfg_i         (cfg_i),
      .decision_i    (decision_i),
      .conform_i     (conform_o),
      .tokens_i      (tokens_o)
  );

  rdg_oarb_shaper_props #(
      .Observed(1'b0)
  ) u_port_props (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .aligned_i     (aligned),
      .subport_mode_i(mode),
      .cfg_i         (shape),
      .decision_i    (decision),
      .conform_i     ('0),
      .tokens_i      ('0)
  );

  // Bucket and turn model
  longint       bucket_count [NUM_BUCKETS];
  bit           bucket_flag  [NUM_BUCKETS];
  bit           sample_conform[NUM_BUCKETS];
  bit           sample_eligible[NUM_INPUTS][XP_QUEUES];
  int unsigned  model_turn;
  bit           expected_valid;
  int unsigned  expected_dest;
  bit           expected_discard;
  bit           expected_shaped;
  int unsigned  shaped_in_slot;
  bit           decision_pending;

  // Window of a measurement
  bit           window_armed;
  bit           window_open;
  int unsigned  window_length;
  int unsigned  window_slots;
  int unsigned  window_updates;
  int unsigned  busy_slots;
  int unsigned  idle_slots;
  int unsigned  discard_count;
  int unsigned  dut_departures  [NumDests];
  int unsigned  model_departures[NumDests];
  int unsigned  bucket_charges  [NUM_BUCKETS];
  longint       bucket_start    [NUM_BUCKETS];
  bit           bucket_steady   [NUM_BUCKETS];
  shape_cfg_t   window_shape    [NUM_BUCKETS];
  int unsigned  dut_shaped_slots;
  int unsigned  model_shaped_slots;
  int unsigned  shaped_phase_seen;

  // Run state
  int unsigned  total_shaped;
  int unsigned  total_discards;
  int unsigned  mode_changes;

  // Areas and buckets of a destination
  function automatic int unsigned dest_of_queue(int unsigned queue);
    return (queue >= UC_QUEUES) ? McDest : queue / NUM_CLASSES;
  endfunction

  function automatic int unsigned dest_of_decision(decision_t value);
    return (value.cell_type == CELL_MULTICAST) ? McDest : 32'(value.subport);
  endfunction

  function automatic bit dest_exists(int unsigned dest);
    return dest == 0 || dest == McDest || mode == MODE_SUBPORT;
  endfunction

  function automatic bit charged_to(int unsigned bucket, bit valid, bit discard, int unsigned dest);
    if (!valid || discard) return 1'b0;
    if (bucket == PORT_BUCKET) return 1'b1;
    return mode == MODE_SUBPORT && dest != McDest && dest + 1 == bucket;
  endfunction

  // Bucket arithmetic
  function automatic longint rate_of(shape_cfg_t cfg);
    return (cfg.rate == '0) ? 1 : longint'(cfg.rate);
  endfunction

  function automatic longint depth_of(shape_cfg_t cfg);
    return (cfg.depth == '0) ? 1 : longint'(cfg.depth);
  endfunction

  function automatic longint held_tokens(int unsigned bucket);
    return bucket_flag[bucket] ? bucket_count[bucket] : depth_of(shape[bucket]) * Cell;
  endfunction

  function automatic bit conforms(int unsigned bucket);
    return !shape[bucket].enable || held_tokens(bucket) >= Cell;
  endfunction

  function automatic void bucket_update(bit valid, bit discard, int unsigned dest);
    longint count;
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      if (!shape[bucket].enable) begin
        bucket_flag[bucket] = 1'b0;
        continue;
      end
      count = held_tokens(bucket);
      if (charged_to(bucket, valid, discard, dest)) count -= Cell;
      if (count < 0) fail($sformatf("model charged bucket %0d below zero", bucket));
      if (count > depth_of(shape[bucket]) * Cell) count = depth_of(shape[bucket]) * Cell;
      bucket_count[bucket] = count + rate_of(shape[bucket]);
      bucket_flag[bucket] = 1'b1;
    end
  endfunction

  // Cells of one backlogged destination alone on the output, its bucket enabled at the first
  // slot: D cells, then one whenever the refills since the first slot cover another
  function automatic longint lone_departures(longint rate, longint depth, longint slots);
    longint cells;
    cells = (Cell * (depth - 1) + (slots - 1) * rate) / Cell + 1;
    return (cells < slots) ? cells : slots;
  endfunction

  // Phase 0 sample: open destinations and the turn rule
  function automatic void model_decide();
    bit backlog[NumDests];
    bit open[NumDests];
    bit reachable;
    bit any_backlog;

    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      sample_conform[bucket] = conforms(bucket);
    end
    any_backlog = 1'b0;
    for (int unsigned dest = 0; dest < NumDests; dest++) begin
      reachable = output_enable && dest_exists(dest) && (area_credit[dest] || flush);
      backlog[dest] = 1'b0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int row = 0; row < NUM_INPUTS; row++) begin
          sample_eligible[row][queue_of(dest, cls)] = reachable && !fence[row] &&
              nonempty[row][queue_of(dest, cls)];
          backlog[dest] |= sample_eligible[row][queue_of(dest, cls)];
        end
      end
      open[dest] = backlog[dest] && (flush || (sample_conform[PORT_BUCKET] &&
          (dest == McDest || mode == MODE_PORT || sample_conform[dest+1])));
      any_backlog |= backlog[dest];
    end

    // One pointer of eight turns for both modes; in port mode every even turn is SP0
    expected_valid = 1'b0;
    for (int unsigned step = 0; step < Turns && !expected_valid; step++) begin
      int unsigned turn;
      int unsigned dest;
      turn = (model_turn + step) % Turns;
      dest = (turn % 2 == 1) ? McDest : (mode == MODE_SUBPORT) ? turn / 2 : 0;
      if (open[dest]) begin
        expected_valid = 1'b1;
        expected_dest = dest;
        model_turn = (turn + 1) % Turns;
      end
    end
    expected_discard = expected_valid && flush;
    expected_shaped = output_enable && !flush && !expected_valid && any_backlog;
  endfunction

  // Decision check, departure and bucket update at the end of phase 4
  function automatic void check_decision();
    int unsigned dest;
    int unsigned queue;
    int unsigned area;
    int unsigned count;

    if (decision.valid !== expected_valid) begin
      fail($sformatf("decision valid %b, model %b (destination %0d)", decision.valid,
                     expected_valid, expected_dest));
    end else if (expected_valid) begin
      dest = dest_of_decision(decision);
      queue = (decision.cell_type == CELL_MULTICAST) ? UC_QUEUES + decision.cls :
          decision.subport * NUM_CLASSES + decision.cls;
      if (dest != expected_dest || decision.discard !== expected_discard ||
          (dest == McDest && decision.subport != '0)) begin
        fail($sformatf("decision type %0d sub-port %0d discard %0d, model destination %0d discard %0d",
                       decision.cell_type, decision.subport, decision.discard, expected_dest,
                       expected_discard));
      end
      if (!sample_eligible[decision.row][queue]) begin
        fail($sformatf("decision names queue %0d of row %0d, not eligible at the sample", queue,
                       decision.row));
      end
      count = 0;
      for (int row = 0; row < NUM_INPUTS; row++) count += sample_eligible[row][queue];
      if (decision.contended !== (mark_cfg.contention != 0 && count >= mark_cfg.contention)) begin
        fail($sformatf("decision contended %b with %0d rows at the sample, threshold %0d",
                       decision.contended, count, mark_cfg.contention));
      end
      for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        if (charged_to(bucket, 1'b1, decision.discard, dest) && !sample_conform[bucket]) begin
          fail($sformatf("decision to destination %0d charged to bucket %0d, which held %0d/65536",
                         dest, bucket, held_tokens(bucket)));
        end
      end

      area = (mode == MODE_PORT && dest != McDest) ? 0 : dest;
      if (queue_count[decision.row][queue] == 0) begin
        fail($sformatf("decision of empty queue %0d of row %0d", queue, decision.row));
      end else begin
        queue_count[decision.row][queue]--;
      end
      if (decision.discard) begin
        total_discards++;
      end else begin
        if (outstanding[area] >= limit[area] && !flush) begin
          fail($sformatf("decision to area %0d without egress credit", area));
        end
        outstanding[area]++;
      end
    end

    // Window counts: the model's and the arbiter's departures kept apart
    if (window_open) begin
      if (expected_valid) model_departures[expected_dest]++;
      if (decision.valid === 1'b1) begin
        dest = dest_of_decision(decision);
        dut_departures[dest]++;
        busy_slots++;
        if (decision.discard) discard_count++;
        for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
          if (charged_to(bucket, 1'b1, decision.discard, dest)) bucket_charges[bucket]++;
        end
      end else begin
        idle_slots++;
      end
    end

    bucket_update(expected_valid, expected_discard, expected_dest);
  endfunction

  // The pick in phase 1 names the destination of the coming decision
  function automatic void check_pick();
    if (pick.valid !== expected_valid) begin
      fail($sformatf("pick valid %b, model %b", pick.valid, expected_valid));
    end else if (expected_valid && (dest_of_decision('{valid: 1'b1, cell_type: pick.cell_type,
                                                      subport: pick.subport, default: '0}) !=
                                    expected_dest)) begin
      fail($sformatf("pick type %0d sub-port %0d, model destination %0d", pick.cell_type,
                     pick.subport, expected_dest));
    end
  endfunction

  // Window start at a phase 0 sample: T' of every bucket and its settings
  function automatic void start_window();
    window_armed = 1'b0;
    window_open = 1'b1;
    window_slots = 0;
    window_updates = 0;
    busy_slots = 0;
    idle_slots = 0;
    discard_count = 0;
    dut_shaped_slots = 0;
    model_shaped_slots = 0;
    for (int unsigned dest = 0; dest < NumDests; dest++) begin
      dut_departures[dest] = 0;
      model_departures[dest] = 0;
    end
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      bucket_charges[bucket] = 0;
      bucket_start[bucket] = held_tokens(bucket);
      bucket_steady[bucket] = shape[bucket].enable;
      window_shape[bucket] = shape[bucket];
    end
  endfunction

  // Held-back check of one sample, when its slot ends
  function automatic void close_sample();
    if (shaped_in_slot != 32'(expected_shaped)) begin
      fail($sformatf("shaped_o high in %0d clocks of the slot, model %0d pulse", shaped_in_slot,
                     expected_shaped));
    end
    if (expected_shaped) total_shaped++;
    if (window_open) begin
      if (shaped_in_slot != 0) dut_shaped_slots++;
      if (expected_shaped) model_shaped_slots++;
    end
    shaped_in_slot = 0;
    expected_shaped = 1'b0;
  endfunction

  // Slot engine
  // Every aligned slot decides and updates the buckets, however long the wait after its phase
  // 7, and nothing is valid in a waiting clock.
  always @(posedge clk) begin
    if (rst_n && aligned) begin
      bit strobe;
      strobe = draw_strobe();

      if (shaped === 1'b1) begin
        shaped_in_slot++;
        shaped_phase_seen = phase_index;
      end else if (shaped !== 1'b0) begin
        fail($sformatf("shaped_o is %b in phase %0d", shaped, phase_index));
      end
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
          if (window_armed) start_window();
          if (window_open) begin
            for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
              if (!shape[bucket].enable || shape[bucket].rate != window_shape[bucket].rate) begin
                bucket_steady[bucket] = 1'b0;
              end
            end
          end
          model_decide();
          decision_pending = 1'b1;
        end
        1: if (decision_pending) check_pick();
        PH_DECISION: begin
          check_decision();
          drive_flags();
          decision_pending = 1'b0;
          expected_valid = 1'b0;
          if (window_open) window_updates++;
        end
        SLOT_CYCLES - 1: begin
          close_sample();
          if (window_open) begin
            window_slots++;
            if (window_slots == window_length) window_open = 1'b0;
          end
          slot_end();
          drive_flags();
          if (next_mode != mode) mode_changes++;
          shape         <= next_shape;
          mode          <= next_mode;
          flush         <= next_flush;
          output_enable <= next_enable;
          slot++;
        end
        default: ;
      endcase
      next_phase(strobe);
    end
    toggle_fences();
  end

  // Helpers of the scenarios
  // Settings written after this take effect at the next slot boundary
  task automatic boundary();
    @(posedge clk iff phase_index == 2);
  endtask

  task automatic open_window(int unsigned length);
    window_length = length;
    window_armed = 1'b1;
  endtask

  task automatic wait_window();
    while (window_armed || window_open) @(posedge clk);
  endtask

  task automatic run_window(int unsigned length);
    boundary();
    open_window(length);
    wait_window();
  endtask

  function automatic shape_cfg_t bucket_cfg(bit enable, int unsigned rate, int unsigned depth);
    shape_cfg_t cfg;
    cfg.enable = enable;
    cfg.rate = SHAPE_RATE_W'(rate);
    cfg.depth = SHAPE_DEPTH_W'(depth);
    return cfg;
  endfunction

  function automatic void shaping_off();
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      next_shape[bucket] = bucket_cfg(1'b0, TopRate, 1);
    end
  endfunction

  function automatic int unsigned queued_cells();
    int unsigned cells = 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) cells += queue_count[row][queue];
    end
    return cells;
  endfunction

  // Feed stopped and buckets off until every queue is empty
  task automatic drain_all();
    int unsigned waited = 0;
    clear_traffic();
    boundary();
    shaping_off();
    next_flush = 1'b0;
    next_enable = 1'b1;
    while (queued_cells() != 0 && waited < DrainLimit) begin
      wait_slots(1);
      waited++;
    end
    if (queued_cells() != 0) fail("queues not empty after the drain");
  endtask

  // Window checks that hold in every test: the model's departures, the held-back slots and the
  // charge bound of the specification on every bucket that stayed enabled at one rate
  function automatic void check_window(string label);
    longint allowed;
    for (int unsigned dest = 0; dest < NumDests; dest++) begin
      if (dut_departures[dest] != model_departures[dest]) begin
        fail($sformatf("%s: destination %0d departed %0d cells, model %0d", label, dest,
                       dut_departures[dest], model_departures[dest]));
      end
    end
    if (dut_shaped_slots != model_shaped_slots) begin
      fail($sformatf("%s: %0d held-back slots, model %0d", label, dut_shaped_slots,
                     model_shaped_slots));
    end
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      if (!bucket_steady[bucket]) continue;
      allowed = (bucket_start[bucket] + longint'(window_updates) * rate_of(window_shape[bucket])) /
          Cell;
      if (bucket_charges[bucket] > allowed) begin
        fail($sformatf("%s: bucket %0d charged %0d cells in %0d slots, at most %0d", label, bucket,
                       bucket_charges[bucket], window_length, allowed));
      end
    end
    $display("%s: %0d slots, %0d busy, %0d held back; SP0 %0d SP1 %0d SP2 %0d SP3 %0d MC %0d",
             label, window_length, busy_slots, dut_shaped_slots, dut_departures[0],
             dut_departures[1], dut_departures[2], dut_departures[3], dut_departures[McDest]);
  endfunction

  function automatic int unsigned window_total();
    int unsigned total = 0;
    for (int unsigned dest = 0; dest < NumDests; dest++) total += dut_departures[dest];
    return total;
  endfunction

  // One saturated queue of a destination, on a row and class of its own
  function automatic void flood(int unsigned dest);
    feed[(3 * dest + 1) % NUM_INPUTS][queue_of(dest, (dest + 2) % NUM_CLASSES)] = FeedSaturate;
  endfunction

  // The same traffic with every bucket disabled: the decisions of the arbiter without shaping,
  // and a decision in every slot while something is backlogged
  task automatic check_shaping_off(string label);
    boundary();
    shaping_off();
    wait_slots(2);
    run_window(OffWindow);
    check_window({label, ", shaping off"});
    if (busy_slots != OffWindow) fail($sformatf("%s, shaping off: idle slots", label));
    if (dut_shaped_slots != 0) fail($sformatf("%s, shaping off: held-back slots", label));
  endtask

  // Scenarios
  // One bucket at a time for the fast rates, alone on the output, then the slow rates four at a
  // time on the sub-port buckets
  task automatic run_rates();
    int unsigned rates [7] = '{0, 1, 16_000, 32_768, 49_152, 65_535, 65_536};
    int unsigned depths[3] = '{1, 2, 255};
    int unsigned combo;
    longint      expected;
    bit          port_side;
    int unsigned subport;
    int unsigned slow_rate [2][NUM_SUBPORTS] = '{'{0, 0, 0, 1}, '{1, 1, 0, 1}};
    int unsigned slow_depth[2][NUM_SUBPORTS] = '{'{1, 2, 255, 1}, '{2, 255, 2, 255}};

    open_credit();
    combo = 0;
    for (int rate_index = 2; rate_index < 7; rate_index++) begin
      for (int depth_index = 0; depth_index < 3; depth_index++) begin
        port_side = combo % 2 == 0;
        subport = (combo / 2) % NUM_SUBPORTS;
        drain_all();
        next_mode = port_side ? MODE_PORT : MODE_SUBPORT;
        wait_slots(1);
        if (port_side) begin
          flood(0);
          flood(McDest);
        end else begin
          flood(subport);
        end
        wait_slots(2);
        boundary();
        next_shape[port_side ? PORT_BUCKET : subport + 1] =
            bucket_cfg(1'b1, rates[rate_index], depths[depth_index]);
        open_window(RateWindow);
        wait_window();
        check_window($sformatf("%s bucket, rate %0d, depth %0d",
                               port_side ? "port" : $sformatf("SP%0d", subport),
                               rates[rate_index], depths[depth_index]));
        expected = lone_departures(rate_of(bucket_cfg(1'b1, rates[rate_index], 1)),
                                   depths[depth_index], RateWindow);
        if (window_total() != expected) begin
          fail($sformatf("rate %0d depth %0d: %0d departures in %0d slots, expected %0d",
                         rates[rate_index], depths[depth_index], window_total(), RateWindow,
                         expected));
        end
        combo++;
      end
    end

    // Rates 0 and 1 on the four sub-port buckets, multicast unshaped beside them in the second
    // round
    for (int round = 0; round < 2; round++) begin
      drain_all();
      next_mode = MODE_SUBPORT;
      wait_slots(1);
      for (int unsigned dest = 0; dest < NUM_SUBPORTS; dest++) flood(dest);
      if (round == 1) flood(McDest);
      wait_slots(2);
      boundary();
      for (int unsigned dest = 0; dest < NUM_SUBPORTS; dest++) begin
        next_shape[dest+1] = bucket_cfg(1'b1, slow_rate[round][dest], slow_depth[round][dest]);
      end
      open_window(SlowWindow);
      wait_window();
      check_window($sformatf("rates 0 and 1, round %0d", round));
      for (int unsigned dest = 0; dest < NUM_SUBPORTS; dest++) begin
        expected = slow_depth[round][dest] + 1;
        if (dut_departures[dest] != expected) begin
          fail($sformatf("SP%0d at rate %0d depth %0d: %0d departures in %0d slots, expected %0d",
                         dest, slow_rate[round][dest], slow_depth[round][dest],
                         dut_departures[dest], SlowWindow, expected));
        end
      end
      if (round == 1 && window_total() != SlowWindow) begin
        fail("output idle beside unshaped multicast");
      end
    end
    check_shaping_off("rates");
  endtask

  // Depth 1 on the port bucket, then on a sub-port bucket under a port bucket at the top rate
  task automatic run_depth1();
    int unsigned rates[3] = '{65_535, 49_152, 16_000};
    longint      expected;
    int unsigned subport;
    open_credit();
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < 3; index++) begin
        subport = $urandom_range(NUM_SUBPORTS - 1);
        drain_all();
        next_mode = (side == 0) ? MODE_PORT : MODE_SUBPORT;
        wait_slots(1);
        if (side == 0) begin
          flood(0);
          flood(McDest);
        end else begin
          flood(subport);
        end
        wait_slots(2);
        boundary();
        if (side == 0) begin
          next_shape[PORT_BUCKET] = bucket_cfg(1'b1, rates[index], 1);
        end else begin
          next_shape[PORT_BUCKET] = bucket_cfg(1'b1, TopRate, 1);
          next_shape[subport+1] = bucket_cfg(1'b1, rates[index], 1);
        end
        open_window(Depth1Window);
        wait_window();
        check_window($sformatf("depth 1, rate %0d, %s", rates[index],
                               (side == 0) ? "port bucket" : $sformatf("SP%0d bucket", subport)));
        expected = lone_departures(rates[index], 1, Depth1Window);
        if (window_total() != expected) begin
          fail($sformatf("depth 1 rate %0d: %0d departures in %0d slots, expected %0d",
                         rates[index], window_total(), Depth1Window, expected));
        end
      end
    end
    check_shaping_off("depth 1");
  endtask

  // Every bucket at exactly one cell per slot, every destination backlogged
  task automatic run_top_rate();
    open_credit();
    next_mode = MODE_SUBPORT;
    for (int unsigned dest = 0; dest < NumDests; dest++) flood(dest);
    wait_slots(3);
    boundary();
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      next_shape[bucket] = bucket_cfg(1'b1, TopRate, 1 + $urandom_range(2));
    end
    open_window(TopRateWindow);
    wait_window();
    check_window("every bucket at rate 65,536");
    if (busy_slots != TopRateWindow) begin
      fail($sformatf("%0d idle slots at the top rate", TopRateWindow - busy_slots));
    end
    if (dut_departures[McDest] != TopRateWindow / 2) fail("multicast off its half at the top rate");
    check_shaping_off("top rate");
  endtask

  // Five destinations backlogged under a port bucket of a half and a quarter cell per slot
  task automatic run_turns();
    int unsigned rates[2] = '{32_768, 16_384};
    real         decisions;
    real         ideal;
    open_credit();
    next_mode = MODE_SUBPORT;
    for (int unsigned dest = 0; dest < NumDests; dest++) flood(dest);
    wait_slots(3);
    for (int index = 0; index < 2; index++) begin
      boundary();
      next_shape[PORT_BUCKET] = bucket_cfg(1'b1, rates[index], 1 + $urandom_range(3));
      wait_slots(20);
      run_window(TurnWindow);
      check_window($sformatf("five destinations, port bucket at %0d", rates[index]));
      decisions = real'(TurnWindow) * rates[index] / Cell;
      for (int unsigned dest = 0; dest < NumDests; dest++) begin
        ideal = (dest == McDest) ? decisions / 2.0 : decisions / 8.0;
        if (dut_departures[dest] > 1.02 * ideal || dut_departures[dest] < 0.98 * ideal) begin
          fail($sformatf("port bucket at %0d: destination %0d got %0d, expected %.1f within 2%%",
                         rates[index], dest, dut_departures[dest], ideal));
        end
      end
    end
    check_shaping_off("turns");
    for (int unsigned dest = 0; dest < NumDests; dest++) begin
      if (dut_departures[dest] != ((dest == McDest) ? OffWindow / 2 : OffWindow / 8)) begin
        fail($sformatf("shaping off: destination %0d got %0d of %0d slots", dest,
                       dut_departures[dest], OffWindow));
      end
    end
  endtask

  // Random settings of one bucket, with the extreme values often
  // Rates 0 and 1 stop a bucket for 65,536 slots after its first cells, so they come seldom.
  function automatic shape_cfg_t random_bucket();
    int unsigned rates [6] = '{4_096, 16_384, 32_768, 49_152, 65_535, 65_536};
    int unsigned depths[6] = '{0, 1, 2, 3, 8, 255};
    int unsigned rate;
    if ($urandom_range(15) == 0) rate = $urandom_range(1);
    else if ($urandom_range(3) == 0) rate = 2 + $urandom_range(TopRate - 2);
    else rate = rates[$urandom_range(5)];
    return bucket_cfg($urandom_range(3) != 0, rate,
                      ($urandom_range(3) == 0) ? $urandom_range(MaxDepth) :
                                                 depths[$urandom_range(5)]);
  endfunction

  function automatic void random_traffic(int unsigned queues);
    clear_traffic();
    for (int pick = 0; pick < queues; pick++) begin
      feed[$urandom_range(NUM_INPUTS-1)][$urandom_range(XP_QUEUES-1)] = ($urandom_range(5) == 0) ?
          FeedSaturate : byte'(1 + $urandom_range(7));
    end
  endfunction

  // Settings changed in mid-traffic at slot boundaries: enables, rates, depths, the sub-port
  // mode, flushes and output disables
  task automatic run_changes(int unsigned rounds, bit disturb);
    int unsigned discards_before;

    // A full bucket of depth 255 cut to depth 1 in traffic: T is kept until the next update
    open_credit();
    next_mode = MODE_PORT;
    boundary();
    next_shape[PORT_BUCKET] = bucket_cfg(1'b1, TopRate, MaxDepth);
    wait_slots(300);
    flood(0);
    flood(McDest);
    wait_slots(2);
    boundary();
    next_shape[PORT_BUCKET] = bucket_cfg(1'b1, 20_000, 1);
    run_window(400);
    check_window("depth 255 cut to 1");
    if (busy_slots < 2 || busy_slots > 400 * 20_000 / Cell + 3) fail("depth cut: departures off");

    // An empty bucket during a flush: every cell discarded, nothing charged
    boundary();
    next_shape[PORT_BUCKET] = bucket_cfg(1'b1, 1, 1);
    wait_slots(5);
    boundary();
    next_flush = 1'b1;
    run_window(30);
    check_window("flush with an empty port bucket");
    if (discard_count != 30) fail($sformatf("flush: %0d discards in 30 slots", discard_count));
    if (held_tokens(PORT_BUCKET) >= Cell) fail("flush: the empty port bucket filled");
    boundary();
    next_flush = 1'b0;
    run_window(20);
    check_window("after the flush");
    if (dut_shaped_slots != 20) fail("held-back slots missing behind an empty bucket");

    // Disabled by a commit: conforms from the next sample
    boundary();
    next_shape[PORT_BUCKET].enable = 1'b0;
    run_window(10);
    check_window("port bucket disabled by a commit");
    if (busy_slots != 10) fail("disabled bucket still holds the output back");

    // Random rounds
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 2 + $urandom_range(8);
      free_percent[area] = 30 + $urandom_range(70);
    end
    // Strobes out of phase, in 1/1,000 of the clocks; +strobes=0 leaves them out
    if (disturb && !$value$plusargs("strobes=%d", realign_permille)) realign_permille = 3;
    for (int round = 0; round < rounds; round++) begin
      // A reset in mid-traffic disables every bucket, as the registers reset
      if (disturb && round == rounds / 2) begin
        $display("reset in mid-traffic at slot %0d", slot);
        boundary();
        shaping_off();
        shape = next_shape;
        reset_dut();
      end
      random_traffic(20 + $urandom_range(30));
      boundary();
      for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        if ($urandom_range(2) == 0) next_shape[bucket] = random_bucket();
      end
      if ($urandom_range(5) == 0) next_mode = (next_mode == MODE_PORT) ? MODE_SUBPORT : MODE_PORT;
      next_enable = ($urandom_range(9) == 0) ? 1'b0 : 1'b1;
      run_window(60 + $urandom_range(200));
      check_window($sformatf("round %0d", round));
      if ($urandom_range(4) == 0) begin
        discards_before = total_discards;
        boundary();
        next_flush = 1'b1;
        next_enable = 1'b1;
        run_window(5 + $urandom_range(30));
        check_window($sformatf("round %0d flush", round));
        boundary();
        next_flush = 1'b0;
      end
    end
    $display("changes: %0d held-back slots, %0d discards, %0d mode changes", total_shaped,
             total_discards, mode_changes);
    if (realign_permille != 0) check_strobes();
    realign_permille = 0;
    if (total_shaped == 0 || total_discards == 0 || mode_changes == 0) begin
      fail("held-back slots, discards or mode changes never seen");
    end
    // The check without shaping expects a decision in every slot, so no row may be fenced
    fence_percent = 0;
    fence <= '0;
    open_credit();
    next_enable = 1'b1;
    clear_traffic();
    for (int unsigned dest = 0; dest < NumDests; dest++) flood(dest);
    wait_slots(3);
    check_shaping_off("changes");
  endtask

  task automatic reset_dut();
    @(posedge clk);
    rst_n   <= 1'b0;
    aligned <= 1'b0;
    repeat (3) @(posedge clk);
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      bucket_flag[bucket] = 1'b0;
      bucket_count[bucket] = 0;
    end
    model_turn = 0;
    expected_valid = 1'b0;
    expected_shaped = 1'b0;
    shaped_in_slot = 0;
    decision_pending = 1'b0;
    // Release with phase 0 in the first clock after reset
    restart_phases();
    aligned <= 1'b1;
    rst_n <= 1'b1;
    drive_flags();
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "changes";
    $display("test %s, %0d inputs", test_name, NUM_INPUTS);
    slot = 0;
    cycles = 0;
    watchdog_cycles = 8 * 600_000;
    phase_index = 0;
    window_armed = 1'b0;
    window_open = 1'b0;
    window_length = 0;
    fence_percent = 0;
    realign_permille = 0;
    realigns = 0;
    total_shaped = 0;
    total_discards = 0;
    mode_changes = 0;
    shaped_phase_seen = 0;
    rst_n = 1'b0;
    aligned = 1'b0;
    output_enable = 1'b1;
    next_enable = 1'b1;
    mode = MODE_SUBPORT;
    next_mode = MODE_SUBPORT;
    fence = '0;
    class_mode = '1;
    class_min_bw = '0;
    flush = 1'b0;
    mark_cfg = '0;
    next_flush = 1'b0;
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      shape[bucket] = bucket_cfg(1'b0, TopRate, 1);
    end
    next_shape = shape;
    clear_traffic();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      weight[row] = WEIGHT_W'(1 + $urandom_range(254));
      for (int queue = 0; queue < XP_QUEUES; queue++) queue_count[row][queue] = 0;
    end
    for (int area = 0; area < NUM_AREAS; area++) begin
      outstanding[area] = 0;
      limit[area] = 255;
      free_percent[area] = 100;
    end
    nonempty = '0;
    area_credit = '0;
    reset_dut();

    case (test_name)
      "rates": run_rates();
      "depth1": run_depth1();
      "top_rate": run_top_rate();
      "turns": run_turns();
      "changes": run_changes(40, 1'b0);
      "random": begin
        fence_percent = 2;
        run_changes(30, 1'b1);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("shaped_o last seen in phase %0d; %0d held-back slots in all", shaped_phase_seen,
             total_shaped);
    report_drained();
    report_result();
    $finish;
  end

endmodule
