// Egress credit tracker against egress interface models and a model of the specification

module tb_ecrd;

  import rdg_pkg::*;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned McArea = NUM_SUBPORTS;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned MaxDelay = 4;
  localparam int Waiting = -1;

  logic                                                         clk;
  logic                                                         rst_n;
  logic           [SLOT_CYCLES-1:0]                             phase;
  logic                                                         aligned;
  logic           [NUM_OUTPUTS-1:0]                             output_enable;
  port_mode_e     [NUM_OUTPUTS-1:0]                             mode;
  logic           [NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0] limit;
  egress_report_t [NUM_OUTPUTS-1:0]                             report;
  decision_t      [NUM_OUTPUTS-1:0]                             decision;
  dequeue_t       [NUM_OUTPUTS-1:0]                             dequeue;
  logic           [NUM_OUTPUTS-1:0]                             reload;
  logic           [NUM_OUTPUTS-1:0][NUM_AREAS-1:0]              area_credit;
  logic           [NUM_OUTPUTS-1:0]                             uc_idle;
  logic           [NUM_OUTPUTS-1:0]                             overflow;

  rdg_ecrd dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (aligned),
      .output_enable_i(output_enable),
      .subport_mode_i (mode),
      .limit_i        (limit),
      .report_i       (report),
      .decision_i     (decision),
      .dequeue_i      (dequeue),
      .reload_i       (reload),
      .area_credit_o  (area_credit),
      .uc_idle_o      (uc_idle),
      .overflow_o     (overflow)
  );

  // Egress interface of each output: cells on their way, buffer and freed totals
  int unsigned in_flight       [NUM_OUTPUTS] [NUM_AREAS] [MaxDelay+1];
  int unsigned buffered        [NUM_OUTPUTS] [NUM_AREAS];
  int unsigned freed_total     [NUM_OUTPUTS] [NUM_AREAS];
  int unsigned last_sent_total [NUM_OUTPUTS] [NUM_AREAS];
  int unsigned report_pointer  [NUM_OUTPUTS];
  int unsigned delay;
  int unsigned drain_percent   [NUM_OUTPUTS] [NUM_AREAS];
  int unsigned send_percent;
  int unsigned loss_percent;
  int unsigned phantom_percent;
  bit          check_buffer;
  bit          random_subport;

  // Tracker model
  bit          model_based     [NUM_OUTPUTS] [NUM_AREAS];
  int unsigned model_sent      [NUM_OUTPUTS] [NUM_AREAS];
  int unsigned model_reported  [NUM_OUTPUTS] [NUM_AREAS];
  bit          model_credit    [NUM_OUTPUTS] [NUM_AREAS];
  bit          model_overflow  [NUM_OUTPUTS];
  bit          model_mc_active [NUM_OUTPUTS];
  bit          model_uc_idle   [NUM_OUTPUTS];
  int unsigned discard_percent;
  int unsigned refuse_percent;
  int unsigned cells_refused;
  bit          counted         [NUM_OUTPUTS];
  bit          refused         [NUM_OUTPUTS];
  int unsigned counted_area    [NUM_OUTPUTS];
  int unsigned cells_discarded;
  int unsigned reloads_done;
  int unsigned idle_seen;
  bit          hold_unicast    [NUM_OUTPUTS];
  bit          reload_next     [NUM_OUTPUTS];

  // Run state
  string       test_name;
  int          phase_index;
  int unsigned wait_left;
  int unsigned stretch_percent;
  int unsigned waits_seen;
  bit          reload_due      [NUM_OUTPUTS];
  longint      slot;
  longint      cycles;
  int unsigned cells_sent      [NUM_OUTPUTS] [NUM_AREAS];
  int unsigned peak_outstanding[NUM_OUTPUTS] [NUM_AREAS];
  int unsigned overflow_events;
  int unsigned reports_lost;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign phase = (phase_index == Waiting) ? '0 : phase_onehot(phase_index);

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles without the end of test %s", cycles, test_name);
    end
  end

  function automatic void fail(string text);
    rdg_unit_check_pkg::fail($sformatf("slot %0d: %s", slot, text));
    if (rdg_unit_check_pkg::errors >= MaxErrors) begin
      $fatal(1, "stopped after %0d errors", rdg_unit_check_pkg::errors);
    end
  endfunction

  function automatic bit all_based(int out);
    for (int area = 0; area < NUM_AREAS; area++) begin
      if (!model_based[out][area]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Credit as the specification defines it, from the model state and the limit. The
  // multicast area keeps its base through a reload of the unicast areas.
  function automatic void model_credit_update();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      model_mc_active[out] = output_enable[out] && (model_mc_active[out] || all_based(out));
      model_uc_idle[out]   = 1'b1;
      for (int area = 0; area < NUM_AREAS; area++) begin
        bit based;
        based = (area == McArea) ? model_mc_active[out] : all_based(out);
        model_credit[out][area] = output_enable[out] && based &&
            ((model_sent[out][area] - model_reported[out][area]) % 256) < limit[out][area];
        if (area != McArea && (area == 0 || mode[out] == MODE_SUBPORT) &&
            model_sent[out][area] % 256 != model_reported[out][area] % 256) begin
          model_uc_idle[out] = 1'b0;
        end
      end
    end
  endfunction

  function automatic void model_reset();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      model_overflow[out]  = 1'b0;
      model_mc_active[out] = 1'b0;
      model_uc_idle[out]   = 1'b1;
      for (int area = 0; area < NUM_AREAS; area++) begin
        model_based[out][area] = 1'b0;
        model_sent[out][area] = 0;
        model_reported[out][area] = 0;
        model_credit[out][area] = 1'b0;
      end
    end
  endfunction

  // Outputs of the tracker against the model, every clock
  function automatic void compare();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) begin
        if (area_credit[out][area] !== model_credit[out][area]) begin
          fail($sformatf(
               "output %0d area %0d credit %b, model %b",
               out,
               area,
               area_credit[out][area],
               model_credit[out][area]
               ));
        end
      end
      if (uc_idle[out] !== model_uc_idle[out]) begin
        fail($sformatf("output %0d unicast idle %b, model %b", out, uc_idle[out], model_uc_idle[out]
             ));
      end
      if (overflow[out] !== model_overflow[out]) begin
        fail($sformatf("output %0d overflow %b, model %b", out, overflow[out], model_overflow[out]
             ));
      end
    end
  endfunction

  // Area of a decision
  function automatic int unsigned decision_area(int out);
    if (decision[out].cell_type == CELL_MULTICAST) return McArea;
    return (mode[out] == MODE_SUBPORT) ? decision[out].subport : 0;
  endfunction

  // Decisions of the slot, driven during phase 4 where the model has credit
  function automatic void drive_decisions();
    decision_t next[NUM_OUTPUTS];
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      int unsigned area;
      next[out] = '0;
      area = $urandom_range(NUM_AREAS - 1);
      if (mode[out] == MODE_PORT && area != McArea) area = 0;
      if (hold_unicast[out]) area = McArea;
      if (area != McArea && $urandom_range(99) < discard_percent) begin
        // A flushed cell needs no egress credit
        next[out].valid = 1'b1;
        next[out].discard = 1'b1;
        next[out].cell_type = CELL_UNICAST;
        next[out].subport = SUBPORT_W'($urandom_range(NUM_SUBPORTS - 1));
        next[out].row = INPUT_W'($urandom_range(NUM_INPUTS - 1));
      end else if (model_credit[out][area] && $urandom_range(99) < send_percent) begin
        next[out].valid = 1'b1;
        next[out].cell_type = (area == McArea) ? CELL_MULTICAST : CELL_UNICAST;
        next[out].subport = (area == McArea) ? '0 : SUBPORT_W'(area);
        if (mode[out] == MODE_PORT && area != McArea && random_subport) begin
          next[out].subport = SUBPORT_W'($urandom_range(NUM_SUBPORTS - 1));
        end
        next[out].row = INPUT_W'($urandom_range(NUM_INPUTS - 1));
        next[out].cls = CLASS_W'($urandom_range(NUM_CLASSES - 1));
      end else begin
        // Fields other than valid are free while it is low
        next[out].row = INPUT_W'($urandom);
        next[out].subport = SUBPORT_W'($urandom);
      end
      decision[out] <= next[out];
    end
  endfunction

  // Departures counted at the end of phase 4. A refused dequeue (a double error in the pointer
  // memory) sends no cell to the egress interface.
  function automatic void count_decisions();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      int unsigned area;
      counted[out] = 1'b0;
      refused[out] = 1'b0;
      if (!decision[out].valid) continue;
      if (decision[out].discard) begin
        cells_discarded++;
        continue;
      end
      area = decision_area(out);
      model_sent[out][area] = (model_sent[out][area] + 1) % 256;
      counted[out] = 1'b1;
      counted_area[out] = area;
      if ($urandom_range(99) < refuse_percent) begin
        refused[out] = 1'b1;
        cells_refused++;
      end else begin
        in_flight[out][area][delay]++;
        cells_sent[out][area]++;
      end
    end
  endfunction

  // Dequeue results of the slot, driven for phase 7
  function automatic void drive_dequeues();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      dequeue_t next;
      next = '0;
      next.valid = counted[out] && !refused[out];
      next.cell_type = (counted_area[out] == McArea) ? CELL_MULTICAST : CELL_UNICAST;
      dequeue[out] <= next;
    end
  endfunction

  // The count of a refused dequeue is taken back at the end of phase 7, ahead of the report
  function automatic void take_refusals();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      int unsigned area;
      bit active;
      if (!refused[out]) continue;
      area = counted_area[out];
      active = (area == McArea) ? model_mc_active[out] : all_based(out);
      if (active) model_sent[out][area] = (model_sent[out][area] + 255) % 256;
      refused[out] = 1'b0;
      counted[out] = 1'b0;
    end
  endfunction

  // Egress interface: arrivals, drain and the report of the slot, driven for phase 7
  function automatic void egress_slot();
    egress_report_t next[NUM_OUTPUTS];
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      int chosen;
      for (int area = 0; area < NUM_AREAS; area++) begin
        buffered[out][area] += in_flight[out][area][0];
        for (int stage = 0; stage < MaxDelay; stage++) begin
          in_flight[out][area][stage] = in_flight[out][area][stage+1];
        end
        in_flight[out][area][MaxDelay] = 0;
        if (buffered[out][area] > 0 && $urandom_range(99) < drain_percent[out][area]) begin
          buffered[out][area]--;
          freed_total[out][area] = (freed_total[out][area] + 1) % 256;
        end
        if (check_buffer && all_based(out) && buffered[out][area] > limit[out][area]) begin
          fail($sformatf(
               "egress buffer of output %0d area %0d holds %0d cells over limit %0d",
               out,
               area,
               buffered[out][area],
               limit[out][area]
               ));
        end
      end
      if (phantom_percent != 0 && $urandom_range(999) < phantom_percent) begin
        // A faulty interface frees cells it never had
        chosen = $urandom_range(NUM_AREAS - 1);
        freed_total[out][chosen] = (freed_total[out][chosen] + 1 + $urandom_range(20)) % 256;
      end

      // Changed areas first in round-robin order, otherwise the next area
      chosen = -1;
      for (int step = 0; step < NUM_AREAS && chosen < 0; step++) begin
        int area;
        area = (report_pointer[out] + step) % NUM_AREAS;
        if (freed_total[out][area] != last_sent_total[out][area]) chosen = area;
      end
      if (chosen < 0) chosen = report_pointer[out];
      report_pointer[out] = (chosen + 1) % NUM_AREAS;
      next[out] = '0;
      next[out].area = AREA_W'(chosen);
      next[out].total = TOTAL_W'(freed_total[out][chosen]);
      next[out].empty = buffered[out][chosen] == 0;
      if ($urandom_range(99) < loss_percent) begin
        reports_lost++;
      end else begin
        next[out].valid = 1'b1;
        last_sent_total[out][chosen] = freed_total[out][chosen];
      end
      report[out] <= next[out];
    end
  endfunction

  // Reports taken at the end of phase 7
  function automatic void take_reports();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      int unsigned area;
      int unsigned moved;
      int unsigned outstanding;
      if (!report[out].valid || !output_enable[out]) continue;
      area = report[out].area;
      if (area == McArea ? !model_mc_active[out] : !all_based(out)) begin
        model_based[out][area] = report[out].empty;
        model_sent[out][area] = report[out].total;
        model_reported[out][area] = report[out].total;
        continue;
      end
      moved = (report[out].total - model_reported[out][area]) % 256;
      outstanding = (model_sent[out][area] - model_reported[out][area]) % 256;
      if (moved > outstanding) begin
        model_overflow[out] = 1'b1;
        overflow_events++;
        model_sent[out][area] = report[out].total;
      end
      model_reported[out][area] = report[out].total;
    end
  endfunction

  // Clock engine
  // Decisions are driven for phase 4 and reports for phase 7, and the model takes both at the
  // end of their phase, as the tracker does.
  always @(posedge clk) begin
    if (rst_n) begin
      compare();
      for (int out = 0; out < NUM_OUTPUTS; out++) model_overflow[out] = 1'b0;
      if (aligned) begin
        case (phase_index)
          0: begin
            for (int out = 0; out < NUM_OUTPUTS; out++) begin
              if (reload[out]) begin
                for (int area = 0; area < McArea; area++) model_based[out][area] = 1'b0;
              end
            end
            reload <= '0;
          end
          3: drive_decisions();
          4: begin
            count_decisions();
            for (int out = 0; out < NUM_OUTPUTS; out++) decision[out] <= '0;
          end
          6: begin
            egress_slot();
            drive_dequeues();
          end
          7: begin
            take_refusals();
            take_reports();
            for (int out = 0; out < NUM_OUTPUTS; out++) begin
              report[out].valid <= 1'b0;
              dequeue[out] <= '0;
              counted[out] = 1'b0;
              reload_due[out] = reload_next[out];
              reload_next[out] = 1'b0;
            end
            slot++;
          end
          default: ;
        endcase

        // With +stretch=N, N percent of the slots wait 1 to 7 clocks after phase 7. The
        // reload of the drain is driven in phase 0 alone, as the sequencer gates it.
        if (phase_index == SLOT_CYCLES - 1 && $urandom_range(99) < stretch_percent) begin
          wait_left = $urandom_range(SLOT_CYCLES - 1, 1);
          phase_index <= Waiting;
        end else if (phase_index == Waiting && --wait_left != 0) begin
          phase_index <= Waiting;
        end else begin
          phase_index <= (phase_index + 1) % SLOT_CYCLES;
        end
        if (phase_index == Waiting) waits_seen++;
        if ((phase_index == SLOT_CYCLES - 1 && wait_left == 0) ||
            (phase_index == Waiting && wait_left == 0)) begin
          for (int out = 0; out < NUM_OUTPUTS; out++) begin
            reload[out] <= reload_due[out];
            reload_due[out] = 1'b0;
          end
        end
      end
      for (int out = 0; out < NUM_OUTPUTS; out++) begin
        if (!output_enable[out]) begin
          for (int area = 0; area < NUM_AREAS; area++) model_based[out][area] = 1'b0;
        end
        for (int area = 0; area < NUM_AREAS; area++) begin
          int unsigned outstanding;
          outstanding = (model_sent[out][area] - model_reported[out][area]) % 256;
          if (all_based(out) && outstanding > peak_outstanding[out][area]) begin
            peak_outstanding[out][area] = outstanding;
          end
        end
      end
      model_credit_update();
    end
  end

  // Helpers of the scenarios
  task automatic wait_slots(int unsigned count);
    longint stop;
    stop = slot + count;
    while (slot < stop) @(posedge clk);
  endtask

  task automatic reset_dut();
    @(posedge clk);
    rst_n   <= 1'b0;
    aligned <= 1'b0;
    for (int out = 0; out < NUM_OUTPUTS; out++) decision[out] <= '0;
    reload <= '0;
    repeat (3) @(posedge clk);
    model_reset();
    phase_index <= 0;
    wait_left = 0;
    aligned <= 1'b1;
    rst_n <= 1'b1;
  endtask

  function automatic void set_limits(int unsigned low, int unsigned high);
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) begin
        limit[out][area] <= LIMIT_W'(low + $urandom_range(high - low));
      end
    end
  endfunction

  function automatic void set_drain(int unsigned low, int unsigned high);
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) begin
        drain_percent[out][area] = low + $urandom_range(high - low);
      end
    end
  endfunction

  task automatic enable_all();
    output_enable <= '1;
  endtask

  function automatic void check_credit_came(string when);
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      if (output_enable[out] && !all_based(out)) begin
        fail($sformatf("output %0d still waits for its base %s", out, when));
        for (int area = 0; area < NUM_AREAS; area++) begin
          $display("  area %0d based %b buffered %0d in flight %0d drain %0d", area,
                   model_based[out][area], buffered[out][area], in_flight[out][area][0],
                   drain_percent[out][area]);
        end
      end
    end
  endfunction

  // Scenarios
  task automatic run_enable();
    // Leftover cells in the egress buffers keep the base from forming at first
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) buffered[out][area] = $urandom_range(6);
    end
    set_limits(1, 12);
    set_drain(20, 60);
    // The first output is enabled in the first clock after reset
    output_enable[0] <= 1'b1;
    for (int out = 1; out < NUM_OUTPUTS; out++) begin
      wait_slots($urandom_range(20));
      output_enable[out] <= 1'b1;
    end
    wait_slots(400);
    check_credit_came("after 400 slots");
    for (int round = 0; round < 6; round++) begin
      int out;
      out = $urandom_range(NUM_OUTPUTS - 1);
      output_enable[out] <= 1'b0;
      wait_slots(1 + $urandom_range(6));
      output_enable[out] <= 1'b1;
      wait_slots(300);
      check_credit_came("after a re-enable");
    end
  endtask

  task automatic run_limits();
    enable_all();
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) begin
        limit[out][area] <= (out % 2 == 0) ? LIMIT_W'(1) : LIMIT_W'(255);
        drain_percent[out][area] = (out % 2 == 0) ? 60 : 8;
      end
    end
    send_percent = 100;
    wait_slots(6000);
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) begin
        int unsigned want;
        want = (out % 2 == 0) ? 1 : 255;
        if (peak_outstanding[out][area] != want) begin
          fail($sformatf(
               "output %0d area %0d peaked at %0d outstanding, limit %0d",
               out,
               area,
               peak_outstanding[out][area],
               want
               ));
        end
        if (cells_sent[out][area] <= 256) begin
          fail($sformatf(
               "output %0d area %0d sent only %0d cells, the totals did not wrap",
               out,
               area,
               cells_sent[out][area]
               ));
        end
      end
    end
    $display("limits 1 and 255: output 0 sent %0d cells to area 0, output 1 sent %0d",
             cells_sent[0][0], cells_sent[1][0]);
  endtask

  task automatic run_lost();
    enable_all();
    set_limits(1, 3);
    set_drain(30, 90);
    // Output 0 runs at limit 1, where every lost report holds its area until the next one
    for (int area = 0; area < NUM_AREAS; area++) limit[0][area] <= LIMIT_W'(1);
    loss_percent = 40;
    send_percent = 90;
    wait_slots(4000);
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) begin
        if (cells_sent[out][area] < 100) begin
          fail($sformatf("output %0d area %0d stalled after lost reports", out, area));
        end
      end
    end
    $display("lost reports: %0d lost, output 0 area 0 sent %0d cells at limit %0d", reports_lost,
             cells_sent[0][0], limit[0][0]);
  endtask

  task automatic run_overflow();
    enable_all();
    set_limits(2, 20);
    set_drain(20, 80);
    check_buffer = 1'b0;
    phantom_percent = 6;
    wait_slots(4000);
    $display("overflow: %0d events", overflow_events);
    if (overflow_events == 0) fail("no overflow seen");
  endtask

  // Mode changes as the drain makes them: unicast traffic stops, the unicast areas go idle,
  // the mode flips and a reload makes them wait for empty reports while multicast goes on.
  task automatic run_reload();
    int unsigned mc_before;
    enable_all();
    set_limits(1, 20);
    set_drain(20, 80);
    send_percent = 80;
    wait_slots(300);
    check_credit_came("before the mode changes");
    for (int round = 0; round < 12; round++) begin
      int out;
      int unsigned waited;
      out = $urandom_range(NUM_OUTPUTS - 1);
      hold_unicast[out] = 1'b1;
      discard_percent = (round % 3 == 0) ? 30 : 0;
      waited = 0;
      while (!model_uc_idle[out] && waited < 500) begin
        wait_slots(1);
        waited++;
      end
      if (!model_uc_idle[out]) fail($sformatf("output %0d never went idle", out));
      if (uc_idle[out] !== 1'b1) fail($sformatf("output %0d idle flag low when idle", out));
      idle_seen++;
      wait_slots($urandom_range(3));
      mode[out] <= (mode[out] == MODE_PORT) ? MODE_SUBPORT : MODE_PORT;
      reload_next[out] = 1'b1;
      wait_slots(2);
      for (int area = 0; area < McArea; area++) begin
        if (model_credit[out][area] && buffered[out][area] != 0) begin
          fail($sformatf("output %0d area %0d has credit before its empty report", out, area));
        end
      end
      if (!model_mc_active[out]) fail($sformatf("output %0d multicast stopped by a reload", out));
      mc_before = cells_sent[out][McArea];
      hold_unicast[out] = 1'b0;
      discard_percent = 0;
      wait_slots(200);
      if (cells_sent[out][McArea] == mc_before)
        fail($sformatf("output %0d sent no multicast", out));
      check_credit_came("after a reload");
      reloads_done++;
    end
    $display("reload: %0d reloads, %0d discarded cells, %0d idle checks", reloads_done,
             cells_discarded, idle_seen);
    if (cells_discarded == 0) fail("no discarded cell");
  endtask

  // Refused dequeues at limit 1 and higher: an area that lost its count to a refused dequeue
  // would stop at limit 1, so every area must keep sending.
  task automatic run_refused();
    enable_all();
    set_limits(1, 4);
    for (int area = 0; area < NUM_AREAS; area++) limit[0][area] <= LIMIT_W'(1);
    set_drain(30, 90);
    send_percent = 90;
    refuse_percent = 15;
    wait_slots(4000);
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      for (int area = 0; area < NUM_AREAS; area++) begin
        if (cells_sent[out][area] < 100) begin
          fail($sformatf("output %0d area %0d stalled after refused dequeues", out, area));
        end
      end
    end
    $display("refused dequeues: %0d refused, output 0 area 0 sent %0d cells at limit %0d",
             cells_refused, cells_sent[0][0], limit[0][0]);
    if (cells_refused == 0) fail("no refused dequeue");
  endtask

  task automatic run_random();
    set_limits(1, 255);
    set_drain(10, 100);
    loss_percent   = 10;
    random_subport = 1'b1;
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      mode[out] <= ($urandom_range(1) == 1) ? MODE_SUBPORT : MODE_PORT;
    end
    for (int round = 0; round < 8; round++) begin
      output_enable <= NUM_OUTPUTS'($urandom) | NUM_OUTPUTS'(1);
      send_percent = 20 + $urandom_range(80);
      discard_percent = (round % 2 == 0) ? 10 : 0;
      wait_slots(300 + $urandom_range(300));
      if (round == 4) begin
        $display("reset in mid-traffic at slot %0d", slot);
        output_enable <= '0;
        reset_dut();
        // Ports come back after the cells in flight have landed
        wait_slots(MaxDelay + 2);
      end
    end
    $display("random: %0d cells sent by output 0", cells_sent[0][0] + cells_sent[0][McArea]);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("delay=%d", delay)) delay = 2;
    if (!$value$plusargs("stretch=%d", stretch_percent)) stretch_percent = 0;
    wait_left = 0;
    waits_seen = 0;
    $display("test %s, %0d outputs, egress delay %0d slots", test_name, NUM_OUTPUTS, delay);
    slot = 0;
    cycles = 0;
    phase_index = 0;
    rst_n = 1'b0;
    aligned = 1'b0;
    output_enable = '0;
    for (int out = 0; out < NUM_OUTPUTS; out++) mode[out] = MODE_SUBPORT;
    limit = '1;
    report = '0;
    decision = '0;
    send_percent = 70;
    loss_percent = 0;
    phantom_percent = 0;
    check_buffer = 1'b1;
    random_subport = 1'b0;
    overflow_events = 0;
    reports_lost = 0;
    reload = '0;
    discard_percent = 0;
    refuse_percent = 0;
    cells_refused = 0;
    dequeue = '0;
    cells_discarded = 0;
    reloads_done = 0;
    idle_seen = 0;
    for (int out = 0; out < NUM_OUTPUTS; out++) begin
      hold_unicast[out] = 1'b0;
      reload_next[out] = 1'b0;
      reload_due[out] = 1'b0;
      counted[out] = 1'b0;
      refused[out] = 1'b0;
      counted_area[out] = 0;
      report_pointer[out] = 0;
      for (int area = 0; area < NUM_AREAS; area++) begin
        buffered[out][area] = 0;
        freed_total[out][area] = $urandom_range(255);
        last_sent_total[out][area] = 256;
        drain_percent[out][area] = 50;
        cells_sent[out][area] = 0;
        peak_outstanding[out][area] = 0;
        for (int stage = 0; stage <= MaxDelay; stage++) in_flight[out][area][stage] = 0;
      end
    end
    model_reset();
    reset_dut();

    case (test_name)
      "enable": run_enable();
      "limits": run_limits();
      "lost": run_lost();
      "overflow": run_overflow();
      "random": run_random();
      "refused": run_refused();
      "reload": run_reload();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d waiting clocks", waits_seen);
    if (stretch_percent != 0 && waits_seen == 0) fail("no waiting clock");
    report_result();
    $finish;
  end

endmodule
