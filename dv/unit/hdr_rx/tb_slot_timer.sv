// Slot timer against a clock-by-clock model of the strobe rule

module tb_slot_timer;
  import rdg_pkg::*;
  import rdg_unit_check_pkg::check_bit;
  import rdg_unit_check_pkg::check_value;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned HalfPeriod = 3;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int Waiting = -1;

  // Reference model
  // We keep the clock of the pending phase 0 rather than a count modulo eight: an edge in
  // clock E makes clock E + 8 phase 0, a slot runs whole to its phase 7, and from there the
  // counter waits until that clock if one is pending and goes to phase 0 otherwise.
  class slot_model;
    longint clock;
    bit     last_sync;
    bit     edge_seen;
    int     phase;
    longint due;
    bit     aligned;
    bit     error;
    bit     rise;

    function void reset();
      clock = 0;
      last_sync = 1'b0;
      edge_seen = 1'b0;
      phase = 0;
      due = -1;
      aligned = 1'b0;
      error = 1'b0;
      rise = 1'b0;
    endfunction

    // One rising clock edge, with the strobe of the clock it ends
    function void step(bit sync);
      int next;
      rise = sync && !last_sync;
      error = rise && edge_seen && phase != 0;
      if (rise) due = clock + SLOT_CYCLES;

      if (phase != Waiting && phase < SLOT_CYCLES - 1) begin
        next = phase + 1;
      end else if (due < 0 || clock + 1 == due) begin
        next = 0;
      end else begin
        next = Waiting;
      end
      if (clock + 1 == due) due = -1;

      edge_seen = edge_seen || rise;
      aligned = aligned || (edge_seen && next == 0);
      last_sync = sync;
      phase = next;
      clock++;
    endfunction

    function logic [SLOT_CYCLES-1:0] phase_vector();
      return (phase == Waiting) ? '0 : SLOT_CYCLES'(1) << phase;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  logic slot_sync;
  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;
  logic phase_error;

  always #(HalfPeriod) clk = ~clk;

  rdg_slot_timer u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_sync_i  (slot_sync),
      .phase_o      (phase),
      .aligned_o    (aligned),
      .phase_error_o(phase_error)
  );

  slot_model model = new();
  int unsigned cycle;

  // Tallies
  int unsigned wait_length;
  int unsigned seen_wait[SLOT_CYCLES];
  int unsigned seen_edge_in_phase[SLOT_CYCLES];
  int unsigned seen_edge_in_wait;
  int unsigned seen_error;
  int unsigned seen_stretch_in_row;
  bit last_slot_stretched;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.reset();
      wait_length = 0;
      last_slot_stretched = 1'b0;
    end else begin
      if (slot_sync && !model.last_sync) begin
        if (model.phase == Waiting) seen_edge_in_wait++;
        else seen_edge_in_phase[model.phase]++;
      end
      model.step(slot_sync);
      seen_error += model.error;
      if (model.phase == Waiting) begin
        wait_length++;
      end else if (model.phase == 0) begin
        if (wait_length > 0 && wait_length < SLOT_CYCLES) seen_wait[wait_length]++;
        if (wait_length > 0 && last_slot_stretched) seen_stretch_in_row++;
        last_slot_stretched = wait_length > 0;
        wait_length = 0;
      end
    end
  end

  task automatic fail(input string text);
    rdg_unit_check_pkg::fail($sformatf("cycle %0d: %s", cycle, text));
  endtask

  task automatic check_flag(input string what, input bit value, input bit expected);
    check_bit($sformatf("cycle %0d: %s", cycle, what), value, expected);
  endtask

  task automatic compare_outputs();
    if (!rst_n) begin
      if (phase !== SLOT_CYCLES'(1) || aligned !== 1'b0 || phase_error !== 1'b0) begin
        fail($sformatf("in reset: phase %b aligned %b phase_error %b", phase, aligned,
                       phase_error));
      end
      return;
    end
    if (phase !== model.phase_vector()) begin
      fail($sformatf("phase %b, expected %b", phase, model.phase_vector()));
    end
    if (aligned !== model.aligned) fail($sformatf("aligned %b, expected %b", aligned, model.aligned));
    if (phase_error !== model.error) begin
      fail($sformatf("phase_error %b, expected %b", phase_error, model.error));
    end
  endtask

  // One falling edge: check the outputs, then drive the strobe of this clock
  task automatic tick(input bit sync = 1'b0);
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    compare_outputs();
    slot_sync = sync;
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  // Runs quietly until the model shows the given phase in the clock being driven
  task automatic wait_phase(input int target);
    do tick(); while (model.phase != target);
  endtask

  task automatic reset_timer();
    @(negedge clk);
    rst_n = 1'b0;
    slot_sync = 1'b0;
    ticks(2);
    @(negedge clk);
    compare_outputs();
    rst_n = 1'b1;
  endtask

  // A single-clock strobe in the clock being driven, which the next tick ends. The strobe
  // of the last tick is low, so this is a rising edge.
  task automatic pulse();
    slot_sync = 1'b1;
  endtask

  // From an edge in the clock just driven, counts the clocks to phase 0 and the waiting
  // clocks on the way, and checks the error pulse of the clock after the edge.
  task automatic measure_edge(input string what, input bit error_expected,
                              input int unsigned waits_expected, input bit align_expected);
    int unsigned clocks;
    int unsigned waits;
    bit error_seen;
    clocks = 0;
    waits  = 0;
    error_seen = 1'b0;
    do begin
      tick();
      clocks++;
      if (clocks == 1) error_seen = phase_error;
      else if (phase_error) fail($sformatf("%s: phase error %0d clocks after the edge", what, clocks));
      if (phase == '0) waits++;
      if (phase[0] && clocks < SLOT_CYCLES) begin
        fail($sformatf("%s: phase 0 %0d clocks after the edge", what, clocks));
      end
      if (align_expected && clocks < SLOT_CYCLES && aligned) begin
        fail($sformatf("%s: aligned %0d clocks after the first edge", what, clocks));
      end
    end while (!phase[0] && clocks < 4 * SLOT_CYCLES);
    check_value($sformatf("cycle %0d: %s, clocks from the edge to phase 0", cycle, what), clocks,
                SLOT_CYCLES);
    check_value($sformatf("cycle %0d: %s, waiting clocks", cycle, what), waits, waits_expected);
    check_flag($sformatf("%s, phase error", what), error_seen, error_expected);
    if (align_expected) check_flag($sformatf("%s, aligned at phase 0", what), aligned, 1'b1);
  endtask

  // Scenarios
  task automatic test_first_edge();
    for (int unsigned k = 0; k < SLOT_CYCLES; k++) begin
      reset_timer();
      ticks(k);
      check_flag($sformatf("free-running phase %0d before the first edge", k), phase[k], 1'b1);
      check_flag("unaligned before the first edge", aligned, 1'b0);
      pulse();
      measure_edge($sformatf("first edge in phase %0d", k), 1'b0, k, 1'b1);
      ticks(3 * SLOT_CYCLES);
    end

    // A strobe already high in the first clock after reset is an edge
    @(negedge clk);
    rst_n = 1'b0;
    slot_sync = 1'b1;
    ticks(3);
    @(negedge clk);
    rst_n = 1'b1;
    slot_sync = 1'b1;
    measure_edge("edge in the first clock after reset", 1'b0, 0, 1'b1);
    ticks(2 * SLOT_CYCLES);
    slot_sync = 1'b0;
    ticks(2 * SLOT_CYCLES);
  endtask

  task automatic test_edge_in_each_phase();
    reset_timer();
    ticks(3);
    pulse();
    ticks(3 * SLOT_CYCLES);
    for (int unsigned k = 0; k < SLOT_CYCLES; k++) begin
      wait_phase(0);
      ticks(SLOT_CYCLES);
      wait_phase(k);
      pulse();
      measure_edge($sformatf("edge in phase %0d", k), k != 0, k, 1'b0);
    end
  endtask

  task automatic test_edge_in_wait();
    for (int unsigned k = 1; k < SLOT_CYCLES; k++) begin
      // After an edge in phase 7 the first waiting clock is the next one, where the strobe
      // would only be held, so that edge is tried from the second waiting clock on.
      for (int unsigned w = (k == SLOT_CYCLES - 1); w < k; w++) begin
        wait_phase(0);
        ticks(SLOT_CYCLES);
        wait_phase(k);
        pulse();
        wait_phase(Waiting);
        repeat (w) tick();
        check_flag($sformatf("waiting clock %0d after an edge in phase %0d", w, k), phase == '0,
                   1'b1);
        pulse();
        measure_edge($sformatf("edge in waiting clock %0d after phase %0d", w, k), 1'b1,
                     SLOT_CYCLES - 1, 1'b0);
      end
    end
  endtask

  task automatic test_held_high();
    int unsigned errors;
    int unsigned starts;
    wait_phase(0);
    ticks(SLOT_CYCLES);
    wait_phase(2);
    slot_sync = 1'b1;
    errors = 0;
    starts = 0;
    repeat (200) begin
      tick(1'b1);
      errors += phase_error;
      starts += phase[0];
    end
    tick();
    errors += phase_error;
    check_value($sformatf("cycle %0d: errors of a strobe held high", cycle), errors, 1);
    // Phase 0 eight clocks after the rise, then every slot
    check_value($sformatf("cycle %0d: slots begun while the strobe is high", cycle), starts,
                (200 - SLOT_CYCLES) / SLOT_CYCLES + 1);
    ticks(3 * SLOT_CYCLES);
  endtask

  task automatic test_close_pulses();
    int unsigned errors;
    int unsigned starts;
    int unsigned waits;
    int unsigned clocks;
    wait_phase(0);
    ticks(SLOT_CYCLES);
    wait_phase(3);
    errors = 0;
    starts = 0;
    waits  = 0;
    for (int unsigned n = 0; n < 20 * SLOT_CYCLES / 5; n++) begin
      slot_sync = 1'b1;
      repeat (5) begin
        tick();
        errors += phase_error;
        starts += phase[0];
        waits += phase == '0;
      end
    end
    check_value($sformatf("cycle %0d: slots begun among close pulses", cycle), starts, 0);
    check_value($sformatf("cycle %0d: errors of close pulses", cycle), errors,
                20 * SLOT_CYCLES / 5);
    // Phases 4 to 7 of the running slot, then nothing but waiting clocks
    check_value($sformatf("cycle %0d: waiting clocks among close pulses", cycle), waits,
                20 * SLOT_CYCLES - 4);

    // Phase 0 eight clocks after the last pulse, then one strobe in phase
    clocks = 5;
    do begin
      tick();
      clocks++;
    end while (!phase[0] && clocks < 4 * SLOT_CYCLES);
    check_value($sformatf("cycle %0d: clocks from the last close pulse to phase 0", cycle),
                clocks, SLOT_CYCLES);
    ticks(SLOT_CYCLES);
    check_flag("slots run again after close pulses", phase[0], 1'b1);
    pulse();
    measure_edge("strobe in phase after close pulses", 1'b0, 0, 1'b0);
  endtask

  // Random strobe patterns: strobes in phase, single pulses, bursts and held strobes
  task automatic test_random(input int unsigned segments);
    for (int unsigned s = 0; s < segments; s++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 2) begin
        reset_timer();
        ticks($urandom_range(2 * SLOT_CYCLES));
      end else if (pick < 30) begin
        repeat ($urandom_range(4, 1)) begin
          wait_phase(0);
          ticks($urandom_range(2) * SLOT_CYCLES);
          wait_phase(SLOT_CYCLES - 1);
          tick();
          pulse();
        end
      end else if (pick < 60) begin
        ticks($urandom_range(3 * SLOT_CYCLES));
        pulse();
      end else if (pick < 80) begin
        repeat ($urandom_range(6, 2)) begin
          ticks($urandom_range(2 * SLOT_CYCLES, 1));
          pulse();
        end
      end else if (pick < 90) begin
        ticks($urandom_range(SLOT_CYCLES));
        slot_sync = 1'b1;
        repeat ($urandom_range(40, 2)) tick(1'b1);
        tick();
      end else begin
        repeat ($urandom_range(20, 4)) tick(1'($urandom_range(1)));
        tick();
      end
    end
  endtask

  initial begin
    int unsigned segments;
    cycle = 0;
    rst_n = 1'b0;
    slot_sync = 1'b0;
    if (!$value$plusargs("segments=%d", segments)) segments = 20000;

    ticks(3);
    rst_n = 1'b1;
    test_first_edge();
    test_edge_in_each_phase();
    test_edge_in_wait();
    test_held_high();
    test_close_pulses();
    test_random(segments);
    ticks(4 * SLOT_CYCLES);

    $display("%0d clocks; edges in phases 0 to 7: %p, in waiting clocks: %0d; %0d errors",
             cycle, seen_edge_in_phase, seen_edge_in_wait, seen_error);
    $display("waits of 1 to 7 clocks: %p; stretched slots in a row: %0d", seen_wait,
             seen_stretch_in_row);
    for (int unsigned k = 0; k < SLOT_CYCLES; k++) begin
      if (seen_edge_in_phase[k] == 0) fail($sformatf("no edge in phase %0d", k));
      if (k > 0 && seen_wait[k] == 0) fail($sformatf("no wait of %0d clocks", k));
    end
    if (seen_edge_in_wait == 0 || seen_stretch_in_row == 0) fail("a strobe outcome was never seen");
    report_result();
    $finish;
  end

endmodule
