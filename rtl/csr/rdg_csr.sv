// Configuration and status registers
//
// An APB4 slave with zero wait states. The read value and the error flag are registered in
// the setup phase and driven in the access phase, so the wide read mux has a clock of its
// own; writes act at the end of the access phase. The event vectors of the units are
// registered once and then feed the interrupt status, the captures and the counters.

`include "rdg_assert.svh"

module rdg_csr
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_csr_pkg::*;
(
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  input  logic        [GROUP_W-1:0]                             group_id_i,
  input  logic        [SLOT_CYCLES-1:0]                         phase_i,
  input  logic                                                  aligned_i,
  // APB4
  input  logic        [15:0]                                    paddr_i,
  input  logic                                                  psel_i,
  input  logic                                                  penable_i,
  input  logic                                                  pwrite_i,
  input  logic        [31:0]                                    pwdata_i,
  input  logic        [ 3:0]                                    pstrb_i,
  // Protection is not checked.
  // verilator lint_off UNUSEDSIGNAL
  input  logic        [ 2:0]                                    pprot_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic        [31:0]                                    prdata_o,
  output logic                                                  pready_o,
  output logic                                                  pslverr_o,
  output logic                                                  irq_o,
  // Events
  input  logic        [ NUM_INPUTS-1:0]                         crc_error_i,
  input  logic        [ NUM_INPUTS-1:0]                         disabled_input_i,
  input  logic        [ NUM_INPUTS-1:0]                         disabled_output_i,
  input  logic        [ NUM_INPUTS-1:0]                         malformed_i,
  input  logic        [ NUM_INPUTS-1:0]                         mc_empty_i,
  input  logic        [NUM_OUTPUTS-1:0]                         ecf_error_i,
  input  violation_t  [ NUM_INPUTS-1:0]                         violation_i,
  input  logic        [ NUM_INPUTS-1:0]                         fence_drop_i,
  input  logic        [ NUM_INPUTS-1:0]                         accepted_i,
  input  logic        [NUM_OUTPUTS-1:0]                         departure_i,
  input  logic        [NUM_OUTPUTS-1:0]                         egress_overflow_i,
  input  logic        [  NUM_BANKS-1:0]                         ram_single_i,
  input  ram_error_t  [  NUM_BANKS-1:0]                         ram_double_i,
  input  logic        [XCH_ERROR_W-1:0]                         xch_single_i,
  input  logic        [XCH_ERROR_W-1:0]                         xch_double_i,
  input  logic                                                  slot_phase_error_i,
  input  logic        [CELLS_LOST_W-1:0]                        cells_lost_i,
  input  logic                                                  drain_done_i,
  input  logic                                                  drain_abort_i,
  input  logic                                                  err_inject_done_i,
  // Status
  input  logic                                                  init_done_i,
  input  logic                                                  grant_busy_i,
  input  logic        [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]         fence_i,
  // Configuration
  output logic        [ NUM_INPUTS-1:0]                         input_enable_o,
  output logic        [NUM_OUTPUTS-1:0]                         output_enable_o,
  output logic        [NUM_OUTPUTS-1:0]                         subport_mode_o,
  output logic        [REFRESH_PERIOD_W-1:0]                    refresh_period_o,
  output logic        [DRAIN_TIME_W-1:0]                        drain_time_o,
  output logic        [23:0]                                    drain_timeout_o,
  output logic                                                  scrub_enable_o,
  output inject_t                                           err_inject_o,
  output logic        [ NUM_INPUTS-1:0][COUNT_W-1:0]            mc_area_o,
  output logic        [ NUM_INPUTS-1:0][LIMIT_W-1:0]            mc_limit_o,
  output logic        [NUM_OUTPUTS-1:0][LIMIT_W-1:0]            uc_limit_o,
  output logic        [NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0] eg_limit_o,
  output logic        [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0]        class_mode_o,
  output logic        [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][WEIGHT_W-1:0] class_min_bw_o,
  output logic        [NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0][WEIGHT_W-1:0] wrr_weight_o
);

  localparam int unsigned InputW = $clog2(NUM_INPUTS);
  localparam int unsigned OutputW = $clog2(NUM_OUTPUTS);

  // APB phases
  logic        setup;
  logic        write;
  logic [15:0] addr_q;

  assign setup = psel_i && !penable_i;
  assign write = psel_i && penable_i && pwrite_i;
  assign pready_o = 1'b1;

  // The address is stable from the setup phase, so writes decode a registered copy and
  // the read mux decodes the port in the setup phase.
  logic [15:0] read_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
    end else if (setup) begin
      addr_q <= read_addr;
    end
  end

  assign read_addr = {paddr_i[15:2], 2'b00};

  // Byte merges
  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] result;
    for (int unsigned b = 0; b < 4; b++) begin
      result[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return result;
  endfunction

  function automatic logic [7:0] limit_byte(logic [7:0] old_value, logic [7:0] new_value,
                                            logic strobe);
    if (!strobe) begin
      return old_value;
    end
    return (new_value == '0) ? 8'd1 : new_value;
  endfunction

  // Address decode
  typedef struct packed {
    logic               global_hit;
    logic               counter_hit;
    logic               crc_hit;
    logic               mc_area_hit;
    logic               mc_limit_hit;
    logic               uc_limit_hit;
    logic               eg_limit_hit;
    logic               fence_hit;
    logic [InputW-1:0]  row_index;
    logic [OutputW-1:0] uc_index;
    logic [OutputW-1:0] pair_index;
    logic [4:0]         counter_index;
  } decode_t;

  function automatic decode_t decode(logic [15:0] a);
    decode_t result;
    result.global_hit = a[15:8] == 8'h00 && a <= REG_RAM_ERROR_CAPTURE &&
        a != 16'h038 && a != 16'h03C && a != 16'h04C;
    result.counter_hit = a[15:8] == REG_COUNTERS[15:8] && 32'(a[7:2]) < 32'(NUM_COUNTERS);
    result.crc_hit = a[15:8] == REG_CNT_CRC_INPUT[15:8] && 32'(a[7:2]) < NUM_INPUTS;
    result.mc_area_hit = a[15:8] == REG_MC_AREA[15:8] && 32'(a[7:2]) < NUM_INPUTS;
    result.mc_limit_hit = a[15:8] == REG_MC_LIMIT[15:8] && 32'(a[7:2]) < NUM_INPUTS;
    result.uc_limit_hit = a[15:7] == REG_UC_LIMIT[15:7] && 32'(a[6:2]) < NUM_OUTPUTS;
    result.eg_limit_hit = a[15:7] == REG_EG_LIMIT[15:7] && 32'(a[6:3]) < NUM_OUTPUTS;
    result.fence_hit = a[15:7] == REG_FENCE[15:7] && 32'(a[6:3]) < NUM_OUTPUTS;
    result.row_index = a[InputW+1:2];
    result.uc_index = a[OutputW+1:2];
    result.pair_index = a[OutputW+2:3];
    result.counter_index = a[6:2];
    return result;
  endfunction

  decode_t read_decode;
  // The fence table is read only, so writes never look at its hit.
  // verilator lint_off UNUSEDSIGNAL
  decode_t write_decode;
  // verilator lint_on UNUSEDSIGNAL
  logic    counter_hit;
  logic    crc_hit;
  logic    mc_area_hit;
  logic    mc_limit_hit;
  logic    uc_limit_hit;
  logic    eg_limit_hit;
  logic    shadow_hit;
  logic [InputW-1:0]  row_index;
  logic [OutputW-1:0] uc_index;
  logic [OutputW-1:0] pair_index;
  logic [4:0]         counter_index;

  assign read_decode = decode(read_addr);
  assign write_decode = decode(addr_q);
  assign counter_hit = write_decode.counter_hit;
  assign crc_hit = write_decode.crc_hit;
  assign mc_area_hit = write_decode.mc_area_hit;
  assign mc_limit_hit = write_decode.mc_limit_hit;
  assign uc_limit_hit = write_decode.uc_limit_hit;
  assign eg_limit_hit = write_decode.eg_limit_hit;
  assign row_index = write_decode.row_index;
  assign uc_index = write_decode.uc_index;
  assign pair_index = write_decode.pair_index;
  assign counter_index = write_decode.counter_index;

  // Global registers
  logic                        commit_q;
  logic [NUM_PORTS-1:0]        port_enable_q;
  logic [NUM_OUTPUTS-1:0]      subport_mode_q;
  logic [REFRESH_PERIOD_W-1:0] refresh_period_q;
  logic [DRAIN_TIME_W-1:0]     drain_time_q;
  logic [23:0]                 drain_timeout_q;
  logic [31:0]                 drain_req_q;
  logic                        scrub_enable_q;
  logic [31:0]                 err_inject_q;
  logic [NUM_IRQS-1:0]         irq_status_q;
  logic [NUM_IRQS-1:0]         irq_enable_q;
  logic [31:0]                 violation_capture_q;
  logic [31:0]                 ram_capture_q;
  logic                        commit;
  logic [63:0]                 port_word;
  logic [15:0]                 refresh_merged;

  assign commit = commit_q && aligned_i && phase_i[SLOT_CYCLES-1];
  assign port_word = 64'(port_enable_q);
  assign refresh_merged = 16'(merge(32'(refresh_period_q), pwdata_i, pstrb_i));

  function automatic logic write_to(logic [15:0] target);
    return write && addr_q == target;
  endfunction

  // Double memory errors: the lowest bank of the clock and the count
  // Two registered levels of 16 banks each, so the wide search never meets an input port.
  localparam int unsigned BankGroup = 16;
  localparam int unsigned BankGroups = (NUM_BANKS + BankGroup - 1) / BankGroup;
  localparam int unsigned BankPad = BankGroups * BankGroup;
  localparam int unsigned GroupCountW = $clog2(BankGroup + 1);
  localparam int unsigned BankCountW = $clog2(NUM_BANKS + 1);

  ram_error_t [BankPad-1:0]                      ram_double_pad;
  ram_error_t [BankGroups-1:0]                   group_pick_q;
  logic       [BankGroups-1:0]                   group_valid_q;
  logic       [BankGroups-1:0][GroupCountW-1:0]  group_count_q;
  ram_error_t                                    ram_double_pick;
  logic       [BankCountW-1:0]                   ram_double_count;

  assign ram_double_pad = ($bits(ram_error_t) * BankPad)'(ram_double_i);

  // verilator lint_off PINCONNECTEMPTY
  for (genvar g = 0; g < BankGroups; g++) begin : g_bank_group
    logic [        BankGroup-1:0] valid;
    logic                         found;
    logic [$clog2(BankGroup)-1:0] first;
    logic [      GroupCountW-1:0] count;

    for (genvar b = 0; b < BankGroup; b++) begin : g_bank
      assign valid[b] = ram_double_pad[g*BankGroup+b].valid;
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

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_pick_q[g]  <= '0;
        group_valid_q[g] <= 1'b0;
        group_count_q[g] <= '0;
      end else begin
        group_pick_q[g]  <= found ? ram_double_pad[g*BankGroup+32'(first)] : '0;
        group_valid_q[g] <= found;
        group_count_q[g] <= count;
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
    for (int unsigned g = 0; g < BankGroups; g++) begin
      ram_double_count = ram_double_count + BankCountW'(group_count_q[g]);
    end
  end

  // Registered events
  logic [ NUM_INPUTS-1:0] crc_error_q;
  logic [ NUM_INPUTS-1:0] disabled_input_q;
  logic [ NUM_INPUTS-1:0] disabled_output_q;
  logic [ NUM_INPUTS-1:0] malformed_q;
  logic [ NUM_INPUTS-1:0] mc_empty_q;
  logic [NUM_OUTPUTS-1:0] ecf_error_q;
  violation_t [NUM_INPUTS-1:0] violation_q;
  logic [ NUM_INPUTS-1:0] violation_valid_q;
  logic [ NUM_INPUTS-1:0] fence_drop_q;
  logic [ NUM_INPUTS-1:0] accepted_q;
  logic [NUM_OUTPUTS-1:0] departure_q;
  logic [NUM_OUTPUTS-1:0] egress_overflow_q;
  logic [  NUM_BANKS-1:0] ram_single_q;
  ram_error_t             ram_double_q;
  logic [BankCountW-1:0]  ram_double_count_q;
  logic [XCH_ERROR_W-1:0] xch_single_q;
  logic [XCH_ERROR_W-1:0] xch_double_q;
  logic                   slot_phase_error_q;
  logic [CELLS_LOST_W-1:0] cells_lost_q;
  logic                   drain_done_q;
  logic                   drain_abort_q;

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
    end else begin
      crc_error_q        <= crc_error_i;
      disabled_input_q   <= disabled_input_i;
      disabled_output_q  <= disabled_output_i;
      malformed_q        <= malformed_i;
      mc_empty_q         <= mc_empty_i;
      ecf_error_q        <= ecf_error_i;
      violation_q        <= violation_i;
      fence_drop_q       <= fence_drop_i;
      accepted_q         <= accepted_i;
      departure_q        <= departure_i;
      egress_overflow_q  <= egress_overflow_i;
      ram_single_q       <= ram_single_i;
      ram_double_q       <= ram_double_pick;
      ram_double_count_q <= ram_double_count;
      xch_single_q       <= xch_single_i;
      xch_double_q       <= xch_double_i;
      slot_phase_error_q <= slot_phase_error_i;
      cells_lost_q       <= cells_lost_i;
      drain_done_q       <= drain_done_i;
      drain_abort_q      <= drain_abort_i;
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
  end

  // First violation of the clock, lowest row first
  logic              violation_found;
  logic [InputW-1:0] violation_first;
  violation_t        violation_pick;
  logic [31:0]       violation_word;
  logic [31:0]       ram_word;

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

  // Global register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q            <= 1'b0;
      port_enable_q       <= '0;
      subport_mode_q      <= '0;
      refresh_period_q    <= REFRESH_PERIOD_RESET;
      drain_time_q        <= DRAIN_TIME_RESET;
      drain_timeout_q     <= DRAIN_TIMEOUT_RESET;
      drain_req_q         <= '0;
      scrub_enable_q      <= 1'b1;
      err_inject_q        <= '0;
      irq_status_q        <= '0;
      irq_enable_q        <= '0;
      violation_capture_q <= '0;
      ram_capture_q       <= '0;
    end else begin
      // Commit; a write of the same clock waits for the next boundary
      if (write_to(REG_COMMIT) && pstrb_i[0] && pwdata_i[0]) begin
        commit_q <= 1'b1;
      end else if (commit) begin
        commit_q <= 1'b0;
      end

      if (write_to(REG_PORT_EN_LO)) begin
        port_enable_q <= NUM_PORTS'({port_word[63:32], merge(port_word[31:0], pwdata_i, pstrb_i)});
      end
      if (write_to(REG_PORT_EN_HI)) begin
        port_enable_q <= NUM_PORTS'({merge(port_word[63:32], pwdata_i, pstrb_i), port_word[31:0]});
      end
      if (write_to(REG_SUBPORT_MODE)) begin
        subport_mode_q <= NUM_OUTPUTS'(merge(32'(subport_mode_q), pwdata_i, pstrb_i));
      end
      if (write_to(REG_REFRESH_PERIOD)) begin
        refresh_period_q <= (refresh_merged == '0) ? 16'd1 : refresh_merged;
      end
      if (write_to(REG_DRAIN_TIME)) begin
        drain_time_q <= DRAIN_TIME_W'(merge(32'(drain_time_q), pwdata_i, pstrb_i));
      end
      if (write_to(REG_DRAIN_TIMEOUT)) begin
        drain_timeout_q <= 24'(merge(32'(drain_timeout_q), pwdata_i, pstrb_i));
      end
      if (write_to(REG_DRAIN_REQ)) begin
        drain_req_q <= merge(drain_req_q, pwdata_i, pstrb_i) & DRAIN_REQ_MASK;
      end
      if (write_to(REG_SCRUB_CTRL) && pstrb_i[0]) begin
        scrub_enable_q <= pwdata_i[0];
      end
      if (write_to(REG_ERR_INJECT)) begin
        err_inject_q <= merge(err_inject_q, pwdata_i, pstrb_i) & ERR_INJECT_MASK;
      end else if (err_inject_done_i) begin
        err_inject_q <= '0;
      end

      // Interrupts; a new event wins over its clear
      irq_status_q <= (irq_status_q &
                       ~(write_to(REG_IRQ_STATUS) ? NUM_IRQS'(merge('0, pwdata_i, pstrb_i)) : '0)) |
                      irq_set |
                      (write_to(REG_IRQ_TEST) ? NUM_IRQS'(merge('0, pwdata_i, pstrb_i)) : '0);
      if (write_to(REG_IRQ_ENABLE)) begin
        irq_enable_q <= NUM_IRQS'(merge(32'(irq_enable_q), pwdata_i, pstrb_i));
      end

      // Captures keep the first event until a write clears them
      if (violation_found && (!violation_capture_q[31] || write_to(REG_VIOLATION_CAPTURE))) begin
        violation_capture_q <= violation_word;
      end else if (write_to(REG_VIOLATION_CAPTURE)) begin
        violation_capture_q <= '0;
      end
      if (ram_double_q.valid && (!ram_capture_q[31] || write_to(REG_RAM_ERROR_CAPTURE))) begin
        ram_capture_q <= ram_word;
      end else if (write_to(REG_RAM_ERROR_CAPTURE)) begin
        ram_capture_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_o <= 1'b0;
    end else begin
      irq_o <= |(irq_status_q & irq_enable_q);
    end
  end

  // Tables
  logic [ NUM_INPUTS-1:0][COUNT_W-1:0]                 mc_area_q;
  logic [ NUM_INPUTS-1:0][LIMIT_W-1:0]                 mc_limit_q;
  logic [NUM_OUTPUTS-1:0][LIMIT_W-1:0]                 uc_limit_q;
  logic [NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0]  eg_limit_q;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_row
    logic select_area;
    logic select_limit;

    assign select_area = write && mc_area_hit && row_index == InputW'(i);
    assign select_limit = write && mc_limit_hit && row_index == InputW'(i);

    // An area above the largest is clamped to it.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mc_area_q[i]  <= '0;
        mc_limit_q[i] <= 8'd1;
      end else begin
        if (select_area && pstrb_i[0]) begin
          mc_area_q[i] <= (32'(pwdata_i[6:0]) > MC_AREA_MAX) ? COUNT_W'(MC_AREA_MAX)
                                                             : COUNT_W'(pwdata_i[6:0]);
        end
        if (select_limit) begin
          mc_limit_q[i] <= limit_byte(mc_limit_q[i], pwdata_i[7:0], pstrb_i[0]);
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    logic select_uc;
    logic select_eg_low;
    logic select_eg_high;

    assign select_uc = write && uc_limit_hit && uc_index == OutputW'(o);
    assign select_eg_low = write && eg_limit_hit && pair_index == OutputW'(o) && !addr_q[2];
    assign select_eg_high = write && eg_limit_hit && pair_index == OutputW'(o) && addr_q[2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        uc_limit_q[o] <= 8'd1;
        eg_limit_q[o] <= {NUM_AREAS{8'd1}};
      end else begin
        if (select_uc) begin
          uc_limit_q[o] <= limit_byte(uc_limit_q[o], pwdata_i[7:0], pstrb_i[0]);
        end
        if (select_eg_low) begin
          for (int unsigned a = 0; a < NUM_SUBPORTS; a++) begin
            eg_limit_q[o][a] <= limit_byte(eg_limit_q[o][a], pwdata_i[a*8+:8], pstrb_i[a]);
          end
        end
        if (select_eg_high) begin
          eg_limit_q[o][MC_AREA_INDEX] <= limit_byte(eg_limit_q[o][MC_AREA_INDEX], pwdata_i[7:0],
                                                     pstrb_i[0]);
        end
      end
    end
  end

  // Shadowed tables
  logic [31:0] shadow_rdata;

  rdg_csr_shadow u_shadow (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_i       (write),
    .write_addr_i  (addr_q[15:2]),
    .read_addr_i   (read_addr[15:2]),
    .wdata_i       (pwdata_i),
    .strb_i        (pstrb_i),
    .commit_i      (commit),
    .hit_o         (shadow_hit),
    .rdata_o       (shadow_rdata),
    .class_mode_o  (class_mode_o),
    .class_min_bw_o(class_min_bw_o),
    .wrr_weight_o  (wrr_weight_o)
  );

  // Counters
  logic [NUM_COUNTERS-1:0]                count_clear;
  logic [ NUM_INPUTS-1:0]                 crc_clear;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count;
  logic [ NUM_INPUTS-1:0][COUNTER_W-1:0]  crc_count;

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_clear
    assign count_clear[c] = write && counter_hit && counter_index == 5'(c);
  end

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_crc_clear
    assign crc_clear[i] = write && crc_hit && row_index == InputW'(i);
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
    .accepted_i        (accepted_q),
    .departure_i       (departure_q),
    .clear_i           (count_clear),
    .crc_clear_i       (crc_clear),
    .count_o           (count),
    .crc_count_o       (crc_count)
  );

  // Read mux
  logic [31:0] rdata;
  logic        mapped;
  logic [63:0] fence_row;

  // Padded to the index range, so that no read passes the end of the array
  logic [31:0][COUNTER_W-1:0] count_padded;

  assign count_padded = (32 * COUNTER_W)'(count);

  assign fence_row = 64'(fence_i[read_decode.pair_index]);

  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    if (read_decode.global_hit) begin
      unique case (read_addr)
        REG_ID:                rdata = ID_VALUE;
        REG_CONFIG: begin
          rdata[7:0] = 8'(NUM_INPUTS);
          rdata[15:8] = 8'(NUM_OUTPUTS);
          rdata[23:16] = 8'(XP_DEPTH - 1);
          rdata[25:24] = group_id_i;
        end
        REG_STATUS:            rdata = {28'd0, grant_busy_i, 1'b0, aligned_i, init_done_i};
        REG_COMMIT:            rdata = 32'(commit_q);
        REG_PORT_EN_LO:        rdata = port_word[31:0];
        REG_PORT_EN_HI:        rdata = port_word[63:32];
        REG_SUBPORT_MODE:      rdata = 32'(subport_mode_q);
        REG_REFRESH_PERIOD:    rdata = 32'(refresh_period_q);
        REG_DRAIN_TIME:        rdata = 32'(drain_time_q);
        REG_DRAIN_TIMEOUT:     rdata = 32'(drain_timeout_q);
        REG_DRAIN_REQ:         rdata = drain_req_q;
        REG_SCRUB_CTRL:        rdata = 32'(scrub_enable_q);
        REG_ERR_INJECT:        rdata = err_inject_q;
        REG_IRQ_STATUS:        rdata = 32'(irq_status_q);
        REG_IRQ_ENABLE:        rdata = 32'(irq_enable_q);
        REG_VIOLATION_CAPTURE: rdata = violation_capture_q;
        REG_RAM_ERROR_CAPTURE: rdata = ram_capture_q;
        default:               rdata = '0;
      endcase
    end else if (read_decode.counter_hit) begin
      rdata = count_padded[read_decode.counter_index];
    end else if (read_decode.crc_hit) begin
      rdata = crc_count[read_decode.row_index];
    end else if (read_decode.mc_area_hit) begin
      rdata = 32'(mc_area_q[read_decode.row_index]);
    end else if (read_decode.mc_limit_hit) begin
      rdata = 32'(mc_limit_q[read_decode.row_index]);
    end else if (read_decode.uc_limit_hit) begin
      rdata = 32'(uc_limit_q[read_decode.uc_index]);
    end else if (read_decode.eg_limit_hit) begin
      rdata = read_addr[2] ? 32'(eg_limit_q[read_decode.pair_index][MC_AREA_INDEX])
                           : 32'(eg_limit_q[read_decode.pair_index][NUM_SUBPORTS-1:0]);
    end else if (read_decode.fence_hit) begin
      rdata = read_addr[2] ? fence_row[63:32] : fence_row[31:0];
    end else if (shadow_hit) begin
      rdata = shadow_rdata;
    end else begin
      mapped = 1'b0;
    end
  end

  logic [31:0] rdata_q;
  logic        error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (setup) begin
      rdata_q <= rdata;
      error_q <= !mapped;
    end
  end

  assign prdata_o = rdata_q;
  assign pslverr_o = psel_i && penable_i && error_q;

  // Configuration outputs
  // Port enables written during the init sweep act when it ends.
  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      output_enable_o[o] = init_done_i && port_enable_q[32'(group_id_i) * NUM_OUTPUTS + o];
    end
  end

  assign input_enable_o = init_done_i ? port_enable_q[NUM_INPUTS-1:0] : '0;
  assign subport_mode_o = subport_mode_q;
  assign refresh_period_o = refresh_period_q;
  assign drain_time_o = drain_time_q;
  assign drain_timeout_o = drain_timeout_q;
  assign scrub_enable_o = scrub_enable_q;
  assign err_inject_o = '{
      arm: err_inject_q[0],
      pointer_ram: err_inject_q[1],
      double_error: err_inject_q[2],
      bank: err_inject_q[15:8],
      bit_index: err_inject_q[23:16]
  };
  assign mc_area_o = mc_area_q;
  assign mc_limit_o = mc_limit_q;
  assign uc_limit_o = uc_limit_q;
  assign eg_limit_o = eg_limit_q;

  // Assertions
  `RDG_ASSERT(a_access_follows_setup, psel_i && penable_i |-> $past(psel_i), clk_i, rst_ni)
  `RDG_ASSERT(a_address_stable, psel_i && penable_i |-> $stable(paddr_i), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_prdata_known, prdata_o, psel_i && penable_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_port_bits, NUM_PORTS <= 64 && NUM_INPUTS <= NUM_PORTS)

endmodule
