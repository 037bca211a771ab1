// Slot timer and header receiver against a cycle model of the arrival path

module tb_hdr_rx;
  import rdg_pkg::*;
  import rdg_unit_check_pkg::check_bit;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::ref_crc4;
  import rdg_unit_check_pkg::ref_crc8;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned HalfPeriod = 3;
  localparam int unsigned WatchdogCycles = 400000;

  // Header fault kinds of the random traffic
  typedef enum int {
    FAULT_NONE,
    FAULT_CRC,
    FAULT_GROUP,
    FAULT_TWO_BITS,
    FAULT_NO_BITS,
    FAULT_UPPER_BIT,
    FAULT_MARKER
  } fault_e;

  // Expected outcome of one channel
  typedef struct {
    bit                     arrival;
    bit                     multicast;
    logic [NUM_OUTPUTS-1:0] fanout;
    logic [CLASS_W-1:0]     cls;
    logic [SUBPORT_W-1:0]   subport;
    bit                     immediate;
    bit                     crc_error;
    bit                     disabled_input;
    bit                     disabled_output;
    bit                     malformed;
    bit                     mc_empty;
    bit                     marker;
  } outcome_t;

  // Expected outcome of one egress field
  typedef struct {
    bit                 report;
    logic [AREA_W-1:0]  area;
    logic [TOTAL_W-1:0] total;
    bit                 empty;
    bit                 error;
  } field_outcome_t;

  logic clk = 1'b0;
  logic rst_n;
  logic slot_sync;

  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;
  logic phase_error;

  logic [GROUP_W-1:0] group_id;
  logic init_done;
  logic [NUM_INPUTS-1:0] hdr_valid;
  cell_header_t [NUM_INPUTS-1:0] hdr;
  egress_field_t [NUM_INPUTS-1:0] egress_field;
  logic [NUM_INPUTS-1:0] input_enable;
  logic [NUM_OUTPUTS-1:0] output_enable;
  logic [NUM_OUTPUTS-1:0] subport_mode;

  arrival_t [NUM_INPUTS-1:0] arrival;
  logic [NUM_INPUTS-1:0] immediate;
  egress_report_t [NUM_OUTPUTS-1:0] egress_report;
  logic [NUM_INPUTS-1:0] crc_error;
  logic [NUM_INPUTS-1:0] disabled_input;
  logic [NUM_INPUTS-1:0] disabled_output;
  logic [NUM_INPUTS-1:0] malformed;
  logic [NUM_INPUTS-1:0] mc_empty;
  logic [NUM_OUTPUTS-1:0] ecf_error;
  logic [NUM_INPUTS-1:0] left;
  logic all_left;

  always #(HalfPeriod) clk = ~clk;

  rdg_slot_timer u_timer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_sync_i  (slot_sync),
      .phase_o      (phase),
      .aligned_o    (aligned),
      .phase_error_o(phase_error)
  );

  rdg_hdr_rx u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .group_id_i       (group_id),
      .phase_i          (phase),
      .aligned_i        (aligned),
      .init_done_i      (init_done),
      .hdr_valid_i      (hdr_valid),
      .hdr_i            (hdr),
      .egress_field_i   (egress_field),
      .input_enable_i   (input_enable),
      .output_enable_i  (output_enable),
      .subport_mode_i   (subport_mode),
      .granted_i        ('1),
      .arrival_o        (arrival),
      .immediate_o      (immediate),
      .egress_report_o  (egress_report),
      .crc_error_o      (crc_error),
      .disabled_input_o (disabled_input),
      .disabled_output_o(disabled_output),
      .malformed_o      (malformed),
      .mc_empty_o       (mc_empty),
      .ecf_error_o      (ecf_error),
      .left_o           (left),
      .all_left_o       (all_left)
  );

  // Formats, packed by hand from the bit tables
  function automatic logic [31:0] make_header(input bit multicast, input logic [1:0] group,
                                              input logic [15:0] bitmap, input logic [2:0] cls,
                                              input logic [1:0] subport);
    logic [23:0] covered;
    covered = {multicast, group, bitmap, cls, subport};
    return {covered, ref_crc8(covered)};
  endfunction

  function automatic logic [15:0] make_field(input logic [2:0] area, input logic [7:0] total,
                                             input bit empty);
    logic [11:0] covered;
    covered = {area, total, empty};
    return {covered, ref_crc4(covered)};
  endfunction

  function automatic logic [15:0] unicast_bit(input int unsigned index);
    return 16'(1) << index;
  endfunction

  // Model state
  // The phase is -1 in a waiting clock. An edge in clock E makes clock E + 8 phase 0, and a
  // slot runs whole to its phase 7 and then waits for that clock.
  localparam int Waiting = -1;

  int unsigned cycle;

  int model_phase;
  bit model_aligned;
  bit expect_phase_error;
  longint model_clock;
  longint model_due;
  bit model_last_sync;
  bit model_edge_seen;

  bit sample_live;
  logic [NUM_INPUTS-1:0] sample_valid;
  logic [NUM_INPUTS-1:0][31:0] sample_header;
  logic [NUM_INPUTS-1:0][15:0] sample_field;

  outcome_t expect_channel[NUM_INPUTS];
  logic [NUM_INPUTS-1:0] model_left;
  bit model_all_left;
  field_outcome_t expect_field[NUM_OUTPUTS];

  // Stimulus plan for the next phase 5
  bit plan_ready;
  bit plan_taken;
  logic [NUM_INPUTS-1:0] plan_valid;
  logic [NUM_INPUTS-1:0][31:0] plan_header;
  logic [NUM_INPUTS-1:0][15:0] plan_field;
  bit strobe_request;

  // Event tallies of the random traffic
  int unsigned seen_arrival;
  int unsigned seen_unicast;
  int unsigned seen_multicast;
  int unsigned seen_immediate;
  int unsigned seen_crc_error;
  int unsigned seen_disabled_input;
  int unsigned seen_disabled_output;
  int unsigned seen_malformed;
  int unsigned seen_marker;
  int unsigned seen_all_left;
  int unsigned seen_all_left_disabled;
  int unsigned seen_report;
  int unsigned seen_ecf_error;
  int unsigned seen_boundary;
  int unsigned seen_boundary_stretched;
  int unsigned seen_wait;
  bit boundary_passed;
  int unsigned stretch_percent;
  bit stretching;

  function automatic outcome_t predict_channel(input int unsigned channel, input bit valid,
                                               input logic [31:0] header);
    outcome_t result;
    bit multicast;
    logic [15:0] bitmap;
    int unsigned local_count;
    bit upper;
    bit lost;
    int unsigned target;

    result = '{default: '0};
    if (!valid) return result;
    if (ref_crc8(header[31:8]) == header[7:0] && !header[31] && header[28:13] == '0) begin
      result.marker = 1'b1;
      return result;
    end
    if (!input_enable[channel]) begin
      result.disabled_input = 1'b1;
      return result;
    end
    if (ref_crc8(header[31:8]) != header[7:0]) begin
      result.crc_error = 1'b1;
      return result;
    end
    if (header[30:29] != group_id) return result;

    multicast = header[31];
    bitmap = header[28:13];
    local_count = 0;
    upper = 1'b0;
    target = 0;
    for (int unsigned b = 0; b < 16; b++) begin
      if (bitmap[b]) begin
        if (b >= NUM_OUTPUTS) begin
          upper = 1'b1;
        end else begin
          local_count++;
          target = b;
        end
      end
    end
    if (upper || (!multicast && local_count != 1)) begin
      result.malformed = 1'b1;
      return result;
    end

    lost = 1'b0;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      if (bitmap[o] && !output_enable[o]) lost = 1'b1;
      if (bitmap[o] && output_enable[o]) result.fanout[o] = 1'b1;
    end
    result.disabled_output = lost;
    if (result.fanout == '0) begin
      if (multicast) begin
        result.mc_empty  = 1'b1;
        result.immediate = 1'b1;
      end
      return result;
    end

    result.arrival = 1'b1;
    result.multicast = multicast;
    result.cls = header[12:10];
    if (!multicast && subport_mode[target]) result.subport = header[9:8];
    return result;
  endfunction

  // Left bits of the plane switch-over
  // Every clause of the rule is spelled out on its own, so that the model does not share
  // the receiver's one-line form.
  function automatic void update_left();
    bit crc_good;
    bit left_after;
    bit all;
    if (sample_live) begin
      for (int i = 0; i < NUM_INPUTS; i++) begin
        crc_good = ref_crc8(sample_header[i][31:8]) == sample_header[i][7:0];
        if (!sample_valid[i]) left_after = 1'b0;
        else if (!crc_good) left_after = model_left[i];
        else if (!sample_header[i][31] && sample_header[i][28:13] == 16'h0000) left_after = 1'b1;
        else left_after = 1'b0;
        model_left[i] = left_after;
      end
    end
    if (model_aligned) begin
      all = 1'b1;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        if (input_enable[i] && !model_left[i]) all = 1'b0;
      end
      model_all_left = all;
    end
  endfunction

  function automatic field_outcome_t predict_field(input int unsigned output_index);
    field_outcome_t result;
    int unsigned channel;
    logic [15:0] field;

    result  = '{default: '0};
    channel = int'(group_id) * NUM_OUTPUTS + output_index;
    if (!sample_live || channel >= NUM_INPUTS || !output_enable[output_index]) return result;
    field = sample_field[channel];
    if (ref_crc4(field[15:4]) != field[3:0] || field[15:13] > 3'd4) begin
      result.error = 1'b1;
      return result;
    end
    result.report = 1'b1;
    result.area   = field[15:13];
    result.total  = field[12:5];
    result.empty  = field[4];
    return result;
  endfunction

  // Slot timer of the model, one rising clock edge
  function automatic void step_slot(input bit sync);
    bit rise;
    int next;
    rise = sync && !model_last_sync;
    expect_phase_error = rise && model_edge_seen && model_phase != 0;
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

  function automatic logic [SLOT_CYCLES-1:0] model_phase_vector();
    return (model_phase == Waiting) ? '0 : phase_onehot(model_phase);
  endfunction

  // Cycle model
  // The expectations made at a rising edge are compared at the next falling edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_phase = 0;
      model_aligned = 1'b0;
      model_clock = 0;
      model_due = -1;
      model_last_sync = 1'b0;
      model_edge_seen = 1'b0;
      expect_phase_error = 1'b0;
      sample_live = 1'b0;
      model_left = '0;
      model_all_left = 1'b0;
      for (int i = 0; i < NUM_INPUTS; i++) expect_channel[i] = '{default: '0};
      for (int o = 0; o < NUM_OUTPUTS; o++) expect_field[o] = '{default: '0};
    end else begin
      for (int i = 0; i < NUM_INPUTS; i++) expect_channel[i] = '{default: '0};
      for (int o = 0; o < NUM_OUTPUTS; o++) expect_field[o] = '{default: '0};
      if (model_phase == 6) begin
        for (int i = 0; i < NUM_INPUTS; i++) begin
          expect_channel[i] = predict_channel(i, sample_live && sample_valid[i], sample_header[i]);
        end
        update_left();
        for (int o = 0; o < NUM_OUTPUTS; o++) expect_field[o] = predict_field(o);
      end

      if (model_phase == 5) begin
        sample_live  = model_aligned && init_done;
        sample_valid = hdr_valid;
        for (int i = 0; i < NUM_INPUTS; i++) begin
          sample_header[i] = hdr[i];
          sample_field[i]  = egress_field[i];
        end
      end

      boundary_passed = model_aligned && model_phase == SLOT_CYCLES - 1;
      step_slot(slot_sync);
      seen_wait += model_phase == Waiting;
      seen_boundary_stretched += boundary_passed && model_phase == Waiting;
    end
  end

  task automatic fail(input string text);
    rdg_unit_check_pkg::fail($sformatf("cycle %0d: %s", cycle, text));
  endtask

  // The slot boundary is the end of an aligned phase 7, whatever the strobe does, and
  // waiting clocks follow it when an edge is pending.
  task automatic check_boundary();
    bit expected;
    expected = model_aligned && model_phase == SLOT_CYCLES - 1;
    if ((aligned && phase[SLOT_CYCLES-1]) !== expected) begin
      fail($sformatf("boundary %b, expected %b", aligned && phase[SLOT_CYCLES-1], expected));
    end
    seen_boundary += expected;
  endtask

  task automatic compare_outputs();
    if (!$onehot0(phase)) fail($sformatf("phase %b has more than one bit", phase));
    if (aligned !== model_aligned)
      fail($sformatf("aligned %b, expected %b", aligned, model_aligned));
    if (phase !== model_phase_vector()) begin
      fail($sformatf("phase %b, expected phase %0d", phase, model_phase));
    end
    if (phase_error !== expect_phase_error) begin
      fail($sformatf("phase_error %b, expected %b", phase_error, expect_phase_error));
    end

    for (int i = 0; i < NUM_INPUTS; i++) begin
      outcome_t e;
      e = expect_channel[i];
      if (arrival[i].valid !== e.arrival) begin
        fail($sformatf("channel %0d arrival valid %b, expected %b", i, arrival[i].valid, e.arrival
             ));
      end else if (e.arrival) begin
        if (arrival[i].cell_type !== (e.multicast ? CELL_MULTICAST : CELL_UNICAST) ||
            arrival[i].fanout !== e.fanout || arrival[i].cls !== e.cls ||
            arrival[i].subport !== e.subport) begin
          fail($sformatf(
               "channel %0d arrival %p, expected type %0d fanout %b class %0d sub-port %0d",
               i,
               arrival[i],
               e.multicast,
               e.fanout,
               e.cls,
               e.subport
               ));
        end
      end
      if (immediate[i] !== e.immediate) begin
        fail($sformatf("channel %0d immediate %b, expected %b", i, immediate[i], e.immediate));
      end
      if (crc_error[i] !== e.crc_error) begin
        fail($sformatf("channel %0d crc_error %b, expected %b", i, crc_error[i], e.crc_error));
      end
      if (disabled_input[i] !== e.disabled_input) begin
        fail($sformatf(
             "channel %0d disabled_input %b, expected %b", i, disabled_input[i], e.disabled_input));
      end
      if (disabled_output[i] !== e.disabled_output) begin
        fail($sformatf(
             "channel %0d disabled_output %b, expected %b", i, disabled_output[i], e.disabled_output
             ));
      end
      if (malformed[i] !== e.malformed) begin
        fail($sformatf("channel %0d malformed %b, expected %b", i, malformed[i], e.malformed));
      end
      if (mc_empty[i] !== e.mc_empty) begin
        fail($sformatf("channel %0d mc_empty %b, expected %b", i, mc_empty[i], e.mc_empty));
      end
    end

    if (left !== model_left) fail($sformatf("left %h, expected %h", left, model_left));
    if (all_left !== model_all_left) begin
      fail($sformatf("all_left %b, expected %b", all_left, model_all_left));
    end

    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      field_outcome_t e;
      e = expect_field[o];
      if (egress_report[o].valid !== e.report) begin
        fail($sformatf(
             "output %0d report valid %b, expected %b", o, egress_report[o].valid, e.report));
      end else if (e.report) begin
        if (egress_report[o].area !== e.area || egress_report[o].total !== e.total ||
            egress_report[o].empty !== e.empty) begin
          fail($sformatf(
               "output %0d report %p, expected area %0d total %0d empty %b",
               o,
               egress_report[o],
               e.area,
               e.total,
               e.empty
               ));
        end
      end
      if (ecf_error[o] !== e.error) begin
        fail($sformatf("output %0d ecf_error %b, expected %b", o, ecf_error[o], e.error));
      end
    end
  endtask

  task automatic tally();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (arrival[i].valid) begin
        seen_arrival++;
        if (arrival[i].cell_type == CELL_MULTICAST) seen_multicast++;
        else seen_unicast++;
      end
      seen_immediate += immediate[i];
      seen_crc_error += crc_error[i];
      seen_disabled_input += disabled_input[i];
      seen_disabled_output += disabled_output[i];
      seen_malformed += malformed[i];
      seen_marker += expect_channel[i].marker;
    end
    if (phase[SLOT_CYCLES-1] && aligned) begin
      seen_all_left += all_left;
      seen_all_left_disabled += all_left && (left | input_enable) != '1;
    end
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      seen_report += egress_report[o].valid;
      seen_ecf_error += ecf_error[o];
    end
  endtask

  // Junk outside phase 5 looks like good traffic, so a capture in the wrong phase shows.
  task automatic drive_junk();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      hdr_valid[i] = 1'b1;
      hdr[i] = make_header(
          1'b0,
          group_id,
          unicast_bit(
              $urandom_range(NUM_OUTPUTS - 1)
          ),
          3'($urandom()),
          2'($urandom())
      );
      egress_field[i] = make_field(3'($urandom_range(4)), 8'($urandom()), 1'($urandom()));
    end
  endtask

  // One falling edge: check the outputs, then drive this clock's inputs
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    compare_outputs();
    tally();

    if (stretching && $urandom_range(99) < stretch_percent) strobe_request = 1'b1;
    slot_sync = strobe_request;
    strobe_request = 1'b0;
    check_boundary();
    if (model_phase == 5 && plan_ready) begin
      hdr_valid = plan_valid;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        hdr[i] = plan_header[i];
        egress_field[i] = plan_field[i];
      end
      plan_ready = 1'b0;
      plan_taken = 1'b1;
    end else begin
      drive_junk();
    end
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  task automatic wait_phase(input int unsigned target);
    do tick(); while (model_phase != target);
  endtask

  // Drives the strobe in the next clock of the given phase
  task automatic strobe_at(input int unsigned target);
    wait_phase((target + SLOT_CYCLES - 1) % SLOT_CYCLES);
    strobe_request = 1'b1;
    tick();
  endtask

  task automatic clear_plan();
    plan_valid = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_header[i] = make_header(1'b0, group_id, 16'h0001, 3'd0, 2'd0);
      plan_field[i]  = 16'h0000;
    end
  endtask

  // Hands the plan to the next phase 5 and waits until its results are on the outputs
  task automatic run_plan();
    plan_ready = 1'b1;
    plan_taken = 1'b0;
    do tick(); while (!(plan_taken && model_phase == 7));
  endtask

  task automatic check_flag(input string what, input bit value, input bit expected);
    check_bit($sformatf("cycle %0d: %s", cycle, what), value, expected);
  endtask

  // Every output of the receiver is zero
  task automatic check_quiet(input string when);
    if (arrival !== '0 || immediate !== '0 || egress_report !== '0 || crc_error !== '0 ||
        disabled_input !== '0 || disabled_output !== '0 || malformed !== '0 ||
        mc_empty !== '0 || ecf_error !== '0) begin
      fail($sformatf("outputs active %s", when));
    end
  endtask

  function automatic logic [15:0] random_multicast_bitmap();
    logic [15:0] bitmap;
    case ($urandom_range(
        3
    ))
      0: bitmap = '0;
      1: bitmap = unicast_bit($urandom_range(NUM_OUTPUTS - 1));
      2: bitmap = 16'((1 << NUM_OUTPUTS) - 1);
      default: bitmap = 16'($urandom()) & 16'((1 << NUM_OUTPUTS) - 1);
    endcase
    return bitmap;
  endfunction

  function automatic logic [31:0] random_header();
    bit multicast;
    logic [1:0] group;
    logic [15:0] bitmap;
    logic [31:0] header;
    fault_e fault;
    int unsigned pick;
    int unsigned first;

    multicast = $urandom_range(1);
    group = group_id;
    bitmap = multicast ? random_multicast_bitmap() : unicast_bit($urandom_range(NUM_OUTPUTS - 1));
    pick = $urandom_range(99);
    if (pick < 60) fault = FAULT_NONE;
    else if (pick < 70) fault = FAULT_CRC;
    else if (pick < 80) fault = FAULT_GROUP;
    else if (pick < 87) fault = FAULT_TWO_BITS;
    else if (pick < 93) fault = FAULT_NO_BITS;
    else if (pick < 96) fault = FAULT_UPPER_BIT;
    else fault = FAULT_MARKER;

    case (fault)
      FAULT_GROUP: group = group_id + 2'($urandom_range(3, 1));
      FAULT_TWO_BITS: begin
        if (NUM_OUTPUTS > 1) begin
          first  = $urandom_range(NUM_OUTPUTS - 2);
          bitmap = unicast_bit(first) | unicast_bit($urandom_range(NUM_OUTPUTS - 1, first + 1));
        end
      end
      FAULT_NO_BITS: bitmap = '0;
      FAULT_MARKER: begin
        multicast = 1'b0;
        bitmap = '0;
        group = 2'($urandom());
      end
      FAULT_UPPER_BIT: begin
        if (NUM_OUTPUTS < 16) bitmap = bitmap | unicast_bit($urandom_range(15, NUM_OUTPUTS));
      end
      default: ;
    endcase

    header = make_header(multicast, group, bitmap, 3'($urandom()), 2'($urandom()));
    if (fault == FAULT_CRC) header = header ^ (32'(1) << $urandom_range(31));
    return header;
  endfunction

  function automatic logic [15:0] random_field();
    int unsigned pick;
    logic [15:0] field;
    pick  = $urandom_range(99);
    field = make_field(3'($urandom_range(4)), 8'($urandom()), 1'($urandom()));
    if (pick >= 70 && pick < 80) field = field ^ (16'(1) << $urandom_range(15));
    else if (pick >= 80 && pick < 90)
      field = make_field(3'($urandom_range(7, 5)), 8'($urandom()), 1'($urandom()));
    else if (pick >= 90) field = 16'($urandom());
    return field;
  endfunction

  // A plane marker with random ignored fields, sometimes with a CRC error
  function automatic logic [31:0] random_marker(input int unsigned crc_percent);
    logic [31:0] header;
    header = make_header(1'b0, 2'($urandom()), 16'h0000, 3'($urandom()), 2'($urandom()));
    if ($urandom_range(99) < crc_percent) header = header ^ (32'(1) << $urandom_range(31));
    return header;
  endfunction

  // One slot in four is a switch-over slot, in which most inputs send markers, so that the
  // left bits stay set over several slots and all_left is seen high.
  task automatic random_plan();
    bit switching;
    switching = $urandom_range(3) == 0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_valid[i]  = $urandom_range(99) < 85;
      plan_header[i] = random_header();
      plan_field[i]  = random_field();
      if (switching && $urandom_range(99) < 95) begin
        plan_valid[i]  = 1'b1;
        plan_header[i] = random_marker(3);
      end
    end
  endtask

  task automatic random_config();
    for (int i = 0; i < NUM_INPUTS; i++) input_enable[i] = $urandom_range(99) < 90;
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      output_enable[o] = $urandom_range(99) < 80;
      subport_mode[o]  = $urandom_range(1);
    end
  endtask

  task automatic reset_and_align();
    rst_n = 1'b0;
    ticks(3);
    rst_n = 1'b1;
    strobe_request = 1'b1;
    do tick(); while (!aligned);
  endtask

  // Scenarios
  task automatic test_unaligned();
    // Good headers at every clock are ignored until the first strobe.
    input_enable = '1;
    output_enable = '1;
    init_done = 1'b1;
    repeat (3 * SLOT_CYCLES) begin
      tick();
      check_flag("aligned before the first strobe", aligned, 1'b0);
      check_quiet("before alignment");
    end
  endtask

  task automatic test_strobe();
    int unsigned errors_seen;
    int unsigned clocks;
    // First strobe aligns silently, wherever the counter is, from phase 0 eight clocks later
    ticks($urandom_range(SLOT_CYCLES - 1));
    strobe_request = 1'b1;
    tick();
    for (clocks = 1; clocks <= SLOT_CYCLES; clocks++) begin
      tick();
      if (clocks == 1) check_flag("phase error on the first strobe", phase_error, 1'b0);
      if (clocks < SLOT_CYCLES) check_flag("aligned before the first whole slot", aligned, 1'b0);
    end
    check_flag("aligned after the first strobe", aligned, 1'b1);
    check_flag("phase 0 eight clocks after the first strobe", phase[0], 1'b1);

    // A strobe in each phase, with a slot between strobes. The slot goes on to its phase 7,
    // and the counter waits for phase 0 eight clocks after the strobe.
    for (int unsigned k = 0; k < SLOT_CYCLES; k++) begin
      wait_phase(0);
      ticks(SLOT_CYCLES);
      strobe_at(k);
      tick();
      check_flag($sformatf("phase error after a strobe in phase %0d", k), phase_error, k != 0);
      check_flag($sformatf("slot goes on after a strobe in phase %0d", k),
                 (k < SLOT_CYCLES - 1) ? phase[k+1] : phase == '0, 1'b1);
      for (clocks = 1; clocks < SLOT_CYCLES && !phase[0]; clocks++) tick();
      check_flag($sformatf("phase 0 eight clocks after a strobe in phase %0d", k),
                 clocks == SLOT_CYCLES && phase[0], 1'b1);
    end

    // Strobes every slot, then every third slot, all in phase
    errors_seen = 0;
    for (int unsigned s = 0; s < 12; s++) begin
      if (s < 6 || s % 3 == 0) begin
        strobe_at(0);
      end else begin
        wait_phase(0);
      end
      tick();
      errors_seen += phase_error;
    end
    check_flag("phase error on in-phase strobes", errors_seen != 0, 1'b0);
  endtask

  task automatic test_directed();
    int unsigned off_output;
    int unsigned mode_output;
    int unsigned port_output;
    logic [1:0] other;
    logic [15:0] all_local;

    all_local = 16'((1 << NUM_OUTPUTS) - 1);
    other = group_id + 2'd1;
    off_output = NUM_OUTPUTS - 1;
    mode_output = 0;
    port_output = (NUM_OUTPUTS > 2) ? 1 : 0;
    input_enable = '1;
    input_enable[1] = 1'b0;
    input_enable[13] = 1'b0;
    output_enable = '1;
    output_enable[off_output] = 1'b0;
    subport_mode = '0;
    subport_mode[mode_output] = 1'b1;
    clear_plan();

    for (int i = 0; i < 16; i++) plan_valid[i] = 1'b1;
    // 0: good unicast to a sub-port mode output
    plan_header[0] = make_header(1'b0, group_id, unicast_bit(mode_output), 3'd5, 2'd3);
    // 1: disabled input
    plan_header[1] = make_header(1'b1, group_id, all_local, 3'd0, 2'd0);
    // 2: bad CRC
    plan_header[2] = make_header(1'b1, group_id, all_local, 3'd1, 2'd0) ^ 32'h0000_0001;
    // 3: another group's header, ignored
    plan_header[3] = make_header(1'b0, other, unicast_bit(0), 3'd2, 2'd0);
    // 4: unicast with two bits
    plan_header[4] = make_header(1'b0, group_id, 16'b11, 3'd3, 2'd0);
    // 5: unicast with no bit, a plane marker
    plan_header[5] = make_header(1'b0, group_id, 16'b0, 3'd3, 2'd0);
    // 6: a bit at or above NUM_OUTPUTS, or a second unicast bit at full size
    plan_header[6] = (NUM_OUTPUTS < 16) ?
        make_header(1'b1, group_id, unicast_bit(NUM_OUTPUTS) | 16'b1, 3'd4, 2'd0) :
        make_header(1'b0, group_id, 16'h8001, 3'd4, 2'd0);
    // 7: unicast to a disabled output, dropped
    plan_header[7] = make_header(1'b0, group_id, unicast_bit(off_output), 3'd6, 2'd2);
    // 8: multicast only to a disabled output, an immediate release
    plan_header[8] = make_header(1'b1, group_id, unicast_bit(off_output), 3'd7, 2'd0);
    // 9: multicast to all outputs, the disabled one filtered out
    plan_header[9] = make_header(1'b1, group_id, all_local, 3'd2, 2'd0);
    // 10: multicast with an empty bitmap, an immediate release
    plan_header[10] = make_header(1'b1, group_id, 16'b0, 3'd1, 2'd0);
    // 11: multicast to the enabled outputs alone
    plan_header[11] = make_header(1'b1, group_id, all_local & ~unicast_bit(off_output), 3'd0, 2'd0);
    // 12: unicast to a port-mode output keeps sub-port 0
    plan_header[12] = make_header(1'b0, group_id, unicast_bit(port_output), 3'd4, 2'd2);
    // 13: disabled input with a bad CRC counts as a disabled input
    plan_header[13] = make_header(1'b0, group_id, unicast_bit(0), 3'd0, 2'd0) ^ 32'h8000_0000;
    // 14: bad CRC of another group's header counts as a CRC error
    plan_header[14] = make_header(1'b0, other, unicast_bit(0), 3'd0, 2'd0) ^ 32'h0000_0100;
    // 15: malformed header of another group is ignored
    plan_header[15] = make_header(1'b0, other, 16'b11, 3'd0, 2'd0);
    for (int i = 16; i < NUM_INPUTS; i++) begin
      plan_valid[i]  = 1'b0;
      plan_header[i] = make_header(1'b0, group_id, unicast_bit(0), 3'd0, 2'd0);
    end

    // Egress fields: good, bad check, invalid area with a good check, disabled port
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      int unsigned channel;
      channel = int'(group_id) * NUM_OUTPUTS + o;
      if (channel < NUM_INPUTS) begin
        case (o % 4)
          0: plan_field[channel] = make_field(3'd4, 8'd200, 1'b1);
          1: plan_field[channel] = make_field(3'd2, 8'd17, 1'b0) ^ 16'h0001;
          2: plan_field[channel] = make_field(3'd5, 8'd3, 1'b0);
          default: plan_field[channel] = make_field(3'd0, 8'd9, 1'b0);
        endcase
      end
    end
    if (int'(group_id) * NUM_OUTPUTS + off_output < NUM_INPUTS) begin
      plan_field[int'(group_id)*NUM_OUTPUTS+off_output] = 16'hffff;
    end

    run_plan();

    // Explicit outcomes, beside the model's
    check_flag("0 accepted", arrival[0].valid, 1'b1);
    check_flag("0 keeps sub-port 3", arrival[0].subport == 2'd3, 1'b1);
    check_flag("0 fan-out", arrival[0].fanout == NUM_OUTPUTS'(1 << mode_output), 1'b1);
    check_flag("1 disabled input", disabled_input[1], 1'b1);
    check_flag("1 dropped", arrival[1].valid, 1'b0);
    check_flag("2 CRC error", crc_error[2], 1'b1);
    check_flag("2 dropped", arrival[2].valid, 1'b0);
    check_flag("3 ignored", {arrival[3].valid, crc_error[3], malformed[3]} == '0, 1'b1);
    check_flag("4 malformed", malformed[4], 1'b1);
    check_flag("5 plane marker, no event",
               {arrival[5].valid, immediate[5], crc_error[5], disabled_input[5], malformed[5],
                disabled_output[5], mc_empty[5]} == '0 && left[5], 1'b1);
    check_flag("6 malformed", malformed[6], 1'b1);
    check_flag("7 disabled output", disabled_output[7], 1'b1);
    check_flag("7 dropped", arrival[7].valid || immediate[7] || mc_empty[7], 1'b0);
    check_flag("8 disabled output", disabled_output[8], 1'b1);
    check_flag("8 immediate", immediate[8] && mc_empty[8], 1'b1);
    check_flag("8 not queued", arrival[8].valid, 1'b0);
    check_flag("9 disabled output", disabled_output[9], 1'b1);
    check_flag("9 filtered",
               arrival[9].valid && arrival[9].fanout == NUM_OUTPUTS'(all_local & ~unicast_bit(
               off_output)), 1'b1);
    check_flag("10 immediate", immediate[10] && mc_empty[10] && !disabled_output[10], 1'b1);
    check_flag("11 accepted whole", arrival[11].valid && !disabled_output[11], 1'b1);
    check_flag("12 sub-port 0", arrival[12].valid && arrival[12].subport == 2'd0, 1'b1);
    check_flag("13 disabled input first", disabled_input[13] && !crc_error[13], 1'b1);
    check_flag("14 CRC before group", crc_error[14], 1'b1);
    check_flag("15 ignored", malformed[15] || arrival[15].valid, 1'b0);
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      int unsigned channel;
      channel = int'(group_id) * NUM_OUTPUTS + o;
      if (channel >= NUM_INPUTS) continue;
      if (o == off_output) begin
        check_flag($sformatf("field %0d of a disabled port", o),
                   egress_report[o].valid || ecf_error[o], 1'b0);
      end else begin
        case (o % 4)
          0:
          check_flag($sformatf("field %0d reported", o),
                     egress_report[o].valid &&
                        egress_report[o].area == 3'd4 && egress_report[o].total == 8'd200 &&
                        egress_report[o].empty,
                     1'b1);
          1: check_flag($sformatf("field %0d bad check", o), ecf_error[o], 1'b1);
          2: check_flag($sformatf("field %0d invalid area", o), ecf_error[o], 1'b1);
          default: check_flag($sformatf("field %0d reported", o), egress_report[o].valid, 1'b1);
        endcase
      end
    end
  endtask

  // A bad CRC and headers to a disabled port beside a good multicast, in one slot
  task automatic test_same_slot();
    int unsigned off_output;
    logic [15:0] all_local;
    all_local = 16'((1 << NUM_OUTPUTS) - 1);
    off_output = 0;
    input_enable = '1;
    output_enable = '1;
    output_enable[off_output] = 1'b0;
    clear_plan();
    plan_valid[0] = 1'b1;
    plan_header[0] = make_header(1'b0, group_id, unicast_bit(1), 3'd0, 2'd0) ^ 32'h0010_0000;
    plan_valid[1] = 1'b1;
    plan_header[1] = make_header(1'b0, group_id, unicast_bit(off_output), 3'd0, 2'd0);
    plan_valid[2] = 1'b1;
    plan_header[2] = make_header(1'b1, group_id, unicast_bit(off_output), 3'd3, 2'd0);
    plan_valid[NUM_INPUTS-1] = 1'b1;
    plan_header[NUM_INPUTS-1] =
        make_header(1'b1, group_id, all_local & ~unicast_bit(off_output), 3'd3, 2'd0);
    run_plan();
    check_flag("bad CRC counted", crc_error[0], 1'b1);
    check_flag("unicast to a disabled port dropped", disabled_output[1] && !arrival[1].valid, 1'b1);
    check_flag("multicast to a disabled port released", immediate[2], 1'b1);
    check_flag("good multicast accepted",
               arrival[NUM_INPUTS-1].valid &&
               arrival[NUM_INPUTS-1].fanout == NUM_OUTPUTS'(all_local & ~unicast_bit(
               off_output)), 1'b1);
  endtask

  // A draining output stays enabled, so the enables given are what filter.
  task automatic test_draining();
    logic [15:0] all_local;
    all_local = 16'((1 << NUM_OUTPUTS) - 1);
    input_enable = '1;
    output_enable = '1;
    clear_plan();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_valid[i] = 1'b1;
      plan_header[i] = (i % 2 == 0) ? make_header(1'b1, group_id, all_local, 3'(i), 2'd0) :
          make_header(1'b0, group_id, unicast_bit(i % NUM_OUTPUTS), 3'(i), 2'(i));
    end
    run_plan();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      check_flag($sformatf("channel %0d to enabled outputs kept whole", i),
                 arrival[i].valid && !disabled_output[i], 1'b1);
    end
  endtask

  // Plane switch-over: markers, the left bits and all_left, slot by slot
  task automatic test_plane();
    logic [31:0] marker;
    logic [NUM_INPUTS-1:0] expected;
    logic [1:0] other;

    other = group_id + 2'd2;
    marker = make_header(1'b0, 2'd0, 16'h0000, 3'd0, 2'd0);
    check_flag("the all-zero marker is 0x0000002B", marker == 32'h0000_002B, 1'b1);
    input_enable = '1;
    input_enable[1] = 1'b0;
    output_enable = '1;
    init_done = 1'b1;

    // Markers everywhere: input 1 is disabled, input 2's carries another group, class and
    // sub-port, and input 3's has a CRC error, which makes it no marker.
    clear_plan();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_valid[i]  = 1'b1;
      plan_header[i] = marker;
    end
    plan_header[2] = make_header(1'b0, other, 16'h0000, 3'd7, 2'd3);
    plan_header[3] = marker ^ 32'h0000_4000;
    run_plan();
    expected = '1;
    expected[3] = 1'b0;
    check_flag("markers set their left bits", left == expected, 1'b1);
    check_flag("a marker raises no event",
               {arrival[0].valid, crc_error[0], disabled_input[0], malformed[0]} == '0, 1'b1);
    check_flag("a marker from a disabled input is no disabled input", disabled_input[1], 1'b0);
    check_flag("a marker of another group counts", left[2] && !malformed[2], 1'b1);
    check_flag("a marker with a CRC error is a CRC error", crc_error[3], 1'b1);
    check_flag("all_left low with an enabled input not left", all_left, 1'b0);

    // Input 3 follows, input 0 sends a CRC error, which keeps its bit, and the disabled
    // input 1 goes idle, which clears its bit without holding all_left low.
    clear_plan();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_valid[i]  = 1'b1;
      plan_header[i] = marker;
    end
    plan_header[0] = make_header(1'b0, group_id, unicast_bit(0), 3'd0, 2'd0) ^ 32'h0000_0001;
    plan_valid[1]  = 1'b0;
    run_plan();
    expected = '1;
    expected[1] = 1'b0;
    check_flag("CRC error keeps and idle clears", left == expected, 1'b1);
    check_flag("CRC error of a left input counted", crc_error[0], 1'b1);
    check_flag("all_left with the disabled input not left", all_left, 1'b1);

    // Headers are ignored while the init sweep runs, and the bits hold.
    init_done = 1'b0;
    clear_plan();
    run_plan();
    check_flag("left bits held in an ignored slot", left == expected, 1'b1);
    check_flag("all_left held in an ignored slot", all_left, 1'b1);
    init_done = 1'b1;

    // Good headers that are no markers clear, whatever their later checks decide.
    clear_plan();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_valid[i]  = 1'b1;
      plan_header[i] = marker;
    end
    plan_header[2] = make_header(1'b0, other, unicast_bit(0), 3'd1, 2'd0);
    plan_header[3] = make_header(1'b0, group_id, 16'b11, 3'd1, 2'd0);
    plan_header[4] = make_header(1'b1, group_id, 16'b0, 3'd1, 2'd0);
    plan_header[5] = marker ^ 32'h0000_0080;
    plan_header[6] = make_header(1'b1, other, 16'h0001, 3'd1, 2'd0);
    plan_header[1] = make_header(1'b0, group_id, unicast_bit(0), 3'd1, 2'd0);
    run_plan();
    expected = '1;
    expected[1] = 1'b0;
    expected[2] = 1'b0;
    expected[3] = 1'b0;
    expected[4] = 1'b0;
    expected[6] = 1'b0;
    check_flag("good headers clear their left bits", left == expected, 1'b1);
    check_flag("the malformed unicast still counts", malformed[3], 1'b1);
    check_flag("the empty multicast still releases", immediate[4], 1'b1);
    check_flag("the bad marker of a left input is a CRC error", crc_error[5], 1'b1);
    check_flag("a good header from a disabled input counts", disabled_input[1], 1'b1);
    check_flag("all_left low again", all_left, 1'b0);

    // With only the inputs that are still left enabled, all_left rises from the held bits
    // in a slot with no marker at all.
    input_enable = expected;
    clear_plan();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_valid[i]  = expected[i];
      plan_header[i] = make_header(1'b0, group_id, unicast_bit(0), 3'd0, 2'd0) ^ 32'h0000_0002;
    end
    run_plan();
    check_flag("CRC errors keep every bit", left == expected, 1'b1);
    check_flag("all_left over the enabled inputs", all_left, 1'b1);

    // An idle slot clears every bit.
    input_enable = '1;
    clear_plan();
    run_plan();
    check_flag("idle slot clears", left == '0 && !all_left, 1'b1);
  endtask

  task automatic test_init_running();
    init_done = 1'b0;
    input_enable = '1;
    output_enable = '1;
    clear_plan();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      plan_valid[i]  = 1'b1;
      plan_header[i] = make_header(1'b0, group_id, unicast_bit(0), 3'd0, 2'd0) ^ (i % 2);
      plan_field[i]  = make_field(3'd1, 8'd1, 1'b1);
    end
    run_plan();
    check_quiet("while the init sweep runs");
    init_done = 1'b1;
  endtask

  // With +stretch=N a strobe comes in N percent of the clocks, in any phase or waiting clock.
  task automatic test_random(input int unsigned slots);
    stretching = stretch_percent != 0;
    for (int unsigned s = 0; s < slots; s++) begin
      if (s % 8 == 0) random_config();
      if (s % 50 == 25) init_done = 1'b0;
      if (s % 50 == 27) init_done = 1'b1;
      random_plan();
      run_plan();
    end
    stretching = 1'b0;
  endtask

  // Reset at a random point of a slot full of traffic, then a strobe in the first clock
  // after reset and a header in that first slot
  task automatic test_reset_mid_traffic();
    random_config();
    input_enable[0]  = 1'b1;
    output_enable[0] = 1'b1;
    subport_mode[0]  = 1'b1;
    random_plan();
    plan_ready = 1'b1;
    ticks($urandom_range(3 * SLOT_CYCLES, SLOT_CYCLES));
    #1;
    rst_n = 1'b0;
    #1;
    check_flag("aligned in reset", aligned, 1'b0);
    check_quiet("right after reset asserts");
    strobe_request = 1'b1;
    repeat (4) begin
      tick();
      strobe_request = 1'b1;
      check_quiet("in reset");
    end
    plan_ready = 1'b0;

    // Release at a falling edge, with the strobe in the first clock
    @(negedge clk);
    rst_n = 1'b1;
    slot_sync = 1'b1;
    strobe_request = 1'b0;
    clear_plan();
    plan_valid[0]  = 1'b1;
    plan_header[0] = make_header(1'b0, group_id, unicast_bit(0), 3'd6, 2'd1);
    run_plan();
    check_flag("header before the first aligned slot", arrival[0].valid, 1'b0);
    check_flag("unaligned in the slot of the first strobe", aligned, 1'b0);
    plan_ready = 1'b1;
    plan_taken = 1'b0;
    do tick(); while (!(plan_taken && model_phase == 7));
    check_flag("no phase error after reset", phase_error, 1'b0);
    check_flag("header of the first slot after reset",
               arrival[0].valid && arrival[0].subport == 2'd1 && arrival[0].cls == 3'd6, 1'b1);
  endtask

  initial begin
    int unsigned slots;
    cycle = 0;
    rst_n = 1'b0;
    slot_sync = 1'b0;
    strobe_request = 1'b0;
    plan_ready = 1'b0;
    plan_taken = 1'b0;
    init_done = 1'b0;
    if (!$value$plusargs("group=%d", group_id)) group_id = 2'($urandom());
    input_enable  = '0;
    output_enable = '0;
    subport_mode  = '0;
    drive_junk();
    clear_plan();
    if (!$value$plusargs("slots=%d", slots)) slots = (NUM_INPUTS > 16) ? 300 : 1200;
    if (!$value$plusargs("stretch=%d", stretch_percent)) stretch_percent = 0;
    $display("group %0d, %0d inputs, %0d outputs, %0d random slots", group_id, NUM_INPUTS,
             NUM_OUTPUTS, slots);

    // Known answers of the reference CRCs
    if (ref_crc8(24'h123456) != 8'h57 || ref_crc8(24'h000000) != 8'h2b) begin
      fail("reference CRC-8 is wrong");
    end
    if (ref_crc4(12'h123) != 4'ha || ref_crc4(12'hfff) != 4'h4) fail("reference CRC-4 is wrong");

    ticks(4);
    check_quiet("in reset");
    rst_n = 1'b1;
    test_unaligned();
    test_strobe();
    test_directed();
    test_same_slot();
    test_draining();
    test_init_running();
    test_plane();
    test_random(slots);
    test_reset_mid_traffic();
    test_random(slots / 4);
    reset_and_align();
    test_directed();
    ticks(2 * SLOT_CYCLES);

    $display("seen: %0d arrivals (%0d unicast, %0d multicast), %0d immediate, %0d CRC errors,",
             seen_arrival, seen_unicast, seen_multicast, seen_immediate, seen_crc_error);
    $display(
        "  %0d disabled inputs, %0d disabled outputs, %0d malformed, %0d reports, %0d field errors",
        seen_disabled_input, seen_disabled_output, seen_malformed, seen_report, seen_ecf_error);
    $display("  %0d boundaries, %0d stretched by a strobe, %0d waiting clocks", seen_boundary,
             seen_boundary_stretched, seen_wait);
    $display("  %0d markers, %0d slots with all_left, %0d of them with a disabled input not left",
             seen_marker, seen_all_left, seen_all_left_disabled);
    if (seen_marker == 0 || seen_all_left == 0 || seen_all_left_disabled == 0) begin
      fail("a plane switch-over outcome was never seen");
    end
    if (seen_boundary == 0 || seen_boundary_stretched == 0) fail("a boundary outcome was never seen");
    if (seen_unicast == 0 || seen_multicast == 0 || seen_immediate == 0 || seen_crc_error == 0 ||
        seen_disabled_input == 0 || seen_disabled_output == 0 || seen_malformed == 0) begin
      fail("a header outcome was never seen");
    end

    // At the layout size only group 0 has the channels of its own ports.
    if (int'(group_id) * NUM_OUTPUTS < NUM_INPUTS) begin
      if (seen_report == 0 || seen_ecf_error == 0) fail("a field outcome was never seen");
    end else if (seen_report != 0 || seen_ecf_error != 0) begin
      fail("fields reported from channels that do not exist");
    end

    report_result();
    $finish;
  end

endmodule
