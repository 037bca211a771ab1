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

  // Queue manager and egress models
  int unsigned  queue_count [NUM_INPUTS][XP_QUEUES];
  byte unsigned feed        [NUM_INPUTS][XP_QUEUES];
  int unsigned  outstanding [ NUM_AREAS];
  int unsigned  limit       [ NUM_AREAS];
  int unsigned  free_percent[ NUM_AREAS];
  int unsigned  fence_percent;

  // Slot phases and strobes out of phase, in 1/1,000 of the clocks
  string        test_name;
  int unsigned  phase_index;
  longint       slot;
  longint       cycles;
  longint       watchdog_cycles;
  int unsigned  realign_permille;
  int unsigned  realigns;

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

  // Slot strobe out of phase in this clock, drawn once a clock
  // The strobe makes the next clock phase 0 or, as the slot timer of the chip does, phase 1.
  // Settings change at the end of phase 7, so no strobe comes there, and none comes in phase 0
  // unless restart is set, and then only one that starts phase 0 again.
  function automatic bit draw_strobe(output bit to_phase_one, input bit restart);
    bit strobe;
    strobe = realign_permille != 0 && $urandom_range(999) < realign_permille;
    to_phase_one = $urandom_range(1) == 1;
    if (phase_index == SLOT_CYCLES - 1 || (phase_index == 0 && (to_phase_one || !restart))) begin
      strobe = 1'b0;
    end
    return strobe;
  endfunction

  function automatic void next_phase(bit strobe, bit to_phase_one);
    if (strobe) begin
      realigns++;
      phase_index <= to_phase_one ? 1 : 0;
    end else begin
      phase_index <= (phase_index + 1) % SLOT_CYCLES;
    end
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
