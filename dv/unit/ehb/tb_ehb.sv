// Egress header builder: cell and idle headers, credit updates, congestion marks, the drained
// bit of idle headers and the CRC

module tb_ehb;
  import rdg_pkg::*;
  import rdg_unit_check_pkg::check_bit;
  import rdg_unit_check_pkg::check_value;
  import rdg_unit_check_pkg::ref_crc8;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned HalfPeriod = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MarkCases = 256;

  logic clk = 1'b0;
  logic rst_n;
  logic slot_sync;
  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;
  logic phase_error;

  dequeue_t [NUM_OUTPUTS-1:0] dequeue;
  mark_cfg_t [NUM_OUTPUTS-1:0] mark_cfg;
  logic [NUM_OUTPUTS-1:0] mc_backlog;
  credit_update_t [NUM_OUTPUTS-1:0] credit_update;
  logic [NUM_OUTPUTS-1:0] drained;
  logic [NUM_OUTPUTS-1:0] egress_valid;
  egress_header_t [NUM_OUTPUTS-1:0] egress_hdr;
  logic [NUM_OUTPUTS-1:0] marked;

  always #(HalfPeriod) clk = ~clk;

  rdg_slot_timer u_timer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_sync_i  (slot_sync),
      .phase_o      (phase),
      .aligned_o    (aligned),
      .phase_error_o(phase_error)
  );

  rdg_ehb u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (aligned),
      .dequeue_i      (dequeue),
      .mark_cfg_i     (mark_cfg),
      .mc_backlog_i   (mc_backlog),
      .credit_update_i(credit_update),
      .drained_i      (drained),
      .egress_valid_o (egress_valid),
      .egress_hdr_o   (egress_hdr),
      .marked_o       (marked)
  );

  // Egress header CRC
  // x^8 + x^2 + x + 1 over bits 32:8 from bit 32 down, starting at 0xFC, with no reflection
  // and no final XOR
  function automatic logic [7:0] egress_crc(input logic [24:0] covered);
    logic [7:0] crc;
    crc = 8'hFC;
    for (int i = 24; i >= 0; i--) begin
      if (crc[7] ^ covered[i]) crc = {crc[6:0], 1'b0} ^ 8'h07;
      else crc = {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  // Header of a block without marking, packed by hand from the bit table
  function automatic logic [31:0] make_header(input bit multicast, input bit revoke,
                                              input logic [8:0] domain, input logic [7:0] total,
                                              input logic [2:0] cls, input logic [1:0] subport);
    logic [23:0] covered;
    covered = {multicast, revoke, domain, total, cls, subport};
    return {covered, ref_crc8(covered)};
  endfunction

  function automatic logic [32:0] make_egress(input bit mark, input bit multicast, input bit revoke,
                                              input logic [8:0] domain, input logic [7:0] total,
                                              input logic [2:0] cls, input logic [1:0] subport);
    logic [24:0] covered;
    covered = {mark, multicast, revoke, domain, total, cls, subport};
    return {covered, egress_crc(covered)};
  endfunction

  // Congestion marking rule of the specification
  function automatic bit mark_rule(input dequeue_t departure, input mark_cfg_t cfg,
                                   input logic mc_backlog_bit);
    bit unicast_backlog;
    bit multicast_backlog;
    if (!departure.valid || departure.discard || !cfg.class_mask[departure.cls]) return 1'b0;
    unicast_backlog = departure.cell_type == CELL_UNICAST && !departure.last &&
        departure.uc_backlog;
    multicast_backlog = departure.cell_type == CELL_MULTICAST && !departure.last && mc_backlog_bit;
    return departure.contended || unicast_backlog || multicast_backlog;
  endfunction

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
  bit stretching;
  int unsigned stretch_percent;
  int unsigned seen_wait;
  int unsigned departure_percent;
  int unsigned condition_percent;
  int unsigned mask_percent;
  int unsigned drained_percent;
  int last_phase;

  bit held_valid[NUM_OUTPUTS];
  bit held_mark[NUM_OUTPUTS];
  bit held_masked[NUM_OUTPUTS];
  dequeue_t held[NUM_OUTPUTS];
  bit expect_header_phase;
  bit expect_valid[NUM_OUTPUTS];
  bit expect_masked[NUM_OUTPUTS];
  logic [32:0] expect_header[NUM_OUTPUTS];

  int unsigned seen_cell;
  int unsigned seen_idle;
  int unsigned seen_multicast;
  int unsigned seen_revoke;
  int unsigned seen_discard;
  int unsigned seen_marked;
  int unsigned seen_marked_multicast;
  int unsigned seen_masked;
  int unsigned seen_idle_drained;
  int unsigned seen_discard_drained;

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

  // The departure of phase 7 and the update of phase 2 of the next slot make one header,
  // shown during phase 3.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_phase = 0;
      model_aligned = 1'b0;
      model_clock = 0;
      model_due = -1;
      model_last_sync = 1'b0;
      model_edge_seen = 1'b0;
      expect_header_phase = 1'b0;
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        held_valid[o]  = 1'b0;
        held_mark[o]   = 1'b0;
        held_masked[o] = 1'b0;
      end
    end else begin
      expect_header_phase = model_aligned && model_phase == 2;
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        expect_valid[o]  = expect_header_phase && held_valid[o];
        expect_masked[o] = expect_header_phase && held_masked[o];
        if (held_valid[o]) begin
          expect_header[o] = make_egress(
            held_mark[o],
            held[o].cell_type == CELL_MULTICAST,
            credit_update[o].revoke,
            credit_update[o].domain,
            credit_update[o].total,
            held[o].cls,
            (held[o].cell_type == CELL_MULTICAST) ? 2'd0 : held[o].subport
          );
        end else begin
          expect_header[o] = make_egress(
            1'b0,
            drained[o],
            credit_update[o].revoke,
            credit_update[o].domain,
            credit_update[o].total,
            3'd0,
            2'd0
          );
        end

        // A cell discarded by a flush leaves an idle header
        if (model_aligned && model_phase == 7) begin
          held_valid[o] = dequeue[o].valid && !dequeue[o].discard;
          held_mark[o] = mark_rule(dequeue[o], mark_cfg[o], mc_backlog[o]);
          held_masked[o] = held_valid[o] && !held_mark[o] &&
              mark_rule(dequeue[o], '{class_mask: '1, default: '0}, mc_backlog[o]);
          held[o] = dequeue[o];
          if (dequeue[o].valid && dequeue[o].discard) seen_discard++;
          if (dequeue[o].valid && dequeue[o].discard && drained[o]) seen_discard_drained++;
        end
      end
      step_slot(slot_sync);
      seen_wait += model_phase == Waiting;
    end
  end

  task automatic fail(input string text);
    rdg_unit_check_pkg::fail($sformatf("cycle %0d: %s", cycle, text));
  endtask

  // Every header against the model, and against the unmarked header where the mark is clear
  task automatic compare_outputs();
    logic [31:0] unmarked;
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      if (expect_header_phase) begin
        if (egress_valid[o] !== expect_valid[o]) begin
          fail($sformatf(
               "output %0d cell valid %b, expected %b", o, egress_valid[o], expect_valid[o]));
        end
        if (egress_hdr[o] !== expect_header[o]) begin
          fail($sformatf("output %0d header %h, expected %h", o, egress_hdr[o], expect_header[o]));
        end
        if (egress_crc(egress_hdr[o][32:8]) !== egress_hdr[o][7:0]) begin
          fail($sformatf("output %0d header %h has a bad CRC", o, egress_hdr[o]));
        end
        if (marked[o] !== (expect_valid[o] && expect_header[o][32])) begin
          fail($sformatf(
               "output %0d marked %b, expected %b",
               o,
               marked[o],
               expect_valid[o] && expect_header[o][32]
               ));
        end
        if (!expect_header[o][32]) begin
          unmarked = make_header(
              expect_header[o][31],
              expect_header[o][30],
              expect_header[o][29:21],
              expect_header[o][20:13],
              expect_header[o][12:10],
              expect_header[o][9:8]
          );
          if (egress_hdr[o] !== {1'b0, unmarked}) begin
            fail($sformatf(
                 "output %0d unmarked header %h differs from the 32-bit header %h",
                 o,
                 egress_hdr[o],
                 unmarked
                 ));
          end
        end
        if (expect_valid[o]) seen_cell++;
        else seen_idle++;
        if (!expect_valid[o] && expect_header[o][31]) seen_idle_drained++;
        if (expect_valid[o] && expect_header[o][31]) seen_multicast++;
        if (expect_header[o][30]) seen_revoke++;
        if (expect_header[o][32]) seen_marked++;
        if (expect_header[o][32] && expect_header[o][31]) seen_marked_multicast++;
        if (expect_masked[o]) seen_masked++;
      end else if (egress_valid[o] !== 1'b0 || egress_hdr[o] !== '0 || marked[o] !== 1'b0) begin
        fail($sformatf(
             "output %0d drives %b %b %h outside phase 3",
             o,
             egress_valid[o],
             marked[o],
             egress_hdr[o]
             ));
      end
    end
  endtask

  // Records in every clock, so that a wrong sampling phase shows
  task automatic drive_records();
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      dequeue[o].valid = $urandom_range(99) < departure_percent;
      dequeue[o].discard = $urandom_range(99) < 20;
      dequeue[o].cell_type = cell_type_e'($urandom_range(1));
      dequeue[o].row = INPUT_W'($urandom_range(NUM_INPUTS - 1));
      dequeue[o].subport = SUBPORT_W'($urandom());
      dequeue[o].cls = CLASS_W'($urandom());
      dequeue[o].addr = ADDR_W'($urandom());
      dequeue[o].contended = $urandom_range(99) < condition_percent;
      dequeue[o].last = $urandom_range(1);
      dequeue[o].uc_backlog = $urandom_range(99) < condition_percent;
      mc_backlog[o] = $urandom_range(99) < condition_percent;
      mark_cfg[o].mc_backlog = MARK_THRESHOLD_W'($urandom());
      mark_cfg[o].uc_backlog = MARK_THRESHOLD_W'($urandom());
      mark_cfg[o].contention = MARK_THRESHOLD_W'($urandom());
      for (int c = 0; c < NUM_CLASSES; c++) begin
        mark_cfg[o].class_mask[c] = $urandom_range(99) < mask_percent;
      end
      credit_update[o].revoke = $urandom_range(99) < 10;
      credit_update[o].domain = DOMAIN_FIELD_W'($urandom_range(NUM_DOMAINS - 1));
      credit_update[o].total  = TOTAL_W'($urandom());
    end
  endtask

  // The arbiters move their drained bits only at the end of an aligned phase 7.
  task automatic drive_drained();
    for (int o = 0; o < NUM_OUTPUTS; o++) drained[o] = $urandom_range(99) < drained_percent;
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
    if (last_phase == SLOT_CYCLES - 1 && model_aligned) drive_drained();
    last_phase = model_phase;
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  task automatic wait_phase(input int target);
    do tick(); while (model_phase != target);
  endtask

  task automatic check_flag(input string what, input bit value, input bit expected);
    check_bit($sformatf("cycle %0d: %s", cycle, what), value, expected);
  endtask

  // Known headers in the first aligned slots after a strobe: a multicast with a stray
  // sub-port, a unicast, and an idle header. Every condition is off, so none is marked.
  task automatic test_first_slots();
    dequeue_t multicast_departure;
    credit_update_t update;
    multicast_departure = '{
        valid: 1'b1,
        discard: 1'b0,
        cell_type: CELL_MULTICAST,
        row: '0,
        subport: 2'd3,
        cls: 3'd5,
        addr: '0,
        contended: 1'b0,
        last: 1'b1,
        uc_backlog: 1'b0
    };
    update = '{revoke: 1'b0, domain: 9'd258, total: 8'd77};

    while (!model_aligned) tick();
    wait_phase(7);
    dequeue[0] = multicast_departure;
    wait_phase(2);
    credit_update[0] = update;
    tick();
    check_flag("multicast cell valid", egress_valid[0], 1'b1);
    check_flag("multicast header", egress_hdr[0] == {1'b0, make_header(
               1'b1, 1'b0, 9'd258, 8'd77, 3'd5, 2'd0)}, 1'b1);

    wait_phase(7);
    dequeue[0] = '{
        valid: 1'b1,
        discard: 1'b0,
        cell_type: CELL_UNICAST,
        row: '0,
        subport: 2'd2,
        cls: 3'd1,
        addr: '0,
        contended: 1'b0,
        last: 1'b0,
        uc_backlog: 1'b0
    };
    mc_backlog[0] = 1'b1;
    wait_phase(2);
    credit_update[0] = '{revoke: 1'b1, domain: 9'd7, total: 8'd255};
    tick();
    check_flag("unicast cell valid", egress_valid[0], 1'b1);
    check_flag("unicast header", egress_hdr[0] == {1'b0, make_header(
               1'b0, 1'b1, 9'd7, 8'd255, 3'd1, 2'd2)}, 1'b1);

    wait_phase(7);
    dequeue[0].valid = 1'b0;
    dequeue[0].contended = 1'b1;
    mark_cfg[0].class_mask = '1;
    wait_phase(2);
    credit_update[0] = '{revoke: 1'b0, domain: 9'd1, total: 8'd2};
    tick();
    check_flag("idle cell valid", egress_valid[0], 1'b0);
    check_flag("idle header", egress_hdr[0] == {1'b0, make_header(drained[0], 1'b0, 9'd1, 8'd2, 3'd0,
               2'd0)}, 1'b1);

    // A discarded multicast cell: idle header with its update, never marked
    wait_phase(7);
    dequeue[0] = multicast_departure;
    dequeue[0].discard = 1'b1;
    dequeue[0].contended = 1'b1;
    mark_cfg[0].class_mask = '1;
    wait_phase(2);
    credit_update[0] = '{revoke: 1'b1, domain: 9'd259, total: 8'd9};
    tick();
    check_flag("discarded cell valid", egress_valid[0], 1'b0);
    check_flag("discarded cell marked", marked[0], 1'b0);
    check_flag("discarded cell header", egress_hdr[0] == {1'b0, make_header(
               drained[0], 1'b1, 9'd259, 8'd9, 3'd0, 2'd0)}, 1'b1);
  endtask

  // The idle header example of the plane switch-over, with and without the drained bit, and a
  // cell header that keeps its type whatever the bit
  task automatic test_drained_example();
    int unsigned saved_percent;
    saved_percent = drained_percent;
    for (int drained_case = 0; drained_case < 3; drained_case++) begin
      drained_percent = (drained_case == 1) ? 0 : 100;
      wait_phase(7);
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        dequeue[o] = '{
            valid: drained_case == 2,
            discard: 1'b0,
            cell_type: CELL_UNICAST,
            row: INPUT_W'(o),
            subport: 2'd2,
            cls: 3'd5,
            addr: '0,
            contended: 1'b0,
            last: 1'b0,
            uc_backlog: 1'b0
        };
        mark_cfg[o].class_mask = '0;
      end
      wait_phase(2);
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        credit_update[o] = '{revoke: 1'b0, domain: 9'h015, total: 8'h2A};
      end
      tick();
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        check_value($sformatf("cycle %0d: output %0d drained example, case %0d", cycle, o,
                              drained_case), 64'(egress_hdr[o]),
                    (drained_case == 0) ? 64'h0_82A5_4068 :
                    (drained_case == 1) ? 64'h0_02A5_4063 : 64'h0_02A5_5601);
      end
    end
    drained_percent = saved_percent;
  endtask

  // The example headers of the specification, unmarked and marked, on every output
  task automatic test_example();
    for (int marked_case = 0; marked_case < 2; marked_case++) begin
      wait_phase(7);
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        dequeue[o] = '{
            valid: 1'b1,
            discard: 1'b0,
            cell_type: CELL_UNICAST,
            row: INPUT_W'(o),
            subport: 2'd2,
            cls: 3'd5,
            addr: '0,
            contended: marked_case == 1,
            last: 1'b0,
            uc_backlog: 1'b0
        };
        mc_backlog[o] = 1'b1;
        mark_cfg[o].class_mask = 8'h20;
      end
      wait_phase(2);
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        credit_update[o] = '{revoke: 1'b0, domain: 9'h015, total: 8'h2A};
      end
      tick();
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        check_value($sformatf("cycle %0d: output %0d example header", cycle, o), 64'(egress_hdr[o]),
                    marked_case == 1 ? 64'h1_02A5_5617 : 64'h0_02A5_5601);
        check_flag($sformatf("output %0d example marked", o), marked[o], marked_case == 1);
      end
    end
  endtask

  // Every combination of class mask bit, contended, last, unicast backlog, multicast
  // backlog, type, discard and valid, spread over the outputs. The other mask bits are the
  // opposite of the cell's, so that a mark from the wrong class shows.
  task automatic test_mark_table();
    int unsigned rounds;
    int unsigned checked;
    int unsigned marks;
    bit expected[NUM_OUTPUTS];
    bit expected_valid[NUM_OUTPUTS];
    int unsigned case_of[NUM_OUTPUTS];
    logic [7:0] bits;
    logic [CLASS_W-1:0] cls;

    rounds  = (MarkCases + NUM_OUTPUTS - 1) / NUM_OUTPUTS;
    checked = 0;
    marks   = 0;
    for (int round = 0; round < rounds; round++) begin
      wait_phase(7);
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        case_of[o] = round * NUM_OUTPUTS + o;
        bits = 8'(case_of[o]);
        cls = CLASS_W'($urandom());
        dequeue[o].valid = bits[0];
        dequeue[o].discard = bits[1];
        dequeue[o].cell_type = bits[2] ? CELL_MULTICAST : CELL_UNICAST;
        dequeue[o].contended = bits[3];
        dequeue[o].last = bits[4];
        dequeue[o].uc_backlog = bits[5];
        mc_backlog[o] = bits[6];
        dequeue[o].cls = cls;
        mark_cfg[o].class_mask = bits[7] ? NUM_CLASSES'(1) << cls : ~(NUM_CLASSES'(1) << cls);
        expected_valid[o] = bits[0] && !bits[1];
        expected[o] = bits[0] && !bits[1] && bits[7] &&
            (bits[3] || (!bits[4] && (bits[2] ? bits[6] : bits[5])));
      end
      wait_phase(2);
      tick();
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        if (case_of[o] >= MarkCases) continue;
        checked++;
        if (expected[o]) marks++;
        check_flag($sformatf("case 0x%02h on output %0d cell valid", case_of[o], o),
                   egress_valid[o], expected_valid[o]);
        check_flag($sformatf("case 0x%02h on output %0d mark", case_of[o], o), egress_hdr[o].mark,
                   expected[o]);
        check_flag($sformatf("case 0x%02h on output %0d marked", case_of[o], o), marked[o],
                   expected[o]);
        check_flag($sformatf("case 0x%02h on output %0d CRC", case_of[o], o), egress_crc(
                   egress_hdr[o][32:8]) == egress_hdr[o].crc, 1'b1);
      end
    end
    $display("mark table: %0d cases, %0d marked", checked, marks);
    if (checked != MarkCases) fail($sformatf("mark table checked %0d cases", checked));
    // Of the 32 kept departures in the mask, the 16 contended and 4 by backlog
    if (marks != 20) fail($sformatf("mark table has %0d marks, expected 20", marks));
  endtask

  // A strobe in phase k stretches the slot by k waiting clocks, and the departure of that
  // phase 7, with its mark, makes the header of the next slot.
  task automatic test_stretched();
    int unsigned waits;
    for (int unsigned k = 1; k < SLOT_CYCLES; k++) begin
      wait_phase(0);
      ticks(SLOT_CYCLES);
      wait_phase(k - 1);
      strobe_request = 1'b1;
      wait_phase(7);
      dequeue[0] = '{
          valid: 1'b1,
          discard: 1'b0,
          cell_type: CELL_UNICAST,
          row: '0,
          subport: 2'(k),
          cls: 3'(k),
          addr: '0,
          contended: 1'b1,
          last: 1'b0,
          uc_backlog: 1'b0
      };
      mark_cfg[0].class_mask = '1;
      waits = 0;
      do begin
        tick();
        waits += model_phase == Waiting;
      end while (model_phase != 2);
      check_flag($sformatf("waiting clocks after a strobe in phase %0d", k), waits == k, 1'b1);
      credit_update[0] = '{revoke: 1'b0, domain: 9'(k), total: 8'(k)};
      tick();
      check_flag($sformatf("marked cell after %0d waiting clocks", k),
                 egress_valid[0] && marked[0] &&
                 egress_hdr[0] == make_egress(1'b1, 1'b0, 1'b0, 9'(k), 8'(k), 3'(k), 2'(k)),
                 1'b1);
    end
  endtask

  task automatic test_reset_mid_traffic();
    ticks($urandom_range(4 * SLOT_CYCLES, SLOT_CYCLES));
    #1;
    rst_n = 1'b0;
    #1;
    drained = '1;
    check_flag("outputs right after reset asserts",
               egress_valid == '0 && egress_hdr == '0 && marked == '0, 1'b1);
    repeat (3) begin
      strobe_request = 1'b1;
      tick();
      check_flag("outputs in reset", egress_valid == '0 && egress_hdr == '0 && marked == '0, 1'b1);
    end
    @(negedge clk);
    rst_n = 1'b1;
    slot_sync = 1'b1;
    test_first_slots();
  endtask

  // The reference CRC against the example of the specification
  task automatic check_reference();
    check_value("reference CRC, unmarked example", 64'(egress_crc(25'h002A556)), 64'h01);
    check_value("reference CRC, marked example", 64'(egress_crc(25'h102A556)), 64'h17);
    check_value("reference CRC, unmarked against the 32-bit CRC", 64'(egress_crc(25'h0ABCDEF)),
                64'(ref_crc8(24'hABCDEF)));
  endtask

  initial begin
    int unsigned slots;
    string test_name;
    cycle = 0;
    rst_n = 1'b0;
    slot_sync = 1'b0;
    strobe_request = 1'b0;
    departure_percent = 70;
    condition_percent = 30;
    mask_percent = 50;
    drained_percent = 40;
    last_phase = 0;
    drained = '1;
    drive_records();
    if (!$value$plusargs("slots=%d", slots)) slots = 2000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("stretch=%d", stretch_percent)) stretch_percent = 0;
    stretching = 1'b0;
    $display("%0d outputs, %0d slots, test %s", NUM_OUTPUTS, slots, test_name);
    check_reference();

    ticks(4);
    rst_n = 1'b1;

    // Nothing is sent before the first strobe
    ticks(3 * SLOT_CYCLES + 5);
    strobe_request = 1'b1;
    tick();
    test_first_slots();
    test_example();
    test_drained_example();
    test_mark_table();

    if (test_name == "mark") begin
      // Dense marking: most departures meet a condition, and the masks vary
      condition_percent = 60;
      ticks(slots * SLOT_CYCLES / 2);
      wait_phase(4);
      strobe_request = 1'b1;
      mask_percent   = 90;
      stretching = stretch_percent != 0;
      ticks(slots * SLOT_CYCLES / 2);
      stretching = 1'b0;
      test_reset_mid_traffic();
      test_mark_table();
    end else begin
      ticks(slots * SLOT_CYCLES / 2);

      // Out-of-phase strobes stretch the slot
      wait_phase(4);
      strobe_request = 1'b1;
      test_stretched();
      stretching = stretch_percent != 0;
      ticks(slots * SLOT_CYCLES / 2);
      stretching = 1'b0;

      // Idle outputs still send a header with its update every slot
      departure_percent = 0;
      ticks(4 * SLOT_CYCLES);
      departure_percent = 70;

      test_reset_mid_traffic();
    end
    ticks(20 * SLOT_CYCLES);

    $display("seen: %0d cell headers (%0d multicast), %0d idle headers, %0d revokes, %0d discards",
             seen_cell, seen_multicast, seen_idle, seen_revoke, seen_discard);
    $display("seen: %0d marked headers (%0d multicast), %0d departures kept out by the mask",
             seen_marked, seen_marked_multicast, seen_masked);
    $display("seen: %0d waiting clocks, %0d drained idle headers, %0d discards beside a drained bit",
             seen_wait, seen_idle_drained, seen_discard_drained);
    if (seen_cell == 0 || seen_idle == 0 || seen_multicast == 0 || seen_revoke == 0 ||
        seen_discard == 0 || seen_marked == 0 || seen_marked_multicast == 0 || seen_masked == 0 ||
        seen_idle_drained == 0 || seen_discard_drained == 0)
        begin
      fail("a header kind was never seen");
    end
    report_result();
    $finish;
  end

endmodule
