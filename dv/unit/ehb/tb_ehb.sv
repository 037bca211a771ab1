// Egress header builder: cell and idle headers, credit updates and the header CRC

module tb_ehb;
  import rdg_pkg::*;
  import rdg_unit_check_pkg::check_bit;
  import rdg_unit_check_pkg::ref_crc8;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned HalfPeriod = 3;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n;
  logic slot_sync;
  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;
  logic phase_error;

  dequeue_t [NUM_OUTPUTS-1:0] dequeue;
  credit_update_t [NUM_OUTPUTS-1:0] credit_update;
  logic [NUM_OUTPUTS-1:0] egress_valid;
  egress_header_t [NUM_OUTPUTS-1:0] egress_hdr;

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
      .credit_update_i(credit_update),
      .egress_valid_o (egress_valid),
      .egress_hdr_o   (egress_hdr)
  );

  // Egress header packed by hand from the bit table
  function automatic logic [31:0] make_header(input bit multicast, input bit revoke,
                                              input logic [8:0] domain, input logic [7:0] total,
                                              input logic [2:0] cls, input logic [1:0] subport);
    logic [23:0] covered;
    covered = {multicast, revoke, domain, total, cls, subport};
    return {covered, ref_crc8(covered)};
  endfunction

  // Model state
  int unsigned cycle;
  int unsigned model_phase;
  bit model_aligned;
  bit strobe_request;
  int unsigned departure_percent;

  bit held_valid[NUM_OUTPUTS];
  dequeue_t held[NUM_OUTPUTS];
  bit expect_header_phase;
  bit expect_valid[NUM_OUTPUTS];
  logic [31:0] expect_header[NUM_OUTPUTS];

  int unsigned seen_cell;
  int unsigned seen_idle;
  int unsigned seen_multicast;
  int unsigned seen_revoke;
  int unsigned seen_discard;

  // The departure of phase 7 and the update of phase 2 of the next slot make one header,
  // shown during phase 3.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_phase = 0;
      model_aligned = 1'b0;
      expect_header_phase = 1'b0;
      for (int o = 0; o < NUM_OUTPUTS; o++) held_valid[o] = 1'b0;
    end else begin
      expect_header_phase = model_aligned && model_phase == 2;
      for (int o = 0; o < NUM_OUTPUTS; o++) begin
        expect_valid[o] = expect_header_phase && held_valid[o];
        if (held_valid[o]) begin
          expect_header[o] = make_header(
            held[o].cell_type == CELL_MULTICAST,
            credit_update[o].revoke,
            credit_update[o].domain,
            credit_update[o].total,
            held[o].cls,
            (held[o].cell_type == CELL_MULTICAST) ? 2'd0 : held[o].subport
          );
        end else begin
          expect_header[o] = make_header(
            1'b0,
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
          held[o] = dequeue[o];
          if (dequeue[o].valid && dequeue[o].discard) seen_discard++;
        end
      end
      model_aligned = model_aligned || slot_sync;
      model_phase   = slot_sync ? 1 : (model_phase + 1) % SLOT_CYCLES;
    end
  end

  task automatic fail(input string text);
    rdg_unit_check_pkg::fail($sformatf("cycle %0d: %s", cycle, text));
  endtask

  task automatic compare_outputs();
    for (int o = 0; o < NUM_OUTPUTS; o++) begin
      if (expect_header_phase) begin
        if (egress_valid[o] !== expect_valid[o]) begin
          fail($sformatf(
               "output %0d cell valid %b, expected %b", o, egress_valid[o], expect_valid[o]));
        end
        if (egress_hdr[o] !== expect_header[o]) begin
          fail($sformatf("output %0d header %h, expected %h", o, egress_hdr[o], expect_header[o]));
        end
        if (ref_crc8(egress_hdr[o][31:8]) !== egress_hdr[o][7:0]) begin
          fail($sformatf("output %0d header %h has a bad CRC", o, egress_hdr[o]));
        end
        if (expect_valid[o]) seen_cell++;
        else seen_idle++;
        if (expect_valid[o] && expect_header[o][31]) seen_multicast++;
        if (expect_header[o][30]) seen_revoke++;
      end else if (egress_valid[o] !== 1'b0 || egress_hdr[o] !== '0) begin
        fail($sformatf("output %0d drives %b %h outside phase 3", o, egress_valid[o], egress_hdr[o]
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
      credit_update[o].revoke = $urandom_range(99) < 10;
      credit_update[o].domain = DOMAIN_FIELD_W'($urandom_range(NUM_DOMAINS - 1));
      credit_update[o].total = TOTAL_W'($urandom());
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    compare_outputs();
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

  // Known headers in the first slots after a strobe: a multicast with a stray sub-port,
  // a unicast, and an idle header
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
        addr: '0
    };
    update = '{revoke: 1'b0, domain: 9'd258, total: 8'd77};

    wait_phase(7);
    dequeue[0] = multicast_departure;
    wait_phase(2);
    credit_update[0] = update;
    tick();
    check_flag("multicast cell valid", egress_valid[0], 1'b1);
    check_flag("multicast header", egress_hdr[0] == egress_header_t'(make_header(
               1'b1, 1'b0, 9'd258, 8'd77, 3'd5, 2'd0)), 1'b1);

    wait_phase(7);
    dequeue[0] = '{
        valid: 1'b1,
        discard: 1'b0,
        cell_type: CELL_UNICAST,
        row: '0,
        subport: 2'd2,
        cls: 3'd1,
        addr: '0
    };
    wait_phase(2);
    credit_update[0] = '{revoke: 1'b1, domain: 9'd7, total: 8'd255};
    tick();
    check_flag("unicast cell valid", egress_valid[0], 1'b1);
    check_flag("unicast header", egress_hdr[0] == egress_header_t'(make_header(
               1'b0, 1'b1, 9'd7, 8'd255, 3'd1, 2'd2)), 1'b1);

    wait_phase(7);
    dequeue[0].valid = 1'b0;
    wait_phase(2);
    credit_update[0] = '{revoke: 1'b0, domain: 9'd1, total: 8'd2};
    tick();
    check_flag("idle cell valid", egress_valid[0], 1'b0);
    check_flag("idle header", egress_hdr[0] == egress_header_t'(make_header(
               1'b0, 1'b0, 9'd1, 8'd2, 3'd0, 2'd0)), 1'b1);

    // A discarded multicast cell: idle header with its update
    wait_phase(7);
    dequeue[0] = multicast_departure;
    dequeue[0].discard = 1'b1;
    wait_phase(2);
    credit_update[0] = '{revoke: 1'b1, domain: 9'd259, total: 8'd9};
    tick();
    check_flag("discarded cell valid", egress_valid[0], 1'b0);
    check_flag("discarded cell header", egress_hdr[0] == egress_header_t'(make_header(
               1'b0, 1'b1, 9'd259, 8'd9, 3'd0, 2'd0)), 1'b1);
  endtask

  task automatic test_reset_mid_traffic();
    ticks($urandom_range(4 * SLOT_CYCLES, SLOT_CYCLES));
    #1;
    rst_n = 1'b0;
    #1;
    check_flag("outputs right after reset asserts", egress_valid == '0 && egress_hdr == '0, 1'b1);
    repeat (3) begin
      strobe_request = 1'b1;
      tick();
      check_flag("outputs in reset", egress_valid == '0 && egress_hdr == '0, 1'b1);
    end
    @(negedge clk);
    rst_n = 1'b1;
    slot_sync = 1'b1;
    test_first_slots();
  endtask

  initial begin
    int unsigned slots;
    cycle = 0;
    rst_n = 1'b0;
    slot_sync = 1'b0;
    strobe_request = 1'b0;
    departure_percent = 70;
    drive_records();
    if (!$value$plusargs("slots=%d", slots)) slots = 2000;
    $display("%0d outputs, %0d slots", NUM_OUTPUTS, slots);

    ticks(4);
    rst_n = 1'b1;

    // Nothing is sent before the first strobe
    ticks(3 * SLOT_CYCLES + 5);
    strobe_request = 1'b1;
    tick();
    test_first_slots();

    ticks(slots * SLOT_CYCLES / 2);

    // An out-of-phase strobe realigns the slot
    wait_phase(4);
    strobe_request = 1'b1;
    ticks(slots * SLOT_CYCLES / 2);

    // Idle outputs still send a header with its update every slot
    departure_percent = 0;
    ticks(4 * SLOT_CYCLES);
    departure_percent = 70;

    test_reset_mid_traffic();
    ticks(20 * SLOT_CYCLES);

    $display("seen: %0d cell headers (%0d multicast), %0d idle headers, %0d revokes, %0d discards",
             seen_cell, seen_multicast, seen_idle, seen_revoke, seen_discard);
    if (seen_cell == 0 || seen_idle == 0 || seen_multicast == 0 || seen_revoke == 0 ||
        seen_discard == 0) begin
      fail("a header kind was never seen");
    end
    report_result();
    $finish;
  end

endmodule
