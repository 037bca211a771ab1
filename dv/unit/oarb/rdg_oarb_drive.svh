// Queue, egress credit and slot phase driving of the arbiter testbenches, included in the module

  localparam int unsigned McDest = NUM_SUBPORTS;
  localparam int unsigned SaturateLevel = 4;
  localparam int unsigned MaxErrors = 20;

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
  logic                                        flush;
  mark_cfg_t                                   mark_cfg;
  logic                                        all_left;
  logic                                        drained;

  // Queue manager and egress models
  int unsigned  queue_count [NUM_INPUTS][XP_QUEUES];
  byte unsigned feed        [NUM_INPUTS][XP_QUEUES];
  int unsigned  outstanding [ NUM_AREAS];
  int unsigned  limit       [ NUM_AREAS];
  int unsigned  free_percent[ NUM_AREAS];
  int unsigned  fence_percent;

  // Slot phases and strobes out of phase, in 1/1,000 of the clocks
  // Phase index SLOT_CYCLES is a waiting clock, in which the phase vector is zero.
  localparam int unsigned Waiting = SLOT_CYCLES;

  string        test_name;
  int unsigned  phase_index;
  longint       slot;
  longint       cycles;
  longint       watchdog_cycles;
  int unsigned  realign_permille;
  int unsigned  realigns;
  bit           edge_pending = 1'b0;
  int unsigned  edge_age = 0;
  int unsigned  burst_left = 0;
  int unsigned  burst_phase = 1;
  int unsigned  waiting_clocks = 0;
  int unsigned  wait_length = 0;
  int unsigned  longest_wait = 0;
  int unsigned  moved_waits = 0;

  // Clock, phases and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign phase = phase_onehot(phase_index);

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_cycles) begin
      $fatal(1, "watchdog: %0d cycles without the end of test %s", cycles, test_name);
    end
  end

  function automatic void fail(string text);
    rdg_unit_check_pkg::fail($sformatf("slot %0d: %s", slot, text));
    if (rdg_unit_check_pkg::errors >= MaxErrors) begin
      $fatal(1, "stopped after %0d errors", rdg_unit_check_pkg::errors);
    end
  endfunction

  // Queue of a destination and class
  function automatic int unsigned queue_of(int unsigned dest, int unsigned cls);
    return (dest == McDest) ? UC_QUEUES + cls : dest * NUM_CLASSES + cls;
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
    for (int area = 0; area < NUM_AREAS; area++) credit[area] = outstanding[area] < limit[area];
    nonempty <= flags;
    area_credit <= credit;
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
      if (outstanding[area] > 0 && $urandom_range(99) < free_percent[area]) outstanding[area]--;
    end
  endfunction

  // Rising edge of the slot strobe in this clock, drawn once a clock
  // An edge comes in any phase but 0, or in a waiting clock, where it moves phase 0 again.
  // Now and then a stretched slot is followed by one to three more.
  function automatic bit draw_strobe();
    if (realign_permille == 0 || phase_index == 0) return 1'b0;
    if (phase_index == Waiting) return $urandom_range(5) == 0;
    if (burst_left != 0 && phase_index == burst_phase) begin
      burst_left--;
      burst_phase = $urandom_range(1, SLOT_CYCLES - 1);
      return 1'b1;
    end
    if ($urandom_range(999) < realign_permille) begin
      if ($urandom_range(3) == 0) begin
        burst_left = $urandom_range(1, 3);
        burst_phase = $urandom_range(1, SLOT_CYCLES - 1);
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Next phase by the rule of the slot timer
  // Phase 0 comes eight clocks after the last edge. The running slot always goes on to its
  // phase 7, and the clocks from there to that phase 0 are waiting clocks.
  function automatic void next_phase(bit strobe);
    if (strobe) begin
      realigns++;
      if (phase_index == Waiting) moved_waits++;
      edge_pending = 1'b1;
      edge_age = 0;
    end
    if (edge_pending) edge_age++;
    if (phase_index < SLOT_CYCLES - 1) begin
      phase_index <= phase_index + 1;
    end else if (edge_pending && edge_age < SLOT_CYCLES) begin
      phase_index <= Waiting;
      waiting_clocks++;
      wait_length++;
      if (wait_length > longest_wait) longest_wait = wait_length;
    end else begin
      phase_index <= 0;
      wait_length = 0;
    end
    if (edge_pending && edge_age >= SLOT_CYCLES) edge_pending = 1'b0;
  endfunction

  // Phase 0 in the first clock after a reset
  function automatic void restart_phases();
    phase_index <= 0;
    edge_pending = 1'b0;
    burst_left = 0;
    wait_length = 0;
  endfunction

  // Strobes of a run that draws them: stretched slots, and waits moved by a second edge
  function automatic void check_strobes();
    $display("%0d strobes out of phase, %0d waiting clocks, %0d waits moved, longest wait %0d",
             realigns, waiting_clocks, moved_waits, longest_wait);
    if (realigns == 0 || waiting_clocks == 0) fail("no strobe out of phase");
    if (moved_waits == 0) fail("no wait moved by a second strobe");
  endfunction

  // Random fence changes, in 1/1,000 of the clocks
  function automatic void toggle_fences();
    if (fence_percent != 0 && $urandom_range(999) < fence_percent) begin
      fence[$urandom_range(NUM_INPUTS-1)] <= $urandom_range(1);
    end
  endfunction

  // Helpers of the scenarios
  task automatic wait_slots(int unsigned count);
    longint stop;
    stop = slot + count;
    while (slot < stop) @(posedge clk);
  endtask

  function automatic void clear_traffic();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int queue = 0; queue < XP_QUEUES; queue++) feed[row][queue] = 0;
    end
  endfunction

  function automatic void open_credit();
    for (int area = 0; area < NUM_AREAS; area++) begin
      limit[area] = 255;
      free_percent[area] = 100;
    end
  endfunction
