// Flow-control exchange testbench
// With +loan a directed part sets the loan bit of one unicast lane to 0 and to 1 and runs
// every single and double error of that record's code word.

`timescale 1ns / 1ps

module tb_rdg_fcx;

  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned RandomSlots = 3000;
  localparam int unsigned ImmPadW = IMM_CHUNKS * IMM_CHUNK_W;

  logic                                  clk;
  logic                                  rst_n;
  logic         [SLOT_CYCLES-1:0]        phase;
  logic                                  aligned;
  xch_records_t                          records_in;
  xch_bus_t                              xch_out;
  xch_bus_t     [XCH_PEERS-1:0]          xch_in;
  xch_records_t [NUM_GROUPS-1:0]         records_out;
  logic         [XCH_ERROR_W-1:0]        single_error;
  logic         [XCH_ERROR_W-1:0]        double_error;

  rdg_fcx dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .phase_i       (phase),
    .aligned_i     (aligned),
    .records_i     (records_in),
    .xch_o         (xch_out),
    .xch_i         (xch_in),
    .records_o     (records_out),
    .single_error_o(single_error),
    .double_error_o(double_error)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > MaxCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(string message);
    rdg_unit_check_pkg::fail(message);
    if (rdg_unit_check_pkg::errors > 20) begin
      report_result();
      $finish;
    end
  endtask

  // Extended Hamming code, written from the construction: check bit j sits at position
  // 2^j, data bits fill the other positions from 3 up, and the overall parity covers all.
  // The word holds the data in its low bits, then the check bits, then the parity.
  function automatic int unsigned check_count(int unsigned width);
    int unsigned r;
    r = 1;
    while ((1 << r) < width + r + 1) r++;
    return r;
  endfunction

  function automatic logic [127:0] encode(logic [127:0] data, int unsigned width);
    int unsigned r;
    int unsigned position;
    int unsigned index;
    logic [127:0] word;
    logic [7:0] check;
    logic parity;
    r = check_count(width);
    check = '0;
    index = 0;
    position = 1;
    while (index < width) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          for (int unsigned j = 0; j < r; j++) begin
            if (position & (1 << j)) check[j] = ~check[j];
          end
        end
        index++;
      end
      position++;
    end
    word = '0;
    for (int unsigned i = 0; i < width; i++) word[i] = data[i];
    for (int unsigned j = 0; j < r; j++) word[width+j] = check[j];
    parity = ^word;
    word[width+r] = parity;
    return word;
  endfunction

  // What a receiver decodes from a bus: multicast records that are not valid are idle
  function automatic xch_records_t as_sent(xch_records_t records);
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      if (!records.mc[o].valid) records.mc[o] = '0;
    end
    return records;
  endfunction

  function automatic xch_bus_t encode_bus(xch_records_t records);
    xch_bus_t bus;
    logic [ImmPadW-1:0] immediate;
    immediate = ImmPadW'(records.immediate);
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      bus.uc[o] = UC_CODE_W'(encode(128'(records.uc[o]), UC_RECORD_W));
      // A multicast record that is not valid goes out as the idle code, whatever its row
      bus.mc[o] = records.mc[o].valid ? MC_CODE_W'(encode(128'(records.mc[o]), MC_RECORD_W)) : '0;
    end
    for (int unsigned c = 0; c < IMM_CHUNKS; c++) begin
      bus.immediate[c] = IMM_CODE_W'(encode(128'(immediate[c*IMM_CHUNK_W+:IMM_CHUNK_W]),
                                            IMM_CHUNK_W));
    end
    bus.ctrl = CTRL_CODE_W'(encode(128'(records.ctrl), CTRL_RECORD_W));
    return bus;
  endfunction

  function automatic xch_records_t random_records();
    xch_records_t records;
    logic [$bits(xch_records_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(xch_records_t); i += 32) begin
      bits = (bits << 32) | $bits(bits)'($urandom());
    end
    records = bits;
    return records;
  endfunction

  // Record r of the bus: its offset and width within the packed bus
  function automatic int unsigned record_width(int unsigned r);
    if (r < NUM_OUTPUTS) return UC_CODE_W;
    if (r < 2 * NUM_OUTPUTS) return MC_CODE_W;
    if (r < 2 * NUM_OUTPUTS + IMM_CHUNKS) return IMM_CODE_W;
    return CTRL_CODE_W;
  endfunction

  function automatic int unsigned record_offset(int unsigned r);
    // Fields from the bottom of xch_bus_t: ctrl, immediate[0..], mc[0..], uc[0..]
    if (r == XCH_RECORDS - 1) return 0;
    if (r >= 2 * NUM_OUTPUTS) return CTRL_CODE_W + (r - 2 * NUM_OUTPUTS) * IMM_CODE_W;
    if (r >= NUM_OUTPUTS) return CTRL_CODE_W + IMM_CHUNKS * IMM_CODE_W + (r - NUM_OUTPUTS) * MC_CODE_W;
    return CTRL_CODE_W + IMM_CHUNKS * IMM_CODE_W + NUM_OUTPUTS * MC_CODE_W + r * UC_CODE_W;
  endfunction

  // Expected record after a drop
  function automatic xch_records_t drop_record(xch_records_t records, int unsigned r);
    logic [ImmPadW-1:0] immediate;
    if (r < NUM_OUTPUTS) begin
      records.uc[r] = '0;
    end else if (r < 2 * NUM_OUTPUTS) begin
      records.mc[r-NUM_OUTPUTS] = '0;
    end else if (r < 2 * NUM_OUTPUTS + IMM_CHUNKS) begin
      immediate = ImmPadW'(records.immediate);
      immediate[(r-2*NUM_OUTPUTS)*IMM_CHUNK_W+:IMM_CHUNK_W] = '0;
      records.immediate = immediate[NUM_INPUTS-1:0];
    end else begin
      records.ctrl = '0;
    end
    return records;
  endfunction

  // Loan bit of one unicast lane, forced on every record of the slot
  bit           force_loan = 1'b0;
  logic         loan_value;
  int unsigned  loan_lane;
  int unsigned  loan_checks = 0;

  function automatic xch_records_t with_loan(xch_records_t records);
    if (force_loan) begin
      records.uc[loan_lane].valid = 1'b1;
      records.uc[loan_lane].loan = loan_value;
    end
    return records;
  endfunction

  // Slot driver
  xch_records_t own_sent;
  xch_records_t peer_sent [XCH_PEERS];
  xch_records_t peer_expect [XCH_PEERS];
  int unsigned  single_expect;
  int unsigned  double_expect;
  int unsigned  single_seen;
  int unsigned  double_seen;
  int unsigned  single_total;
  int unsigned  double_total;

  task automatic wait_phase(int unsigned k);
    do @(negedge clk); while (!phase[k]);
  endtask

  // Flips: list of (peer, record, bit) for this slot
  typedef struct {
    int unsigned peer;
    int unsigned record;
    int unsigned bit_index;
  } flip_t;

  task automatic run_slot(flip_t flips[$], bit check);
    xch_bus_t bus [XCH_PEERS];
    int unsigned flip_count [XCH_PEERS][XCH_RECORDS];
    logic [XCH_BUS_W-1:0] raw;
    xch_bus_t expect_own;

    // Phase 4: own records in
    wait_phase(PH_XCH_OUT - 1);
    own_sent = with_loan(random_records());
    records_in = own_sent;
    for (int unsigned p = 0; p < XCH_PEERS; p++) begin
      peer_sent[p] = with_loan(random_records());
      peer_expect[p] = as_sent(peer_sent[p]);
      bus[p] = encode_bus(peer_sent[p]);
      for (int unsigned r = 0; r < XCH_RECORDS; r++) flip_count[p][r] = 0;
    end
    foreach (flips[f]) begin
      raw = bus[flips[f].peer];
      raw[record_offset(flips[f].record) + flips[f].bit_index] ^= 1'b1;
      bus[flips[f].peer] = raw;
      flip_count[flips[f].peer][flips[f].record]++;
    end
    single_expect = 0;
    double_expect = 0;
    for (int unsigned p = 0; p < XCH_PEERS; p++) begin
      for (int unsigned r = 0; r < XCH_RECORDS; r++) begin
        if (flip_count[p][r] == 1) single_expect++;
        if (flip_count[p][r] == 2) begin
          double_expect++;
          peer_expect[p] = drop_record(peer_expect[p], r);
        end
      end
    end

    // Phase 5: the bus leaves
    wait_phase(PH_XCH_OUT);
    records_in = random_records();
    expect_own = encode_bus(own_sent);
    if (check && aligned && xch_out !== expect_own) begin
      fail($sformatf("xch_o does not match the code of the own records"));
    end
    if (check && !aligned && xch_out !== '0) fail("xch_o not idle while unaligned");

    // Phase 6: the peer buses arrive, registered once by the chip top
    wait_phase(PH_XCH_IN);
    for (int unsigned p = 0; p < XCH_PEERS; p++) xch_in[p] = bus[p];

    // Phase 7: decoded records
    wait_phase(PH_RECORD);
    for (int unsigned p = 0; p < XCH_PEERS; p++) xch_in[p] = random_records();
    if (check && aligned) begin
      if (records_out[0] !== own_sent) fail("own records not delayed to phase 7");
      for (int unsigned p = 0; p < XCH_PEERS; p++) begin
        if (records_out[p+1] !== peer_expect[p]) begin
          fail($sformatf("peer %0d records wrong: got %h expected %h", p, records_out[p+1],
                         peer_expect[p]));
        end
      end
      // A kept record carries its loan bit, a dropped one is idle
      if (force_loan) begin
        for (int unsigned p = 0; p < XCH_PEERS; p++) begin
          logic want;
          want = (flip_count[p][loan_lane] >= 2) ? 1'b0 : loan_value;
          if (records_out[p+1].uc[loan_lane].loan !== want ||
              records_out[p+1].uc[loan_lane].valid !== (flip_count[p][loan_lane] < 2)) begin
            fail($sformatf("peer %0d lane %0d: loan %b valid %b after %0d flips, expected loan %b",
                           p, loan_lane, records_out[p+1].uc[loan_lane].loan,
                           records_out[p+1].uc[loan_lane].valid, flip_count[p][loan_lane], want));
          end
          loan_checks++;
        end
        if (records_out[0].uc[loan_lane].loan !== loan_value) fail("own loan bit lost");
      end
    end
    if (check && !aligned) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (records_out[g] !== '0) fail("records out while unaligned");
      end
    end

    // Error counts of the slot in the next clock, phase 0 or a waiting clock
    @(negedge clk);
    if (check) begin
      if (aligned && (single_error !== XCH_ERROR_W'(single_expect) ||
                      double_error !== XCH_ERROR_W'(double_expect))) begin
        fail($sformatf("error counts %0d/%0d, expected %0d/%0d", single_error, double_error,
                       single_expect, double_expect));
      end
      if (aligned) begin
        single_total += single_expect;
        double_total += double_expect;
      end
    end
  endtask

  // Pulses of the error counts outside the clock after phase 7, and the idle bus
  bit after_last = 1'b0;

  always @(posedge clk) after_last <= rst_n && phase[SLOT_CYCLES-1];

  always @(posedge clk) begin
    if (rst_n && !after_last && (single_error != 0 || double_error != 0)) begin
      fail("error count outside its clock");
    end
    if (rst_n && !phase[PH_XCH_OUT] && xch_out !== '0) fail("xch_o not idle outside phase 5");
    if (rst_n) begin
      single_seen += single_error;
      double_seen += double_error;
    end
  end

  // No error count from reset until the first exchange is received
  // The check runs at the falling edge, so that a reset taken at the rising edge has settled.
  bit received = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) received <= 1'b0;
    else if (aligned && phase[PH_XCH_IN]) received <= 1'b1;
  end

  always @(negedge clk) begin
    if (cycles > 0 && !received && (single_error !== '0 || double_error !== '0)) begin
      fail($sformatf("error counts %0d/%0d %s", single_error, double_error,
                     rst_n ? "before the first exchange after reset" : "in reset"));
    end
  end

  // Phase counter
  // With +stretch=N, N percent of the slots wait 1 to 7 clocks with no phase after phase 7.
  int unsigned stretch_percent;
  int unsigned wait_left;
  int unsigned waits_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 8'd1;
      wait_left = 0;
    end else if (phase[SLOT_CYCLES-1] && $urandom_range(99) < stretch_percent) begin
      wait_left = $urandom_range(SLOT_CYCLES - 1, 1);
      phase <= '0;
    end else if (phase == '0) begin
      waits_seen++;
      wait_left--;
      if (wait_left == 0) phase <= 8'd1;
    end else begin
      phase <= {phase[SLOT_CYCLES-2:0], phase[SLOT_CYCLES-1]};
    end
  end

  task automatic reset_and_align();
    flip_t none[$];
    rst_n = 1'b0;
    aligned = 1'b0;
    repeat (3) @(negedge clk);
    if (xch_out !== '0 || records_out !== '0 || single_error !== '0 || double_error !== '0) begin
      fail("outputs not idle in reset");
    end
    rst_n = 1'b1;
    run_slot(none, 1'b1);
    aligned = 1'b1;
    run_slot(none, 1'b0);
    repeat (20) run_slot(none, 1'b1);
  endtask

  initial begin
    flip_t flips[$];
    flip_t flip;
    int unsigned count;

    if (!$value$plusargs("stretch=%d", stretch_percent)) stretch_percent = 0;
    rst_n = 1'b0;
    aligned = 1'b0;
    records_in = '0;
    for (int unsigned p = 0; p < XCH_PEERS; p++) xch_in[p] = random_records();
    single_seen = 0;
    double_seen = 0;
    single_total = 0;
    double_total = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Unaligned slots: idle bus, no records
    repeat (3) run_slot(flips, 1'b1);
    aligned = 1'b1;
    repeat (2) run_slot(flips, 1'b0);

    // Clean slots
    repeat (20) run_slot(flips, 1'b1);

    // Every single-bit position of every record, on a rotating peer
    for (int unsigned r = 0; r < XCH_RECORDS; r++) begin
      for (int unsigned b = 0; b < record_width(r); b++) begin
        flips.delete();
        flip.peer = (r + b) % XCH_PEERS;
        flip.record = r;
        flip.bit_index = b;
        flips.push_back(flip);
        run_slot(flips, 1'b1);
      end
    end

    // Every pair of positions in a record of each kind
    for (int unsigned kind = 0; kind < 4; kind++) begin
      int unsigned r;
      r = (kind == 0) ? 0 : (kind == 1) ? NUM_OUTPUTS : (kind == 2) ? 2 * NUM_OUTPUTS : XCH_RECORDS - 1;
      for (int unsigned a = 0; a < record_width(r); a++) begin
        for (int unsigned b = a + 1; b < record_width(r); b++) begin
          flips.delete();
          flip.peer = (a + b) % XCH_PEERS;
          flip.record = r;
          flip.bit_index = a;
          flips.push_back(flip);
          flip.bit_index = b;
          flips.push_back(flip);
          run_slot(flips, 1'b1);
        end
      end
    end

    // Loan bit under no, single and double errors in every position of the lane's code word
    if ($test$plusargs("loan")) begin
      int unsigned loan_slots;
      loan_slots = 0;
      force_loan = 1'b1;
      for (int unsigned lane = 0; lane < NUM_OUTPUTS; lane++) begin
        for (int unsigned value = 0; value < 2; value++) begin
          loan_lane = lane;
          loan_value = value[0];
          flips.delete();
          run_slot(flips, 1'b1);
          for (int unsigned a = 0; a < UC_CODE_W; a++) begin
            flips.delete();
            flip.peer = (lane + a) % XCH_PEERS;
            flip.record = lane;
            flip.bit_index = a;
            flips.push_back(flip);
            run_slot(flips, 1'b1);
            for (int unsigned b = a + 1; b < UC_CODE_W; b++) begin
              flips.delete();
              flip.peer = (lane + a + b) % XCH_PEERS;
              flip.record = lane;
              flip.bit_index = a;
              flips.push_back(flip);
              flip.bit_index = b;
              flips.push_back(flip);
              run_slot(flips, 1'b1);
              loan_slots++;
            end
          end
        end
      end
      force_loan = 1'b0;
      $display("loan bit: %0d checks over %0d slots with a double error", loan_checks, loan_slots);
      if (loan_checks == 0 || loan_slots == 0) fail("the loan part checked nothing");
    end

    // Random flips on all peers, with unaligned stretches
    for (int unsigned s = 0; s < RandomSlots; s++) begin
      flips.delete();
      count = $urandom_range(0, 6);
      for (int unsigned f = 0; f < count; f++) begin
        flip.peer = $urandom_range(0, XCH_PEERS - 1);
        flip.record = $urandom_range(0, XCH_RECORDS - 1);
        flip.bit_index = $urandom_range(0, record_width(flip.record) - 1);
        // At most two flips per record, on distinct bits
        begin
          int unsigned same;
          bit duplicate;
          same = 0;
          duplicate = 0;
          foreach (flips[g]) begin
            if (flips[g].peer == flip.peer && flips[g].record == flip.record) begin
              same++;
              if (flips[g].bit_index == flip.bit_index) duplicate = 1;
            end
          end
          if (same < 2 && !duplicate) flips.push_back(flip);
        end
      end
      if (s % 500 == 250) begin
        aligned = 1'b0;
        run_slot(flips, 1'b1);
        aligned = 1'b1;
        run_slot(flips, 1'b0);
      end else begin
        run_slot(flips, 1'b1);
      end
    end

    // Reset in the clock that shows the error counts of a slot
    // The slot is not checked, because its counts are cut off by the reset.
    flips.delete();
    flip.peer = 0;
    flip.record = 0;
    flip.bit_index = 0;
    flips.push_back(flip);
    flip.bit_index = 1;
    flips.push_back(flip);
    flip.peer = 1;
    flips.push_back(flip);
    run_slot(flips, 1'b0);
    #0.5;
    reset_and_align();

    // Reset in mid-slot, then the instance is unaligned until the slot timer aligns again
    repeat ($urandom_range(1, 7)) @(negedge clk);
    reset_and_align();

    repeat (16) @(negedge clk);
    if (single_total == 0 || double_total == 0) fail("no errors were injected");
    if (single_seen < single_total || double_seen < double_total) begin
      fail($sformatf("counted %0d/%0d errors, injected %0d/%0d", single_seen, double_seen,
                     single_total, double_total));
    end
    $display("fcx: %0d single and %0d double errors corrected or dropped, %0d waiting clocks",
             single_total, double_total, waits_seen);
    if (stretch_percent != 0 && waits_seen == 0) fail("no waiting clock");
    report_result();
    $finish;
  end

endmodule
