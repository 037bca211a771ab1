// Output arbiter against a slot model written from the specification

module tb_oarb;

  import rdg_pkg::*;

  localparam int unsigned MaxWeight = 255;
  localparam int unsigned McDest = NUM_SUBPORTS;
  localparam longint ValueBound = 2 * NUM_INPUTS * MaxWeight;
  localparam int unsigned SaturateLevel = 4;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogCycles = 400_000;

  // Feed of a queue: chance in percent of one arrival per slot, or kept saturated
  localparam byte unsigned FeedSaturate = 8'd255;

  logic                                        clk;
  logic                                        rst_n;
  logic       [SLOT_CYCLES-1:0]                phase;
  logic                                        aligned;
  logic                                        output_enable;
  port_mode_e                                  mode;
  logic       [ NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty;
  logic       [ NUM_INPUTS-1:0]                fence;
  logic       [  NUM_AREAS-1:0]                area_credit;
  logic       [ NUM_INPUTS-1:0][ WEIGHT_W-1:0] weight;
  logic       [NUM_CLASSES-1:0]                class_mode;
  logic       [NUM_CLASSES-1:0][          7:0] class_min_bw;
  decision_t                                   decision;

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
      .decision_o     (decision)
  );

  // Queue manager and egress models
  int unsigned  queue_count      [NUM_INPUTS] [  XP_QUEUES];
  byte unsigned feed             [NUM_INPUTS] [  XP_QUEUES];
  int unsigned  outstanding      [ NUM_AREAS];
  int unsigned  limit            [ NUM_AREAS];
  int unsigned  free_percent     [ NUM_AREAS];
  int unsigned  fence_percent;
  int unsigned  realign_permille;

  // Scheduler model
  longint       model_value      [ NUM_AREAS] [ NUM_INPUTS];
  int unsigned  model_turn;
  bit           expected_valid;
  decision_t    expected;
  bit           sample_eligible  [ NUM_AREAS] [NUM_CLASSES] [NUM_INPUTS];
  longint       saved_value      [ NUM_AREAS] [ NUM_INPUTS];
  int unsigned  saved_turn;
  bit           stale_allowed;
  int unsigned  realigns;

  // Run state
  string        test_name;
  int unsigned  phase_index;
  longint       slot;
  longint       cycles;
  int unsigned  errors;
  int unsigned  busy_slots;
  int unsigned  idle_slots;
  int unsigned  window_open;
  int unsigned  served_count     [NUM_INPUTS];
  int unsigned  dest_count       [ NUM_AREAS];
  int unsigned  masked_slots;

  // Clock, phases and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_comb begin
    phase = '0;
    phase[phase_index] = 1'b1;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles without the end of test %s", cycles, test_name);
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("slot %0d: %s", slot, text);
    if (errors >= MaxErrors) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  // Queue of a destination and class
  function automatic int unsigned queue_of(int unsigned dest, int unsigned cls);
    return (dest == McDest) ? UC_QUEUES + cls : dest * NUM_CLASSES + cls;
  endfunction

  // Egress area of a queue
  function automatic int unsigned area_of(int unsigned queue);
    if (queue >= UC_QUEUES) return McDest;
    return (mode == MODE_SUBPORT) ? queue / NUM_CLASSES : 0;
  endfunction

  // Signals that the queue manager and the egress credit tracker would drive
  function automatic void drive_flags();
    logic [NUM_INPUTS-1:0][XP_QUEUES-1:0] flags;
    logic [NUM_AREAS-1:0] credit;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) begin
        flags[row][queue] = queue_count[row][queue] > 0;
      end
    end
    for (int area = 0; area < NUM_AREAS; area++) begin
      credit[area] = outstanding[area] < limit[area];
    end
    nonempty <= flags;
    area_credit <= credit;
  endfunction

  // Model decision from the inputs sampled at phase 0
  function automatic void model_decide();
    bit     dest_open;
    bit     dest_backlog [NUM_AREAS];
    int     turns;
    int     chosen_dest;
    int     chosen_turn;
    int     chosen_class;
    longint weight_sum;
    longint best_value;
    int     best_row;

    expected_valid = 1'b0;
    expected = '0;
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      dest_open = area_credit[dest] && output_enable &&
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
    turns = (mode == MODE_SUBPORT) ? 2 * NUM_SUBPORTS : 2;
    chosen_dest = -1;
    chosen_turn = 0;
    for (int step = 0; step < turns && chosen_dest < 0; step++) begin
      int turn;
      int dest;
      turn = (model_turn + step) % turns;
      dest = (turn % 2 == 1) ? McDest : turn / 2;
      if (dest_backlog[dest]) begin
        chosen_dest = dest;
        chosen_turn = turn;
      end
    end
    if (chosen_dest < 0) return;
    model_turn   = (chosen_turn + 1) % turns;

    // Class: strict priority
    chosen_class = -1;
    for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (sample_eligible[chosen_dest][cls][row]) chosen_class = cls;
      end
    end

    // Crosspoint: smooth weighted round robin
    weight_sum = 0;
    best_row   = -1;
    best_value = 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (sample_eligible[chosen_dest][chosen_class][row]) begin
        weight_sum += weight[row];
        model_value[chosen_dest][row] += weight[row];
        if (best_row < 0 || model_value[chosen_dest][row] > best_value) begin
          best_row   = row;
          best_value = model_value[chosen_dest][row];
        end
      end
    end
    model_value[chosen_dest][best_row] -= weight_sum;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (model_value[chosen_dest][row] >= ValueBound ||
          model_value[chosen_dest][row] <= -ValueBound) begin
        fail($sformatf(
             "model value %0d of row %0d is outside the bounded range",
             model_value[chosen_dest][row],
             row
             ));
      end
    end

    expected_valid = 1'b1;
    expected.valid = 1'b1;
    expected.cell_type = (chosen_dest == McDest) ? CELL_MULTICAST : CELL_UNICAST;
    expected.row = INPUT_W'(best_row);
    expected.subport = (chosen_dest == McDest) ? '0 : SUBPORT_W'(chosen_dest);
    expected.cls = CLASS_W'(chosen_class);
  endfunction

  function automatic void model_reset();
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      for (int row = 0; row < NUM_INPUTS; row++) model_value[dest][row] = 0;
    end
    model_turn = 0;
    expected_valid = 1'b0;
  endfunction

  // Decision check and departure at the end of phase 4
  function automatic void check_decision();
    int unsigned queue;
    int unsigned area;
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
           "decision type %0d row %0d sub-port %0d class %0d, model type %0d row %0d sub-port %0d class %0d",
           decision.cell_type,
           decision.row,
           decision.subport,
           decision.cls,
           expected.cell_type,
           expected.row,
           expected.subport,
           expected.cls
           ));
      return;
    end
    busy_slots++;
    queue = (decision.cell_type == CELL_MULTICAST) ? UC_QUEUES + decision.cls :
        decision.subport * NUM_CLASSES + decision.cls;
    area = area_of(queue);
    if (queue_count[decision.row][queue] == 0) begin
      fail($sformatf("decision of empty queue %0d of row %0d", queue, decision.row));
    end else begin
      queue_count[decision.row][queue]--;
    end
    if (outstanding[area] >= limit[area]) begin
      fail($sformatf("decision to area %0d without egress credit", area));
    end
    outstanding[area]++;
    if (window_open != 0) begin
      served_count[decision.row]++;
      dest_count[area]++;
    end
  endfunction

  // Arrivals and egress frees at the end of phase 7
  function automatic void slot_end();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) begin
        if (feed[row][queue] == FeedSaturate) begin
          if (queue_count[row][queue] < SaturateLevel) queue_count[row][queue]++;
        end else if (feed[row][queue] != 0 && $urandom_range(99) < feed[row][queue]) begin
          queue_count[row][queue]++;
        end
      end
    end
    for (int area = 0; area < NUM_AREAS; area++) begin
      if (outstanding[area] > 0 && $urandom_range(99) < free_percent[area]) begin
        outstanding[area]--;
      end
    end
  endfunction

  // Slot engine
  // A slot strobe out of phase restarts the slot at phase 0. A decision not yet taken at the end
  // of phase 4 is then lost, so the model goes back to its state before the sample, and a
  // decision registered in phase 3 may show in the new phase 0, where it must be ignored.
  always @(posedge clk) begin
    if (rst_n && aligned) begin
      bit realign;
      realign = phase_index != SLOT_CYCLES - 1 && realign_permille != 0 &&
          $urandom_range(999) < realign_permille;
      if (phase_index != 4 && decision.valid !== 1'b0 && !(phase_index == 0 && stale_allowed)) begin
        fail($sformatf("decision valid in phase %0d", phase_index));
      end
      if (phase_index == 0) stale_allowed = 1'b0;
      case (phase_index)
        0: begin
          saved_value = model_value;
          saved_turn  = model_turn;
          model_decide();
          for (int area = 0; area < NUM_AREAS; area++) begin
            if (!area_credit[area]) masked_slots++;
          end
        end
        4: begin
          check_decision();
          drive_flags();
        end
        7: begin
          slot_end();
          drive_flags();
          slot++;
        end
        default: ;
      endcase
      if (realign) begin
        if (phase_index < 4) begin
          model_value = saved_value;
          model_turn = saved_turn;
          expected_valid = 1'b0;
          stale_allowed = phase_index == 3;
        end
        realigns++;
        phase_index <= 0;
      end else begin
        phase_index <= (phase_index + 1) % SLOT_CYCLES;
      end
    end
    if (fence_percent != 0 && $urandom_range(999) < fence_percent) begin
      fence[$urandom_range(NUM_INPUTS-1)] <= $urandom_range(1);
    end
  end

  // Helpers of the scenarios
  task automatic wait_slots(int unsigned count);
    longint stop;
    stop = slot + count;
    while (slot < stop) @(posedge clk);
  endtask

  task automatic clear_traffic();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) feed[row][queue] = 0;
    end
  endtask

  function automatic void open_credit();
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 255;
      free_percent[area] = 100;
    end
  endfunction

  task automatic reset_dut(bit first);
    @(posedge clk);
    rst_n   <= 1'b0;
    aligned <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    // Release with phase 0 in the first clock after reset
    phase_index <= 0;
    aligned <= 1'b1;
    rst_n <= 1'b1;
    if (first) drive_flags();
    @(posedge clk);
  endtask

  task automatic open_window();
    for (int row = 0; row < NUM_INPUTS; row++) served_count[row] = 0;
    for (int area = 0; area < NUM_AREAS; area++) dest_count[area] = 0;
    busy_slots  = 0;
    idle_slots  = 0;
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
    $display("random %s: %0d busy slots, %0d strobes out of phase", test_name, busy_slots,
             realigns);
    if (realigns == 0) fail("no strobe out of phase");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_subport";
    $display("test %s, %0d inputs", test_name, NUM_INPUTS);
    errors = 0;
    slot = 0;
    cycles = 0;
    phase_index = 0;
    window_open = 0;
    masked_slots = 0;
    fence_percent = 0;
    realign_permille = 0;
    realigns = 0;
    stale_allowed = 1'b0;
    rst_n = 1'b0;
    aligned = 1'b0;
    output_enable = 1'b1;
    mode = MODE_SUBPORT;
    fence = '0;
    class_mode = '1;
    class_min_bw = '0;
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
    reset_dut(1'b1);

    case (test_name)
      "single_queue": run_single_queue();
      "rotation": run_rotation();
      "strict": run_strict();
      "credit": run_credit();
      "fence": run_fence();
      "shares": run_shares();
      "random_port", "random_subport": run_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
