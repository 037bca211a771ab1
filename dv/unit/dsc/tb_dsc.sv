// Data-slice command unit: store and retrieve phases and content

module tb_dsc;
  import rdg_pkg::*;
  import rdg_unit_check_pkg::check_bit;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned HalfPeriod = 3;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n;
  logic slot_sync;
  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;
  logic phase_error;

  store_cmd_t [NUM_INPUTS-1:0] store;
  dequeue_t [NUM_OUTPUTS-1:0] dequeue;
  store_cmd_t [NUM_INPUTS-1:0] store_cmd;
  retrieve_cmd_t [NUM_OUTPUTS-1:0] retrieve_cmd;

  always #(HalfPeriod) clk = ~clk;

  rdg_slot_timer u_timer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_sync_i  (slot_sync),
      .phase_o      (phase),
      .aligned_o    (aligned),
      .phase_error_o(phase_error)
  );

  rdg_dsc u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .aligned_i     (aligned),
      .store_i       (store),
      .dequeue_i     (dequeue),
      .store_cmd_o   (store_cmd),
      .retrieve_cmd_o(retrieve_cmd)
  );

  // Model state
  // The phase is -1 in a waiting clock. An edge in clock E makes clock E + 8 phase 0, and a
  // slot runs whole to its phase 7 and then waits for that clock.
  localparam int Waiting = -1;

  int unsigned cycle;
  int model_phase;
  bit model_aligned;
  longint model_clock;
  longint model_due;
  bit model_last_sync;
  bit model_edge_seen;
  bit strobe_request;
  bit traffic;
  bit stretching;
  int unsigned stretch_percent;
  int unsigned seen_wait;

  // Expectations for the current clock, made at the rising edge before it
  bit expect_store_valid[NUM_INPUTS];
  store_cmd_t expect_store[NUM_INPUTS];
  bit held_valid[NUM_OUTPUTS];
  dequeue_t held[NUM_OUTPUTS];
  bit expect_retrieve_valid[NUM_OUTPUTS];
  dequeue_t expect_retrieve[NUM_OUTPUTS];

  int unsigned seen_store;
  int unsigned seen_retrieve;
  int unsigned seen_multicast_retrieve;
  int unsigned seen_discard;

  function automatic void step_slot(input bit sync);
    bit rise;
    int next;
    rise = sync && !model_last_sync;
    if (rise) model_due = model_clock + SLOT_CYCLES;
    if (model_phase != Waiting && model_phase < SLOT_CYCLES - 1) next = model_phase + 1;
    else if (model_due < 0 || model_clock + 1 == model_due) next = 0;
    else next = Waiting;
    if (model_clock + 1 == model_due) model_due = -1;
    model_edge_seen = model_edge_seen || rise;
    model_aligned = model_aligned || (model_edge_seen && next == 0);
    model_last_sync = sync;
    model_phase = next;
    model_clock++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_phase   = 0;
      model_aligned = 1'b0;
      model_clock = 0;
      model_due = -1;
      model_last_sync = 1'b0;
      model_edge_seen = 1'b0;
      for (int i = 0; i < NUM_INPUTS; i++) expect_store_valid[i] = 1'b0;
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        held_valid[o] = 1'b0;
        expect_retrieve_valid[o] = 1'b0;
      end
    end else begin
      // Store records of phase 0 leave during phase 1
      for (int i = 0; i < NUM_INPUTS; i++) begin
        expect_store_valid[i] = model_aligned && model_phase == 0 && store[i].valid;
        expect_store[i] = store[i];
      end

      // Departures of phase 7 leave as retrieve commands during phase 3 of the next slot
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        expect_retrieve_valid[o] = model_aligned && model_phase == 2 && held_valid[o];
        expect_retrieve[o] = held[o];
        // A cell discarded by a flush gets no retrieve command
        if (model_aligned && model_phase == 7) begin
          held_valid[o] = dequeue[o].valid && !dequeue[o].discard;
          held[o] = dequeue[o];
          if (dequeue[o].valid && dequeue[o].discard) seen_discard++;
        end
      end

      step_slot(slot_sync);
      seen_wait += model_phase == Waiting;
    end
  end

  task automatic fail(input string text);
    rdg_unit_check_pkg::fail($sformatf("cycle %0d: %s", cycle, text));
  endtask

  task automatic compare_outputs();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (store_cmd[i].valid !== expect_store_valid[i]) begin
        fail($sformatf(
             "row %0d store valid %b, expected %b", i, store_cmd[i].valid, expect_store_valid[i]));
      end else if (expect_store_valid[i]) begin
        seen_store++;
        if (store_cmd[i].cell_type !== expect_store[i].cell_type ||
            store_cmd[i].fanout !== expect_store[i].fanout ||
            store_cmd[i].addr !== expect_store[i].addr) begin
          fail($sformatf("row %0d store %p, expected %p", i, store_cmd[i], expect_store[i]));
        end
      end
      if (model_phase != 1 && store_cmd[i].valid !== 1'b0) begin
        fail($sformatf("row %0d store valid outside phase 1", i));
      end
    end
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      if (retrieve_cmd[o].valid !== expect_retrieve_valid[o]) begin
        fail($sformatf(
             "output %0d retrieve valid %b, expected %b",
             o,
             retrieve_cmd[o].valid,
             expect_retrieve_valid[o]
             ));
      end else if (expect_retrieve_valid[o]) begin
        seen_retrieve++;
        if (expect_retrieve[o].cell_type == CELL_MULTICAST) seen_multicast_retrieve++;
        if (retrieve_cmd[o].cell_type !== expect_retrieve[o].cell_type ||
            retrieve_cmd[o].row !== expect_retrieve[o].row ||
            retrieve_cmd[o].addr !== expect_retrieve[o].addr) begin
          fail($sformatf(
               "output %0d retrieve %p, expected departure %p",
               o,
               retrieve_cmd[o],
               expect_retrieve[o]
               ));
        end
      end
      if (model_phase != 3 && retrieve_cmd[o].valid !== 1'b0) begin
        fail($sformatf("output %0d retrieve valid outside phase 3", o));
      end
    end
    if (!model_aligned && (store_cmd !== '0 || retrieve_cmd !== '0)) begin
      fail("outputs active before alignment");
    end
  endtask

  // Records in every clock, so that a wrong sampling phase shows
  task automatic drive_records();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      store[i].valid = traffic && $urandom_range(99) < 70;
      store[i].cell_type = cell_type_e'($urandom_range(1));
      store[i].fanout = NUM_OUTPUTS'($urandom());
      store[i].addr = ADDR_W'($urandom());
    end
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      dequeue[o].valid = traffic && $urandom_range(99) < 70;
      dequeue[o].discard = $urandom_range(99) < 20;
      dequeue[o].cell_type = cell_type_e'($urandom_range(1));
      dequeue[o].row = INPUT_W'($urandom_range(NUM_INPUTS - 1));
      dequeue[o].subport = SUBPORT_W'($urandom());
      dequeue[o].cls = CLASS_W'($urandom());
      dequeue[o].addr = ADDR_W'($urandom());
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    compare_outputs();
    if (stretching && $urandom_range(99) < stretch_percent) strobe_request = 1'b1;
    slot_sync = strobe_request;
    strobe_request = 1'b0;
    drive_records();
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  task automatic wait_phase(input int unsigned target);
    do tick(); while (model_phase != target);
  endtask

  task automatic check_flag(input string what, input bit value, input bit expected);
    check_bit($sformatf("cycle %0d: %s", cycle, what), value, expected);
  endtask

  // One store and one departure with known content, in the first aligned slot after a strobe
  task automatic test_first_slot();
    store_cmd_t known_store;
    dequeue_t   known_departure;
    known_store = '{
        valid: 1'b1,
        cell_type: CELL_MULTICAST,
        fanout: NUM_OUTPUTS'(5),
        addr: ADDR_W'(3)
    };
    known_departure = '{
        valid: 1'b1,
        discard: 1'b0,
        cell_type: CELL_UNICAST,
        row: INPUT_W'(NUM_INPUTS - 1),
        subport: 2'd2,
        cls: 3'd6,
        addr: ADDR_W'(XP_DEPTH - 1)
    };

    // Departure in phase 7 of the first slot
    while (!model_aligned) tick();
    wait_phase(7);
    dequeue[0] = known_departure;
    wait_phase(2);
    check_flag("no retrieve before phase 3", retrieve_cmd[0].valid, 1'b0);
    tick();
    check_flag("retrieve during phase 3", retrieve_cmd[0].valid, 1'b1);
    check_flag("retrieve content",
               retrieve_cmd[0].row == INPUT_W'(NUM_INPUTS - 1) &&
               retrieve_cmd[0].addr == ADDR_W'(XP_DEPTH - 1) &&
               retrieve_cmd[0].cell_type == CELL_UNICAST,
               1'b1);
    tick();
    check_flag("retrieve gone after phase 3", retrieve_cmd[0].valid, 1'b0);

    // The same departure discarded by a flush
    wait_phase(7);
    dequeue[0] = known_departure;
    dequeue[0].discard = 1'b1;
    wait_phase(3);
    check_flag("no retrieve for a discarded cell", retrieve_cmd[0].valid, 1'b0);

    // Store in phase 0
    wait_phase(0);
    store[NUM_INPUTS-1] = known_store;
    tick();
    check_flag("store during phase 1", store_cmd[NUM_INPUTS-1].valid, 1'b1);
    check_flag("store content", store_cmd[NUM_INPUTS-1] == known_store, 1'b1);
    tick();
    check_flag("store gone after phase 1", store_cmd[NUM_INPUTS-1].valid, 1'b0);
  endtask

  // A strobe in phase k stretches the slot by k waiting clocks. The store handed over after
  // phase 7 is held through them, as the queue manager holds it, and leaves in phase 1; the
  // departure of that phase 7 leaves in phase 3 of the next slot.
  task automatic test_stretched_handoff();
    store_cmd_t known_store;
    dequeue_t   known_departure;
    int unsigned waits;
    for (int unsigned k = 1; k < SLOT_CYCLES; k++) begin
      known_store = '{
          valid: 1'b1,
          cell_type: cell_type_e'(k % 2),
          fanout: NUM_OUTPUTS'(k),
          addr: ADDR_W'(k)
      };
      known_departure = '{
          valid: 1'b1,
          discard: 1'b0,
          cell_type: CELL_MULTICAST,
          row: INPUT_W'(k % NUM_INPUTS),
          subport: 2'd0,
          cls: 3'd1,
          addr: ADDR_W'(XP_DEPTH - k)
      };
      wait_phase(0);
      ticks(SLOT_CYCLES);
      wait_phase(k - 1);
      strobe_request = 1'b1;
      wait_phase(7);
      dequeue[0] = known_departure;
      waits = 0;
      tick();
      while (model_phase == Waiting) begin
        store[0] = known_store;
        waits++;
        tick();
      end
      check_flag($sformatf("waiting clocks after a strobe in phase %0d", k), waits == k, 1'b1);
      store[0] = known_store;
      tick();
      check_flag($sformatf("store after %0d waiting clocks", k),
                 store_cmd[0] == known_store && model_phase == 1, 1'b1);
      wait_phase(3);
      check_flag($sformatf("retrieve after %0d waiting clocks", k),
                 retrieve_cmd[0].valid && retrieve_cmd[0].addr == known_departure.addr &&
                 retrieve_cmd[0].row == known_departure.row, 1'b1);
    end
  endtask

  task automatic test_reset_mid_traffic();
    ticks($urandom_range(4 * SLOT_CYCLES, SLOT_CYCLES));
    #1;
    rst_n = 1'b0;
    #1;
    check_flag("outputs right after reset asserts", store_cmd == '0 && retrieve_cmd == '0, 1'b1);
    repeat (3) begin
      strobe_request = 1'b1;
      tick();
      check_flag("outputs in reset", store_cmd == '0 && retrieve_cmd == '0, 1'b1);
    end
    @(negedge clk);
    rst_n = 1'b1;
    slot_sync = 1'b1;
    test_first_slot();
  endtask

  initial begin
    int unsigned slots;
    cycle = 0;
    rst_n = 1'b0;
    slot_sync = 1'b0;
    strobe_request = 1'b0;
    traffic = 1'b1;
    drive_records();
    if (!$value$plusargs("slots=%d", slots)) slots = 2000;
    if (!$value$plusargs("stretch=%d", stretch_percent)) stretch_percent = 0;
    stretching = 1'b0;
    $display("%0d inputs, %0d outputs, %0d slots", NUM_INPUTS, NUM_OUTPUTS, slots);

    ticks(4);
    rst_n = 1'b1;

    // Traffic before the first strobe is ignored
    ticks(3 * SLOT_CYCLES + 3);
    strobe_request = 1'b1;
    tick();
    test_first_slot();

    ticks(slots * SLOT_CYCLES / 2);

    // An out-of-phase strobe stretches the slot, and no command is lost or moved
    wait_phase(5);
    strobe_request = 1'b1;
    ticks(SLOT_CYCLES);
    test_stretched_handoff();

    // Random strobes in any phase or waiting clock
    stretching = stretch_percent != 0;
    ticks(slots * SLOT_CYCLES / 2);
    stretching = 1'b0;

    // Idle records give no commands
    traffic = 1'b0;
    ticks(4 * SLOT_CYCLES);
    check_flag("outputs without traffic", store_cmd == '0 && retrieve_cmd == '0, 1'b1);
    traffic = 1'b1;

    test_reset_mid_traffic();
    ticks(20 * SLOT_CYCLES);

    $display("seen: %0d stores, %0d retrieves (%0d multicast), %0d discards, %0d waiting clocks",
             seen_store, seen_retrieve, seen_multicast_retrieve, seen_discard, seen_wait);
    if (seen_store == 0 || seen_retrieve == 0 || seen_multicast_retrieve == 0 ||
        seen_discard == 0) begin
      fail("a command kind was never seen");
    end
    report_result();
    $finish;
  end

endmodule
