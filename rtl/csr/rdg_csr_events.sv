// Events of the units: interrupt status, captures and counters.
//
// The event vectors are registered once and then feed the interrupt status, the captures
// and the counters. The wide per-bank inputs (double memory errors and lost cells) are
// reduced in two registered levels of 16 banks, so that no wide search or sum starts at
// an input port.

`include "rdg_assert.svh"

module rdg_csr_events
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_csr_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Register access
    input  logic                                      write_i,
    input  logic       [           15:2]              write_addr_i,
    input  logic       [           31:0]              wdata_i,
    input  logic       [            3:0]              strb_i,
    input  logic       [           15:2]              read_addr_i,
    output logic                                      read_hit_o,
    output logic       [           31:0]              read_data_o,
    output logic                                      irq_o,
    // Events
    input  logic       [ NUM_INPUTS-1:0]              crc_error_i,
    input  logic       [ NUM_INPUTS-1:0]              disabled_input_i,
    input  logic       [ NUM_INPUTS-1:0]              disabled_output_i,
    input  logic       [ NUM_INPUTS-1:0]              malformed_i,
    input  logic       [ NUM_INPUTS-1:0]              mc_empty_i,
    input  logic       [NUM_OUTPUTS-1:0]              ecf_error_i,
    input  violation_t [ NUM_INPUTS-1:0]              violation_i,
    input  logic       [ NUM_INPUTS-1:0]              fence_drop_i,
    input  logic       [ NUM_INPUTS-1:0]              accepted_i,
    input  logic       [NUM_OUTPUTS-1:0]              departure_i,
    input  logic       [NUM_OUTPUTS-1:0]              egress_overflow_i,
    input  logic       [  NUM_BANKS-1:0]              ram_single_i,
    input  ram_error_t [  NUM_BANKS-1:0]              ram_double_i,
    input  logic       [XCH_ERROR_W-1:0]              xch_single_i,
    input  logic       [XCH_ERROR_W-1:0]              xch_double_i,
    input  logic                                      slot_phase_error_i,
    input  logic       [  NUM_BANKS-1:0][COUNT_W+1:0] cells_lost_i,
    input  logic                                      drain_done_i,
    input  logic                                      drain_abort_i,
    input  logic       [NUM_OUTPUTS-1:0]              context_parity_i,
    input  logic       [NUM_OUTPUTS-1:0]              loan_i,
    input  logic       [NUM_OUTPUTS-1:0]              take_i,
    input  logic       [NUM_OUTPUTS-1:0]              recall_i,
    input  logic       [NUM_OUTPUTS-1:0]              drained_i
);

  function automatic logic write_to(logic [15:2] target);
    return write_i && write_addr_i == target;
  endfunction

  // Bank reduction
  localparam int unsigned BankGroup = 16;
  localparam int unsigned BankGroups = (NUM_BANKS + BankGroup - 1) / BankGroup;
  localparam int unsigned BankPad = BankGroups * BankGroup;
  localparam int unsigned GroupCountW = $clog2(BankGroup + 1);
  localparam int unsigned BankCountW = $clog2(NUM_BANKS + 1);
  localparam int unsigned BankLostW = COUNT_W + 2;
  localparam int unsigned GroupLostW = BankLostW + $clog2(BankGroup);
  localparam int unsigned TotalLostW = GroupLostW + $clog2(BankGroups + 1);

  // A reinit covers at most one row and one column of crosspoints, each holding at most
  // XP_DEPTH cells, so the cells lost in one clock fit the counter increment. The clamp
  // only guards against a unit that breaks this.
  localparam int unsigned MaxCellsLost = (NUM_INPUTS + NUM_OUTPUTS) * XP_DEPTH;
  localparam int unsigned MaxIncrement = (1 << CELLS_LOST_W) - 1;

  typedef ram_error_t [BankGroup-1:0] bank_errors_t;
  typedef logic [BankGroup-1:0][BankLostW-1:0] bank_lost_t;

  bank_errors_t [BankGroups-1:0]                  ram_double_groups;
  bank_lost_t   [BankGroups-1:0]                  cells_lost_groups;
  ram_error_t   [BankGroups-1:0]                  group_pick_q;
  logic         [BankGroups-1:0]                  group_valid_q;
  logic         [BankGroups-1:0][GroupCountW-1:0] group_count_q;
  logic         [BankGroups-1:0][ GroupLostW-1:0] group_lost_q;
  ram_error_t                                     ram_double_pick;
  logic         [BankCountW-1:0]                  ram_double_count;
  logic         [TotalLostW-1:0]                  lost_total;

  // Padded with empty banks to whole groups
  assign ram_double_groups = ($bits(ram_error_t) * BankPad)'(ram_double_i);
  assign cells_lost_groups = (BankLostW * BankPad)'(cells_lost_i);

  // verilator lint_off PINCONNECTEMPTY
  for (genvar g = 0; g < BankGroups; g++) begin : g_bank_group
    logic [        BankGroup-1:0] valid;
    logic                         found;
    logic [$clog2(BankGroup)-1:0] first;
    logic [      GroupCountW-1:0] count;
    logic [       GroupLostW-1:0] lost;

    for (genvar b = 0; b < BankGroup; b++) begin : g_bank
      assign valid[b] = ram_double_groups[g][b].valid;
    end

    rdg_find_first #(
        .N(BankGroup)
    ) u_first (
        .in_i    (valid),
        .valid_o (found),
        .onehot_o(),
        .index_o (first)
    );

    rdg_popcount #(
        .N(BankGroup)
    ) u_count (
        .in_i   (valid),
        .count_o(count)
    );

    always_comb begin
      lost = '0;
      for (int unsigned b = 0; b < BankGroup; b++) begin
        lost = lost + GroupLostW'(cells_lost_groups[g][b]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_pick_q[g]  <= '0;
        group_valid_q[g] <= 1'b0;
        group_count_q[g] <= '0;
        group_lost_q[g]  <= '0;
      end else begin
        group_pick_q[g]  <= found ? ram_double_groups[g][first] : '0;
        group_valid_q[g] <= found;
        group_count_q[g] <= count;
        group_lost_q[g]  <= lost;
      end
    end
  end

  if (BankGroups > 1) begin : g_group_first
    logic                          group_found;
    logic [$clog2(BankGroups)-1:0] group_first;

    rdg_find_first #(
        .N(BankGroups)
    ) u_group_first (
        .in_i    (group_valid_q),
        .valid_o (group_found),
        .onehot_o(),
        .index_o (group_first)
    );

    assign ram_double_pick = group_found ? group_pick_q[group_first] : '0;
  end else begin : g_one_group
    assign ram_double_pick = group_valid_q[0] ? group_pick_q[0] : '0;
  end
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    ram_double_count = '0;
    lost_total = '0;
    for (int unsigned g = 0; g < BankGroups; g++) begin
      ram_double_count = ram_double_count + BankCountW'(group_count_q[g]);
      lost_total = lost_total + TotalLostW'(group_lost_q[g]);
    end
  end

  // Registered events
  logic       [  NUM_INPUTS-1:0] crc_error_q;
  logic       [  NUM_INPUTS-1:0] disabled_input_q;
  logic       [  NUM_INPUTS-1:0] disabled_output_q;
  logic       [  NUM_INPUTS-1:0] malformed_q;
  logic       [  NUM_INPUTS-1:0] mc_empty_q;
  logic       [ NUM_OUTPUTS-1:0] ecf_error_q;
  violation_t [  NUM_INPUTS-1:0] violation_q;
  logic       [  NUM_INPUTS-1:0] violation_valid_q;
  logic       [  NUM_INPUTS-1:0] fence_drop_q;
  logic       [  NUM_INPUTS-1:0] accepted_q;
  logic       [ NUM_OUTPUTS-1:0] departure_q;
  logic       [ NUM_OUTPUTS-1:0] egress_overflow_q;
  logic       [   NUM_BANKS-1:0] ram_single_q;
  ram_error_t                    ram_double_q;
  logic       [  BankCountW-1:0] ram_double_count_q;
  logic       [ XCH_ERROR_W-1:0] xch_single_q;
  logic       [ XCH_ERROR_W-1:0] xch_double_q;
  logic                          slot_phase_error_q;
  logic       [CELLS_LOST_W-1:0] cells_lost_q;
  logic                          drain_done_q;
  logic                          drain_abort_q;
  logic       [ NUM_OUTPUTS-1:0] context_parity_q;
  logic       [ NUM_OUTPUTS-1:0] loan_q;
  logic       [ NUM_OUTPUTS-1:0] take_q;
  logic       [ NUM_OUTPUTS-1:0] recall_q;
  logic                          all_drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_error_q        <= '0;
      disabled_input_q   <= '0;
      disabled_output_q  <= '0;
      malformed_q        <= '0;
      mc_empty_q         <= '0;
      ecf_error_q        <= '0;
      violation_q        <= '0;
      fence_drop_q       <= '0;
      accepted_q         <= '0;
      departure_q        <= '0;
      egress_overflow_q  <= '0;
      ram_single_q       <= '0;
      ram_double_q       <= '0;
      ram_double_count_q <= '0;
      xch_single_q       <= '0;
      xch_double_q       <= '0;
      slot_phase_error_q <= 1'b0;
      cells_lost_q       <= '0;
      drain_done_q       <= 1'b0;
      drain_abort_q      <= 1'b0;
      context_parity_q   <= '0;
      loan_q             <= '0;
      take_q             <= '0;
      recall_q           <= '0;
      all_drained_q      <= 1'b1;
    end else begin
      crc_error_q <= crc_error_i;
      disabled_input_q <= disabled_input_i;
      disabled_output_q <= disabled_output_i;
      malformed_q <= malformed_i;
      mc_empty_q <= mc_empty_i;
      ecf_error_q <= ecf_error_i;
      violation_q <= violation_i;
      fence_drop_q <= fence_drop_i;
      accepted_q <= accepted_i;
      departure_q <= departure_i;
      egress_overflow_q <= egress_overflow_i;
      ram_single_q <= ram_single_i;
      ram_double_q <= ram_double_pick;
      ram_double_count_q <= ram_double_count;
      xch_single_q <= xch_single_i;
      xch_double_q <= xch_double_i;
      slot_phase_error_q <= slot_phase_error_i;
      cells_lost_q       <= (32'(lost_total) > MaxIncrement) ? CELLS_LOST_W'(MaxIncrement)
                                                             : CELLS_LOST_W'(lost_total);
      drain_done_q <= drain_done_i;
      drain_abort_q <= drain_abort_i;
      context_parity_q <= context_parity_i;
      loan_q <= loan_i;
      take_q <= take_i;
      recall_q <= recall_i;
      all_drained_q <= &drained_i;
    end
  end

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_violation
    assign violation_valid_q[i] = violation_q[i].valid;
  end

  // Interrupt sources
  logic [NUM_IRQS-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CRC_ERROR] = |crc_error_q;
    irq_set[IRQ_ECF_ERROR] = |ecf_error_q;
    irq_set[IRQ_VIOLATION] = |violation_valid_q;
    irq_set[IRQ_EGRESS_OVERFLOW] = |egress_overflow_q;
    irq_set[IRQ_RAM_DOUBLE] = ram_double_q.valid;
    irq_set[IRQ_XCH_DOUBLE] = xch_double_q != '0;
    irq_set[IRQ_SLOT_PHASE] = slot_phase_error_q;
    irq_set[IRQ_DRAIN_DONE] = drain_done_q;
    irq_set[IRQ_DRAIN_ABORT] = drain_abort_q;
    irq_set[IRQ_CONTEXT_PARITY] = |context_parity_q;
    // The drained bits come straight from the arbiters' flops, so their AND is compared with
    // its copy of the clock before, and the status bit is set in the clock after they change.
    irq_set[IRQ_PLANE_DRAINED] = (&drained_i) && !all_drained_q;
  end

  // First violation of the clock, lowest row first. The pick is registered once more
  // before the capture, as the search and the capture do not fit in one clock.
  logic                     violation_found;
  logic       [INPUT_W-1:0] violation_first;
  violation_t               violation_pick;
  logic       [       31:0] violation_word;
  logic                     violation_found_q;
  logic       [       31:0] violation_word_q;
  logic       [       31:0] ram_word;

  // verilator lint_off PINCONNECTEMPTY
  rdg_find_first #(
      .N(NUM_INPUTS)
  ) u_violation_first (
      .in_i    (violation_valid_q),
      .valid_o (violation_found),
      .onehot_o(),
      .index_o (violation_first)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign violation_pick = violation_q[violation_first];

  always_comb begin
    violation_word = '0;
    violation_word[31] = violation_pick.valid;
    violation_word[21:16] = 6'(violation_pick.row);
    violation_word[11:8] = 4'(violation_pick.output_index);
    violation_word[2:0] = violation_pick.area;
    ram_word = '0;
    ram_word[31] = 1'b1;
    ram_word[30] = ram_double_q.pointer_ram;
    ram_word[21:16] = 6'(ram_double_q.row);
    ram_word[11:8] = 4'(ram_double_q.output_index);
    ram_word[7:0] = 8'(ram_double_q.word);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      violation_found_q <= 1'b0;
      violation_word_q  <= '0;
    end else begin
      violation_found_q <= violation_found;
      violation_word_q  <= violation_word;
    end
  end

  // Interrupt and capture registers
  logic [NUM_IRQS-1:0] irq_status_q;
  logic [NUM_IRQS-1:0] irq_enable_q;
  logic [NUM_IRQS-1:0] irq_cleared;
  logic [NUM_IRQS-1:0] irq_tested;
  logic [        31:0] violation_capture_q;
  logic [        31:0] ram_capture_q;

  always_comb begin
    irq_cleared = write_to(REG_IRQ_STATUS[15:2]) ? NUM_IRQS'(merge('0, wdata_i, strb_i)) : '0;
    irq_tested  = write_to(REG_IRQ_TEST[15:2]) ? NUM_IRQS'(merge('0, wdata_i, strb_i)) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q        <= '0;
      irq_enable_q        <= '0;
      violation_capture_q <= '0;
      ram_capture_q       <= '0;
      irq_o               <= 1'b0;
    end else begin
      // A new event wins over its clear.
      irq_status_q <= (irq_status_q & ~irq_cleared) | irq_set | irq_tested;
      if (write_to(REG_IRQ_ENABLE[15:2])) begin
        irq_enable_q <= NUM_IRQS'(merge(32'(irq_enable_q), wdata_i, strb_i));
      end
      irq_o <= |(irq_status_q & irq_enable_q);

      // Captures keep the first event until a write clears them.
      if (violation_found_q && (!violation_capture_q[31] || write_to(
              REG_VIOLATION_CAPTURE[15:2]
          ))) begin
        violation_capture_q <= violation_word_q;
      end else if (write_to(REG_VIOLATION_CAPTURE[15:2])) begin
        violation_capture_q <= '0;
      end
      if (ram_double_q.valid && (!ram_capture_q[31] || write_to(REG_RAM_ERROR_CAPTURE[15:2]))) begin
        ram_capture_q <= ram_word;
      end else if (write_to(REG_RAM_ERROR_CAPTURE[15:2])) begin
        ram_capture_q <= '0;
      end
    end
  end

  // Counters
  localparam int unsigned CounterSlots = 1 << COUNTER_INDEX_W;

  logic [NUM_COUNTERS-1:0]                count_clear;
  logic [  NUM_INPUTS-1:0]                crc_clear;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count;
  logic [CounterSlots-1:0][COUNTER_W-1:0] count_padded;
  logic [  NUM_INPUTS-1:0][COUNTER_W-1:0] crc_count;
  logic                                   counter_write;
  logic                                   crc_write;
  logic [ NUM_OUTPUTS-1:0]                loan_clear;
  logic [ NUM_OUTPUTS-1:0]                take_clear;
  logic [ NUM_OUTPUTS-1:0]                recall_clear;
  logic [ NUM_OUTPUTS-1:0][COUNTER_W-1:0] loan_count;
  logic [ NUM_OUTPUTS-1:0][COUNTER_W-1:0] take_count;
  logic [ NUM_OUTPUTS-1:0][COUNTER_W-1:0] recall_count;

  assign counter_write = write_i && counter_hit(write_addr_i);
  assign crc_write = write_i && row_hit(write_addr_i, REG_CNT_CRC_INPUT);

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_clear
    assign count_clear[c] = counter_write && counter_index(write_addr_i) == COUNTER_INDEX_W'(c);
  end

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_crc_clear
    assign crc_clear[i] = crc_write && row_index(write_addr_i) == INPUT_W'(i);
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_share_clear
    logic word;
    assign word = write_i && word_output(write_addr_i) == OUTPUT_W'(o);
    assign loan_clear[o] = word && output_hit(write_addr_i, REG_CNT_LOAN);
    assign take_clear[o] = word && output_hit(write_addr_i, REG_CNT_TAKE);
    assign recall_clear[o] = word && output_hit(write_addr_i, REG_CNT_RECALL);
  end

  rdg_csr_counters u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .crc_error_i       (crc_error_q),
      .disabled_input_i  (disabled_input_q),
      .disabled_output_i (disabled_output_q),
      .malformed_i       (malformed_q),
      .violation_i       (violation_valid_q),
      .fence_drop_i      (fence_drop_q),
      .ecf_error_i       (ecf_error_q),
      .egress_overflow_i (egress_overflow_q),
      .ram_single_i      (ram_single_q),
      .ram_double_i      (ram_double_count_q),
      .xch_single_i      (xch_single_q),
      .xch_double_i      (xch_double_q),
      .slot_phase_error_i(slot_phase_error_q),
      .mc_empty_i        (mc_empty_q),
      .cells_lost_i      (cells_lost_q),
      .drain_abort_i     (drain_abort_q),
      .context_parity_i  (context_parity_q),
      .accepted_i        (accepted_q),
      .departure_i       (departure_q),
      .clear_i           (count_clear),
      .crc_clear_i       (crc_clear),
      .loan_i            (loan_q),
      .take_i            (take_q),
      .recall_i          (recall_q),
      .loan_clear_i      (loan_clear),
      .take_clear_i      (take_clear),
      .recall_clear_i    (recall_clear),
      .count_o           (count),
      .crc_count_o       (crc_count),
      .loan_count_o      (loan_count),
      .take_count_o      (take_count),
      .recall_count_o    (recall_count)
  );

  // The counter table is padded to its index; the padding is never read, as the hit
  // excludes those words.
  assign count_padded = (CounterSlots * COUNTER_W)'(count);

  // Read
  logic [COUNTER_INDEX_W-1:0] read_counter;

  assign read_counter = counter_index(read_addr_i);

  // The words are disjoint, so the read is an OR of the selected words.
  always_comb begin
    read_hit_o  = 1'b0;
    read_data_o = '0;
    if (read_addr_i == REG_IRQ_STATUS[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(irq_status_q);
    end
    if (read_addr_i == REG_IRQ_ENABLE[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(irq_enable_q);
    end
    // IRQ_TEST is write only and reads zero.
    if (read_addr_i == REG_IRQ_TEST[15:2]) begin
      read_hit_o = 1'b1;
    end
    if (read_addr_i == REG_VIOLATION_CAPTURE[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | violation_capture_q;
    end
    if (read_addr_i == REG_RAM_ERROR_CAPTURE[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | ram_capture_q;
    end
    if (counter_hit(read_addr_i)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | count_padded[read_counter];
    end
    if (row_hit(read_addr_i, REG_CNT_CRC_INPUT)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | crc_count[row_index(read_addr_i)];
    end
    if (output_hit(read_addr_i, REG_CNT_LOAN)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | loan_count[word_output(read_addr_i)];
    end
    if (output_hit(read_addr_i, REG_CNT_TAKE)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | take_count[word_output(read_addr_i)];
    end
    if (output_hit(read_addr_i, REG_CNT_RECALL)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | recall_count[word_output(read_addr_i)];
    end
  end

  // Assertions
  `RDG_ASSERT(a_counter_index, counter_hit(read_addr_i) |-> 32'(read_counter) < NUM_COUNTERS,
              clk_i, rst_ni)
  `RDG_ASSERT(a_cells_lost_bound, 32'(lost_total) <= MaxCellsLost, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_lost_fits, MaxCellsLost < (1 << CELLS_LOST_W))
  `RDG_ASSERT_INIT(a_table_sizes, CounterSlots >= NUM_COUNTERS && NUM_INPUTS == (1 << INPUT_W))
  `RDG_ASSERT_INIT(a_bank_groups,
                   NUM_BANKS % BankGroup == 0 && (BankGroups & (BankGroups - 1)) == 0)

endmodule
