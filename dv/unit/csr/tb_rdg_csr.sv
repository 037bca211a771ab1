// Register block testbench with a register model written from the map

`timescale 1ns / 1ps

module tb_rdg_csr;

  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_csr_pkg::*;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned Banks = NUM_BANK_GROUPS * NUM_OUTPUTS;
  localparam logic [1:0] Group = 2'd2;

  // DUT
  logic                                                   clk;
  logic                                                   rst_n;
  logic        [SLOT_CYCLES-1:0]                          phase;
  logic                                                   aligned;
  logic                                                   slot_sync;
  logic        [15:0]                                     paddr;
  logic                                                   psel;
  logic                                                   penable;
  logic                                                   pwrite;
  logic        [31:0]                                     pwdata;
  logic        [ 3:0]                                     pstrb;
  logic        [31:0]                                     prdata;
  logic                                                   pready;
  logic                                                   pslverr;
  logic                                                   irq;
  logic        [ NUM_INPUTS-1:0]                          crc_error;
  logic        [ NUM_INPUTS-1:0]                          disabled_input;
  logic        [ NUM_INPUTS-1:0]                          disabled_output;
  logic        [ NUM_INPUTS-1:0]                          malformed;
  logic        [ NUM_INPUTS-1:0]                          mc_empty;
  logic        [NUM_OUTPUTS-1:0]                          ecf_error;
  violation_t  [ NUM_INPUTS-1:0]                          violation;
  logic        [ NUM_INPUTS-1:0]                          fence_drop;
  logic        [ NUM_INPUTS-1:0]                          accepted;
  logic        [NUM_OUTPUTS-1:0]                          departure;
  logic        [NUM_OUTPUTS-1:0]                          egress_overflow;
  logic        [      Banks-1:0]                          ram_single;
  ram_error_t  [      Banks-1:0]                          ram_double;
  logic        [XCH_ERROR_W-1:0]                          xch_single;
  logic        [XCH_ERROR_W-1:0]                          xch_double;
  logic                                                   slot_phase_error;
  logic        [      Banks-1:0][COUNT_W+1:0]             cells_lost;
  logic                                                   drain_done;
  logic                                                   drain_abort;
  logic        [NUM_OUTPUTS-1:0]                          context_parity;
  logic        [ NUM_INPUTS-1:0]                          plane_left;
  logic        [NUM_OUTPUTS-1:0]                          drained;
  logic                                                   err_inject_done;
  drain_req_t                                             drain_req;
  drain_req_t                                             drain_apply;
  logic                                                   drain_busy;
  logic                                                   drain_aborted;
  logic        [DRAIN_COUNT_W-1:0]                        drain_queued;
  logic                                                   drain_resync_pending;
  logic                                                   drain_queue_full;
  logic                                                   init_done;
  logic                                                   grant_busy;
  logic        [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]          fence;
  logic        [ NUM_INPUTS-1:0]                          input_enable;
  logic        [NUM_OUTPUTS-1:0]                          output_enable;
  logic        [NUM_OUTPUTS-1:0]                          subport_mode;
  logic        [REFRESH_PERIOD_W-1:0]                     refresh_period;
  logic        [DRAIN_TIME_W-1:0]                         drain_time;
  logic        [23:0]                                     drain_timeout;
  logic                                                   scrub_enable;
  inject_t                                            err_inject;
  logic        [ NUM_INPUTS-1:0][COUNT_W-1:0]             mc_area;
  logic        [ NUM_INPUTS-1:0][LIMIT_W-1:0]             mc_limit;
  logic        [NUM_OUTPUTS-1:0][LIMIT_W-1:0]             uc_limit;
  logic        [NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0] eg_limit;
  logic        [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0]         class_mode;
  logic        [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][7:0]    class_min_bw;
  logic        [NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0][7:0]    wrr_weight;
  logic        [NUM_OUTPUTS-1:0]                          shaped;
  shape_cfg_t  [NUM_OUTPUTS-1:0][NUM_BUCKETS-1:0]         shape_cfg;
  logic        [NUM_OUTPUTS-1:0]                          marked;
  mark_cfg_t   [NUM_OUTPUTS-1:0]                          mark_cfg;
  logic        [NUM_OUTPUTS-1:0]                          loan;
  logic        [NUM_OUTPUTS-1:0]                          take;
  logic        [NUM_OUTPUTS-1:0]                          recall_event;
  share_cfg_t  [NUM_OUTPUTS-1:0]                          share_cfg;
  logic        [NUM_OUTPUTS-1:0]                          share_pending;
  logic        [RECALL_IDLE_W-1:0]                        recall_idle;
  logic                                                   recall_idle_write;

  rdg_csr dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .group_id_i        (Group),
    .phase_i           (phase),
    .aligned_i         (aligned),
    .paddr_i           (paddr),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (3'b000),
    .prdata_o          (prdata),
    .pready_o          (pready),
    .pslverr_o         (pslverr),
    .irq_o             (irq),
    .crc_error_i       (crc_error),
    .disabled_input_i  (disabled_input),
    .disabled_output_i (disabled_output),
    .malformed_i       (malformed),
    .mc_empty_i        (mc_empty),
    .ecf_error_i       (ecf_error),
    .violation_i       (violation),
    .fence_drop_i      (fence_drop),
    .accepted_i        (accepted),
    .departure_i       (departure),
    .egress_overflow_i (egress_overflow),
    .ram_single_i      (ram_single),
    .ram_double_i      (ram_double),
    .xch_single_i      (xch_single),
    .xch_double_i      (xch_double),
    .slot_phase_error_i(slot_phase_error),
    .cells_lost_i      (cells_lost),
    .drain_done_i      (drain_done),
    .drain_abort_i     (drain_abort),
    .err_inject_done_i (err_inject_done),
    .context_parity_i  (context_parity),
    .shaped_i          (shaped),
    .marked_i          (marked),
    .loan_i            (loan),
    .take_i            (take),
    .recall_i          (recall_event),
    .plane_left_i      (plane_left),
    .drained_i         (drained),
    .drain_req_o       (drain_req),
    .drain_apply_i     (drain_apply),
    .drain_busy_i      (drain_busy),
    .drain_aborted_i   (drain_aborted),
    .drain_queued_i    (drain_queued),
    .drain_resync_pending_i(drain_resync_pending),
    .drain_queue_full_i(drain_queue_full),
    .init_done_i       (init_done),
    .grant_busy_i      (grant_busy),
    .fence_i           (fence),
    .input_enable_o    (input_enable),
    .output_enable_o   (output_enable),
    .subport_mode_o    (subport_mode),
    .refresh_period_o  (refresh_period),
    .drain_time_o      (drain_time),
    .drain_timeout_o   (drain_timeout),
    .scrub_enable_o    (scrub_enable),
    .err_inject_o      (err_inject),
    .mc_area_o         (mc_area),
    .mc_limit_o        (mc_limit),
    .uc_limit_o        (uc_limit),
    .eg_limit_o        (eg_limit),
    .class_mode_o      (class_mode),
    .class_min_bw_o    (class_min_bw),
    .wrr_weight_o      (wrr_weight),
    .shape_cfg_o       (shape_cfg),
    .mark_cfg_o        (mark_cfg),
    .share_cfg_o       (share_cfg),
    .share_pending_o   (share_pending),
    .recall_idle_o     (recall_idle),
    .recall_idle_write_o(recall_idle_write)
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

  // Slot timer model, from the specification's slot rules: phase 0 comes eight clocks after
  // the last rising edge of the strobe. A slot that an edge finds away from phase 0 runs to
  // its phase 7 and then waits with the phase vector at zero. The timer is aligned from the
  // phase 0 that the first edge places. Most tests drive the alignment themselves, and
  // follow_timer hands it to the model.
  localparam int unsigned NoEdge = 1000;

  logic        sync_q;
  int unsigned edge_age;
  bit          edge_seen;
  bit          timer_aligned;
  bit          follow_timer = 1'b0;

  function automatic int unsigned next_age(logic rising, int unsigned age);
    if (rising) return 1;
    return (age < NoEdge) ? age + 1 : age;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 8'd1;
      sync_q <= 1'b0;
      edge_age <= NoEdge;
      edge_seen <= 1'b0;
      timer_aligned <= 1'b0;
      if (follow_timer) aligned <= 1'b0;
    end else begin
      automatic logic rising = slot_sync && !sync_q;
      automatic int unsigned age = next_age(rising, edge_age);
      automatic logic [SLOT_CYCLES-1:0] next_phase;
      if (phase == '0 || phase[SLOT_CYCLES-1]) next_phase = (age >= SLOT_CYCLES) ? 8'd1 : 8'd0;
      else next_phase = phase << 1;
      sync_q <= slot_sync;
      edge_age <= age;
      edge_seen <= edge_seen || rising;
      phase <= next_phase;
      if (next_phase[0] && (edge_seen || rising)) timer_aligned <= 1'b1;
      if (follow_timer) aligned <= timer_aligned || (next_phase[0] && (edge_seen || rising));
    end
  end

  // RECALL_IDLE write pulses, each in the access clock of a write to the register
  int unsigned recall_idle_writes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (recall_idle_write === 1'b1) begin
        recall_idle_writes++;
        if (!(psel && penable && pwrite && paddr[15:2] == REG_RECALL_IDLE[15:2])) begin
          fail("RECALL_IDLE write pulse outside the access clock of its write");
        end
      end else if (recall_idle_write !== 1'b0) begin
        fail("RECALL_IDLE write pulse unknown");
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Drain sequencer stand-in: a queue count that takes a request at the end of the clock in
  // which it arrives, and a monitor that matches each request with the one the model expects

  typedef struct {
    int unsigned due;
    drain_req_t  request;
  } expected_request_t;

  int unsigned       stub_count;
  int unsigned       monitor_cycle;
  expected_request_t expected_requests[$];

  assign drain_queued = DRAIN_COUNT_W'(stub_count);
  assign drain_queue_full = (stub_count >= DRAIN_QUEUE_DEPTH);

  always @(posedge clk) begin
    if (rst_n) begin
      if (expected_requests.size() != 0 && expected_requests[0].due == monitor_cycle) begin
        if (drain_req !== expected_requests[0].request) begin
          fail($sformatf("drain request %h, expected %h", drain_req, expected_requests[0].request));
        end
        void'(expected_requests.pop_front());
      end else if (drain_req.valid !== 1'b0) begin
        fail($sformatf("unexpected drain request %h", drain_req));
      end
      if (drain_req.valid === 1'b1) stub_count <= stub_count + 1;
    end
    monitor_cycle <= monitor_cycle + 1;
  end

  // ---------------------------------------------------------------------------------------
  // Register model

  logic [31:0] m_commit;
  logic [63:0] m_port_en;
  logic [31:0] m_subport;
  logic [31:0] m_refresh;
  logic [31:0] m_drain_time;
  logic [31:0] m_drain_timeout;
  logic [31:0] m_drain_req;
  int unsigned m_queued;
  logic [31:0] m_scrub;
  logic [31:0] m_err_inject;
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic [31:0] m_violation_capture;
  logic [31:0] m_ram_capture;
  logic [31:0] m_counter [19];
  logic [31:0] m_crc_counter [NUM_INPUTS];
  logic [7:0]  m_mc_area [NUM_INPUTS];
  logic [7:0]  m_mc_limit [NUM_INPUTS];
  logic [7:0]  m_uc_limit [NUM_OUTPUTS];
  logic [7:0]  m_eg_limit [NUM_OUTPUTS][5];
  logic [7:0]  m_mode [NUM_OUTPUTS];
  logic [7:0]  m_mode_live [NUM_OUTPUTS];
  logic [7:0]  m_min_bw [NUM_OUTPUTS][8];
  logic [7:0]  m_min_bw_live [NUM_OUTPUTS][8];
  logic [7:0]  m_weight [NUM_OUTPUTS*NUM_INPUTS];
  logic [7:0]  m_weight_live [NUM_OUTPUTS*NUM_INPUTS];
  logic [31:0] m_shape [NUM_OUTPUTS][5];
  logic [31:0] m_shape_live [NUM_OUTPUTS][5];
  logic [31:0] m_shaped_count [NUM_OUTPUTS];
  logic [31:0] m_mark [NUM_OUTPUTS];
  logic [31:0] m_mark_live [NUM_OUTPUTS];
  logic [31:0] m_marked_count [NUM_OUTPUTS];
  logic [31:0] m_share [NUM_OUTPUTS];
  logic [31:0] m_share_live [NUM_OUTPUTS];
  logic [31:0] m_recall_idle;
  logic [31:0] m_loan_count [NUM_OUTPUTS];
  logic [31:0] m_take_count [NUM_OUTPUTS];
  logic [31:0] m_recall_count [NUM_OUTPUTS];
  int unsigned m_recall_idle_writes;

  // PLANE_DRAINED interrupt: a rise of the AND of the drained bits, seen clock by clock
  bit m_drained_all_last;
  int unsigned drained_rises;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ((&drained) && !m_drained_all_last) begin
        m_irq_status[10] = 1;
        drained_rises++;
      end
      m_drained_all_last = &drained;
    end
  end

  task automatic model_reset();
    m_drained_all_last = 1;
    m_commit = 0;
    m_port_en = 0;
    m_subport = 0;
    m_refresh = 1024;
    m_drain_time = 1024;
    m_drain_timeout = 32'h10000;
    m_drain_req = 0;
    m_queued = 0;
    m_scrub = 1;
    m_err_inject = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_violation_capture = 0;
    m_ram_capture = 0;
    foreach (m_counter[c]) m_counter[c] = 0;
    foreach (m_crc_counter[i]) m_crc_counter[i] = 0;
    foreach (m_mc_area[i]) begin
      m_mc_area[i] = 0;
      m_mc_limit[i] = 1;
    end
    foreach (m_uc_limit[o]) begin
      m_uc_limit[o] = 1;
      for (int unsigned a = 0; a < 5; a++) m_eg_limit[o][a] = 1;
      m_mode[o] = 8'hFF;
      m_mode_live[o] = 8'hFF;
      for (int unsigned c = 0; c < 8; c++) begin
        m_min_bw[o][c] = 0;
        m_min_bw_live[o][c] = 0;
      end
    end
    foreach (m_weight[n]) begin
      m_weight[n] = 1;
      m_weight_live[n] = 1;
    end
    foreach (m_shape[o, b]) begin
      m_shape[o][b] = 32'h0101_0000;
      m_shape_live[o][b] = 32'h0101_0000;
    end
    foreach (m_shaped_count[o]) m_shaped_count[o] = 0;
    foreach (m_mark[o]) begin
      m_mark[o] = 0;
      m_mark_live[o] = 0;
      m_marked_count[o] = 0;
    end
    foreach (m_share[o]) begin
      m_share[o] = 32'h100;
      m_share_live[o] = 32'h100;
      m_loan_count[o] = 0;
      m_take_count[o] = 0;
      m_recall_count[o] = 0;
    end
    m_recall_idle = 0;
  endtask

  // Mapped addresses, from the register tables
  function automatic bit model_mapped(logic [15:0] address);
    int unsigned a;
    a = address & 16'hFFFC;
    if (a <= 32'h034) return 1;
    if (a >= 32'h040 && a <= 32'h048) return 1;
    if (a == 32'h050 || a == 32'h054 || a == 32'h058) return 1;
    if (a >= 32'h060 && a <= 32'h068) return 1;
    if (a >= 32'h740 && a < 32'h740 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'h780 && a < 32'h780 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'hB00 && a < 32'hB00 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'hB40 && a < 32'hB40 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'hB80 && a < 32'hB80 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'h100 && a <= 32'h148) return 1;
    if (a >= 32'h180 && a < 32'h180 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'h1C0 && a < 32'h1C0 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'h200 && a < 32'h200 + 4 * NUM_INPUTS) return 1;
    if (a >= 32'h300 && a < 32'h300 + 4 * NUM_INPUTS) return 1;
    if (a >= 32'h400 && a < 32'h400 + 4 * NUM_INPUTS) return 1;
    if (a >= 32'h500 && a < 32'h500 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'h580 && a < 32'h580 + 8 * NUM_OUTPUTS) return 1;
    if (a >= 32'h600 && a < 32'h600 + 16 * NUM_OUTPUTS && (a % 16) != 12) return 1;
    if (a >= 32'h700 && a < 32'h700 + 4 * NUM_OUTPUTS) return 1;
    if (a >= 32'h800 && a < 32'h800 + 8 * NUM_OUTPUTS) return 1;
    if (a >= 32'h900 && a < 32'h900 + 32 * NUM_OUTPUTS && (a % 32) < 4 * 5) return 1;
    if (a >= 32'h1000 && a < 32'h1000 + NUM_OUTPUTS * NUM_INPUTS) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] bytes(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    for (int unsigned b = 0; b < 4; b++) begin
      if (strobe[b]) old_value[b*8+:8] = new_value[b*8+:8];
    end
    return old_value;
  endfunction

  // SHAPE keeps [16:0] rate, [20] enable and [31:24] depth. The strobes merge first, and a
  // rate above 65,536 is then stored as 65,536.
  function automatic logic [31:0] shape_store(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] word;
    word = bytes(old_value, new_value, strobe) & 32'hFF11_FFFF;
    if (word[16:0] > 17'd65536) word[16:0] = 17'd65536;
    return word;
  endfunction

  function automatic logic [15:0] shape_address(int unsigned o, int unsigned b);
    return 16'(32'h900 + 32 * o + 4 * b);
  endfunction

  function automatic logic [15:0] shaped_address(int unsigned o);
    return 16'(32'h180 + 4 * o);
  endfunction

  function automatic logic [15:0] mark_address(int unsigned o);
    return 16'(32'h700 + 4 * o);
  endfunction

  function automatic logic [15:0] marked_address(int unsigned o);
    return 16'(32'h1C0 + 4 * o);
  endfunction

  // SHARE keeps [0] enable, [13:8] G and [17:16] k. The strobes merge first, and G is then
  // stored from 1 to XP_DEPTH / 4.
  function automatic logic [31:0] share_store(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] word;
    word = bytes(old_value, new_value, strobe) & 32'h0003_3F01;
    if (word[13:8] == 0) word[13:8] = 1;
    if (word[13:8] > XP_DEPTH / 4) word[13:8] = 6'(XP_DEPTH / 4);
    return word;
  endfunction

  function automatic logic [15:0] share_address(int unsigned o);
    return 16'(32'h740 + 4 * o);
  endfunction

  function automatic logic [15:0] share_live_address(int unsigned o);
    return 16'(32'h780 + 4 * o);
  endfunction

  function automatic bit own_enabled(int unsigned o);
    return m_port_en[Group*NUM_OUTPUTS+o];
  endfunction

  function automatic logic [7:0] limit(logic [7:0] old_value, logic [7:0] new_value, bit strobe);
    if (!strobe) return old_value;
    return (new_value == 0) ? 8'd1 : new_value;
  endfunction

  // A DRAIN_REQ write is queued when its operation, port and resize value are valid and the
  // queue has room.
  function automatic bit model_drain_ok(logic [31:0] word);
    int unsigned op;
    int unsigned port;
    int unsigned value;
    op = word[2:0];
    port = word[13:8];
    value = word[23:16];
    if (op < 1 || op > 4) return 0;
    if (port >= NUM_PORTS) return 0;
    if (op == 2 && value > MC_AREA_MAX) return 0;
    return m_queued < DRAIN_QUEUE_DEPTH;
  endfunction

  function automatic logic [31:0] drain_word(logic [31:0] data, logic [3:0] strobe);
    return bytes(m_drain_req, data, strobe) & 32'h00FF_3F07;
  endfunction

  function automatic bit model_write_error(logic [15:0] address, logic [31:0] data,
                                           logic [3:0] strobe);
    if (!model_mapped(address)) return 1;
    if ((address & 16'hFFFC) == 16'h028) return !model_drain_ok(drain_word(data, strobe));
    return 0;
  endfunction

  // An applied setting of the drain sequencer
  // SHARE_LIVE takes SHARE at a mode apply of its output and follows it while the output is
  // disabled.
  task automatic model_apply(int unsigned op, int unsigned port, logic [7:0] value);
    case (op)
      1: if (port / NUM_OUTPUTS == Group) begin
        m_subport[port%NUM_OUTPUTS] = value[0];
        m_share_live[port%NUM_OUTPUTS] = m_share[port%NUM_OUTPUTS];
      end
      2: if (port < NUM_INPUTS) m_mc_area[port] = value;
      3: m_port_en[port] = value[0];
      default: ;
    endcase
    foreach (m_share[o]) if (!own_enabled(o)) m_share_live[o] = m_share[o];
  endtask

  task automatic model_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    int unsigned a;
    int unsigned n;
    a = address & 16'hFFFC;
    if (!model_mapped(address)) return;
    case (a)
      32'h00C: if (strobe[0] && data[0]) m_commit = 1;
      // Ports are only enabled directly, and only disabled outputs change their mode.
      32'h010: m_port_en[31:0] |= bytes(0, data, strobe);
      32'h014: m_port_en[63:32] |= bytes(0, data, strobe);
      32'h018: begin
        n = bytes(m_subport, data, strobe);
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          if (!m_port_en[Group*NUM_OUTPUTS+o]) m_subport[o] = n[o];
        end
      end
      32'h01C: begin
        m_refresh = bytes(m_refresh, data, strobe) & 32'hFFFF;
        if (m_refresh == 0) m_refresh = 1;
      end
      32'h020: m_drain_time = bytes(m_drain_time, data, strobe) & 32'hF_FFFF;
      32'h024: m_drain_timeout = bytes(m_drain_timeout, data, strobe) & 32'hFF_FFFF;
      32'h028: begin
        if (model_drain_ok(drain_word(data, strobe))) begin
          expected_request_t expected;
          m_drain_req = drain_word(data, strobe);
          m_queued++;
          expected.due = monitor_cycle;
          expected.request = '{valid: 1'b1, op: drain_op_e'(m_drain_req[2:0]),
                               port: PORT_W'(m_drain_req[13:8]), value: m_drain_req[23:16]};
          expected_requests.push_back(expected);
        end
      end
      32'h030: m_scrub = bytes(m_scrub, data, strobe) & 1;
      32'h034: m_err_inject = bytes(m_err_inject, data, strobe) & 32'h00FF_FF0F;
      32'h040: m_irq_status = m_irq_status & ~bytes(0, data, strobe);
      32'h044: m_irq_enable = bytes(m_irq_enable, data, strobe) & 32'h7FF;
      32'h048: m_irq_status = m_irq_status | (bytes(0, data, strobe) & 32'h7FF);
      32'h050: m_violation_capture = 0;
      32'h054: m_ram_capture = 0;
      32'h058: begin
        m_recall_idle = bytes(m_recall_idle, data, strobe) & 32'hFFFF;
        m_recall_idle_writes++;
      end
      default: ;
    endcase
    if (a >= 32'h740 && a < 32'h780) begin
      n = (a - 32'h740) / 4;
      m_share[n] = share_store(m_share[n], data, strobe);
      if (!own_enabled(n)) m_share_live[n] = m_share[n];
    end
    if (a >= 32'hB00 && a < 32'hB40) m_loan_count[(a-32'hB00)/4] = 0;
    if (a >= 32'hB40 && a < 32'hB80) m_take_count[(a-32'hB40)/4] = 0;
    if (a >= 32'hB80 && a < 32'hBC0) m_recall_count[(a-32'hB80)/4] = 0;
    m_port_en &= (64'd1 << NUM_PORTS) - 1;
    m_subport &= (32'd1 << NUM_OUTPUTS) - 1;
    if (a >= 32'h100 && a <= 32'h148) m_counter[(a-32'h100)/4] = 0;
    if (a >= 32'h200 && a < 32'h300) m_crc_counter[(a-32'h200)/4] = 0;
    if (a >= 32'h300 && a < 32'h400 && strobe[0]) begin
      n = (a - 32'h300) / 4;
      if (!m_port_en[n]) m_mc_area[n] = (data[6:0] > MC_AREA_MAX) ? 8'(MC_AREA_MAX) : 8'(data[6:0]);
    end
    // Limits of enabled ports are not written
    if (a >= 32'h400 && a < 32'h500 && !m_port_en[(a-32'h400)/4]) m_mc_limit[(a-32'h400)/4] =
        limit(m_mc_limit[(a-32'h400)/4], data[7:0], strobe[0]);
    if (a >= 32'h500 && a < 32'h580 && !m_port_en[Group*NUM_OUTPUTS+(a-32'h500)/4])
      m_uc_limit[(a-32'h500)/4] = limit(m_uc_limit[(a-32'h500)/4], data[7:0], strobe[0]);
    if (a >= 32'h580 && a < 32'h600) begin
      n = (a - 32'h580) / 8;
      if (a % 8 == 0) begin
        for (int unsigned b = 0; b < 4; b++) m_eg_limit[n][b] = limit(m_eg_limit[n][b], data[b*8+:8], strobe[b]);
      end else begin
        m_eg_limit[n][4] = limit(m_eg_limit[n][4], data[7:0], strobe[0]);
      end
    end
    if (a >= 32'h600 && a < 32'h700) begin
      n = (a - 32'h600) / 16;
      case (a % 16)
        0: if (strobe[0]) m_mode[n] = data[7:0];
        4: for (int unsigned b = 0; b < 4; b++) if (strobe[b]) m_min_bw[n][b] = data[b*8+:8];
        8: for (int unsigned b = 0; b < 4; b++) if (strobe[b]) m_min_bw[n][4+b] = data[b*8+:8];
        default: ;
      endcase
    end
    if (a >= 32'h1000 && a < 32'h2000) begin
      n = a - 32'h1000;
      for (int unsigned b = 0; b < 4; b++) m_weight[n+b] = limit(m_weight[n+b], data[b*8+:8], strobe[b]);
    end
    if (a >= 32'h180 && a < 32'h1C0) m_shaped_count[(a-32'h180)/4] = 0;
    if (a >= 32'h1C0 && a < 32'h200) m_marked_count[(a-32'h1C0)/4] = 0;
    if (a >= 32'h700 && a < 32'h740) m_mark[(a-32'h700)/4] = bytes(m_mark[(a-32'h700)/4], data, strobe);
    if (a >= 32'h900 && a < 32'hB00) begin
      n = (a - 32'h900) / 32;
      m_shape[n][(a%32)/4] = shape_store(m_shape[n][(a%32)/4], data, strobe);
    end
  endtask

  function automatic logic [31:0] model_read(logic [15:0] address);
    int unsigned a;
    int unsigned n;
    logic [31:0] value;
    a = address & 16'hFFFC;
    value = 0;
    if (!model_mapped(address)) return 0;
    case (a)
      32'h000: value = 32'h5244_4701;
      32'h004: value = {6'd0, Group, 8'(XP_DEPTH - 1), 8'(NUM_OUTPUTS), 8'(NUM_INPUTS)};
      32'h008: value = {28'd0, grant_busy, drain_busy, aligned, init_done};
      32'h00C: value = m_commit;
      32'h010: value = m_port_en[31:0];
      32'h014: value = m_port_en[63:32];
      32'h018: value = m_subport;
      32'h01C: value = m_refresh;
      32'h020: value = m_drain_time;
      32'h024: value = m_drain_timeout;
      32'h028: value = m_drain_req;
      32'h02C: value = {15'd0, drain_resync_pending, 8'(drain_queued), 6'd0, drain_aborted, drain_busy};
      32'h030: value = m_scrub;
      32'h034: value = m_err_inject;
      32'h040: value = m_irq_status;
      32'h044: value = m_irq_enable;
      32'h050: value = m_violation_capture;
      32'h054: value = m_ram_capture;
      32'h058: value = m_recall_idle;
      32'h068: value = 32'(drained);
      default: ;
    endcase
    // Bits of inputs beyond NUM_INPUTS read 0
    if (a == 32'h060 || a == 32'h064) begin
      for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
        if (a == 32'h060 && i < 32) value[i] = plane_left[i];
        if (a == 32'h064 && i >= 32) value[i-32] = plane_left[i];
      end
    end
    if (a >= 32'h740 && a < 32'h780) value = m_share[(a-32'h740)/4];
    if (a >= 32'h780 && a < 32'h7C0) value = m_share_live[(a-32'h780)/4];
    if (a >= 32'hB00 && a < 32'hB40) value = m_loan_count[(a-32'hB00)/4];
    if (a >= 32'hB40 && a < 32'hB80) value = m_take_count[(a-32'hB40)/4];
    if (a >= 32'hB80 && a < 32'hBC0) value = m_recall_count[(a-32'hB80)/4];
    if (a >= 32'h100 && a <= 32'h148) value = m_counter[(a-32'h100)/4];
    if (a >= 32'h200 && a < 32'h300) value = m_crc_counter[(a-32'h200)/4];
    if (a >= 32'h300 && a < 32'h400) value = m_mc_area[(a-32'h300)/4];
    if (a >= 32'h400 && a < 32'h500) value = m_mc_limit[(a-32'h400)/4];
    if (a >= 32'h500 && a < 32'h580) value = m_uc_limit[(a-32'h500)/4];
    if (a >= 32'h580 && a < 32'h600) begin
      n = (a - 32'h580) / 8;
      value = (a % 8 == 0) ? {m_eg_limit[n][3], m_eg_limit[n][2], m_eg_limit[n][1], m_eg_limit[n][0]}
                           : 32'(m_eg_limit[n][4]);
    end
    if (a >= 32'h600 && a < 32'h700) begin
      n = (a - 32'h600) / 16;
      case (a % 16)
        0: value = m_mode[n];
        4: value = {m_min_bw[n][3], m_min_bw[n][2], m_min_bw[n][1], m_min_bw[n][0]};
        8: value = {m_min_bw[n][7], m_min_bw[n][6], m_min_bw[n][5], m_min_bw[n][4]};
        default: ;
      endcase
    end
    if (a >= 32'h800 && a < 32'h900) begin
      n = (a - 32'h800) / 8;
      for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
        if ((a % 8 == 0) && i < 32) value[i] = fence[n][i];
        if ((a % 8 == 4) && i >= 32) value[i-32] = fence[n][i];
      end
    end
    if (a >= 32'h1000 && a < 32'h2000) begin
      n = a - 32'h1000;
      value = {m_weight[n+3], m_weight[n+2], m_weight[n+1], m_weight[n]};
    end
    if (a >= 32'h180 && a < 32'h1C0) value = m_shaped_count[(a-32'h180)/4];
    if (a >= 32'h1C0 && a < 32'h200) value = m_marked_count[(a-32'h1C0)/4];
    if (a >= 32'h700 && a < 32'h740) value = m_mark[(a-32'h700)/4];
    if (a >= 32'h900 && a < 32'hB00) value = m_shape[(a-32'h900)/32][(a%32)/4];
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------
  // APB bus-functional model, one access at a time with an idle clock between

  task automatic apb_access(logic [15:0] address, bit is_write, logic [31:0] data,
                            logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error, input bit start_now = 0);
    if (!start_now) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = is_write;
    paddr = address;
    pwdata = data;
    pstrb = is_write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    if (pready !== 1'b1) fail("pready low");
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = $urandom();
    pwdata = $urandom();
  endtask

  task automatic write_reg(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF,
                           input bit start_now = 0);
    logic [31:0] unused;
    logic error;
    bit expected_error;
    expected_error = model_write_error(address, data, strobe);
    apb_access(address, 1, data, strobe, unused, error, start_now);
    if (error !== expected_error) begin
      fail($sformatf("write %h of %h: pslverr %b, expected %b", address, data, error, expected_error));
    end
    model_write(address, data, strobe);
  endtask

  task automatic check_reg(logic [15:0] address);
    logic [31:0] value;
    logic error;
    logic [31:0] expected;
    apb_access(address, 0, 0, 0, value, error);
    expected = model_read(address);
    if (error !== !model_mapped(address)) fail($sformatf("read %h: pslverr %b", address, error));
    if (value !== expected) fail($sformatf("read %h: %h, expected %h", address, value, expected));
  endtask

  // ---------------------------------------------------------------------------------------
  // Events and their model

  task automatic clear_events();
    crc_error = 0;
    disabled_input = 0;
    disabled_output = 0;
    malformed = 0;
    mc_empty = 0;
    ecf_error = 0;
    violation = '0;
    fence_drop = 0;
    accepted = 0;
    departure = 0;
    context_parity = 0;
    shaped = 0;
    marked = 0;
    loan = 0;
    take = 0;
    recall_event = 0;
    egress_overflow = 0;
    ram_single = 0;
    ram_double = '0;
    xch_single = 0;
    xch_double = 0;
    slot_phase_error = 0;
    cells_lost = '0;
    drain_done = 0;
    drain_abort = 0;
    err_inject_done = 0;
  endtask

  function automatic logic [31:0] saturate(logic [31:0] count, int unsigned add);
    logic [32:0] sum;
    sum = 33'(count) + 33'(add);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  function automatic logic [Banks-1:0] random_bits(int unsigned width, int unsigned percent);
    logic [Banks-1:0] value;
    value = 0;
    for (int unsigned i = 0; i < width; i++) value[i] = ($urandom_range(0, 99) < percent);
    return value;
  endfunction

  // One clock of random events at the given density, applied to the model
  task automatic event_clock(int unsigned percent);
    int unsigned first;
    int unsigned ram_first;
    @(negedge clk);
    crc_error = NUM_INPUTS'(random_bits(NUM_INPUTS, percent));
    disabled_input = NUM_INPUTS'(random_bits(NUM_INPUTS, percent));
    disabled_output = NUM_INPUTS'(random_bits(NUM_INPUTS, percent));
    malformed = NUM_INPUTS'(random_bits(NUM_INPUTS, percent));
    mc_empty = NUM_INPUTS'(random_bits(NUM_INPUTS, percent));
    ecf_error = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, percent));
    fence_drop = NUM_INPUTS'(random_bits(NUM_INPUTS, percent));
    accepted = NUM_INPUTS'(random_bits(NUM_INPUTS, 50));
    departure = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, 50));
    egress_overflow = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, percent));
    ram_single = random_bits(Banks, percent);
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      violation[i] = $urandom();
      violation[i].valid = ($urandom_range(0, 99) < percent);
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      ram_double[b] = $urandom();
      ram_double[b].valid = ($urandom_range(0, 99) < percent / 4);
    end
    xch_single = ($urandom_range(0, 99) < percent) ? XCH_ERROR_W'($urandom_range(1, 7)) : '0;
    xch_double = ($urandom_range(0, 99) < percent) ? XCH_ERROR_W'($urandom_range(1, 3)) : '0;
    slot_phase_error = ($urandom_range(0, 99) < percent);
    cells_lost = '0;
    if ($urandom_range(0, 99) < percent) begin
      repeat ($urandom_range(1, 4)) cells_lost[$urandom_range(0, Banks - 1)] = (COUNT_W + 2)'($urandom_range(1, XP_DEPTH));
    end
    drain_done = ($urandom_range(0, 99) < percent);
    drain_abort = ($urandom_range(0, 99) < percent);
    context_parity = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, percent));
    shaped = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, percent));
    marked = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, percent));
    loan = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, 40));
    take = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, 40));
    recall_event = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, percent));

    m_counter[0] = saturate(m_counter[0], $countones(crc_error));
    m_counter[1] = saturate(m_counter[1], $countones(disabled_input));
    m_counter[2] = saturate(m_counter[2], $countones(disabled_output));
    m_counter[3] = saturate(m_counter[3], $countones(malformed));
    first = NUM_INPUTS;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      if (violation[i].valid) begin
        m_counter[4] = saturate(m_counter[4], 1);
        if (first == NUM_INPUTS) first = i;
      end
    end
    m_counter[5] = saturate(m_counter[5], $countones(fence_drop));
    m_counter[6] = saturate(m_counter[6], $countones(ecf_error));
    m_counter[7] = saturate(m_counter[7], $countones(egress_overflow));
    m_counter[8] = saturate(m_counter[8], $countones(ram_single));
    ram_first = Banks;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (ram_double[b].valid) begin
        m_counter[9] = saturate(m_counter[9], 1);
        if (ram_first == Banks) ram_first = b;
      end
    end
    m_counter[10] = saturate(m_counter[10], xch_single);
    m_counter[11] = saturate(m_counter[11], xch_double);
    m_counter[12] = saturate(m_counter[12], slot_phase_error);
    m_counter[13] = saturate(m_counter[13], $countones(mc_empty));
    m_counter[14] = saturate(m_counter[14], lost_sum(cells_lost));
    m_counter[15] = saturate(m_counter[15], drain_abort);
    m_counter[16] = saturate(m_counter[16], $countones(accepted));
    m_counter[17] = saturate(m_counter[17], $countones(departure));
    m_counter[18] = saturate(m_counter[18], $countones(context_parity));
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      m_crc_counter[i] = saturate(m_crc_counter[i], crc_error[i]);
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      m_shaped_count[o] = saturate(m_shaped_count[o], shaped[o]);
      m_marked_count[o] = saturate(m_marked_count[o], marked[o]);
      m_loan_count[o] = saturate(m_loan_count[o], loan[o]);
      m_take_count[o] = saturate(m_take_count[o], take[o]);
      m_recall_count[o] = saturate(m_recall_count[o], recall_event[o]);
    end

    if (crc_error != 0) m_irq_status[0] = 1;
    if (ecf_error != 0) m_irq_status[1] = 1;
    if (first != NUM_INPUTS) m_irq_status[2] = 1;
    if (egress_overflow != 0) m_irq_status[3] = 1;
    if (ram_first != Banks) m_irq_status[4] = 1;
    if (xch_double != 0) m_irq_status[5] = 1;
    if (slot_phase_error) m_irq_status[6] = 1;
    if (drain_done) m_irq_status[7] = 1;
    if (drain_abort) m_irq_status[8] = 1;
    if (context_parity != 0) m_irq_status[9] = 1;

    if (first != NUM_INPUTS && !m_violation_capture[31]) begin
      m_violation_capture = {1'b1, 9'd0, 6'(violation[first].row), 4'd0,
                             4'(violation[first].output_index), 5'd0, violation[first].area};
    end
    if (ram_first != Banks && !m_ram_capture[31]) begin
      m_ram_capture = {1'b1, ram_double[ram_first].pointer_ram, 8'd0, 6'(ram_double[ram_first].row),
                       4'd0, 4'(ram_double[ram_first].output_index), 8'(ram_double[ram_first].word)};
    end
  endtask

  function automatic int unsigned lost_sum(logic [Banks-1:0][COUNT_W+1:0] lost);
    int unsigned sum;
    sum = 0;
    for (int unsigned b = 0; b < Banks; b++) sum += lost[b];
    return sum;
  endfunction

  // Let the event pipeline drain
  task automatic settle();
    @(negedge clk);
    clear_events();
    repeat (6) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Output checks against the model's live values

  task automatic check_outputs(string where);
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      if (input_enable[i] !== (init_done && m_port_en[i])) fail($sformatf("%s: input_enable[%0d]", where, i));
      if (mc_area[i] !== COUNT_W'(m_mc_area[i])) fail($sformatf("%s: mc_area[%0d]", where, i));
      if (mc_limit[i] !== m_mc_limit[i]) fail($sformatf("%s: mc_limit[%0d]", where, i));
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      if (output_enable[o] !== (init_done && m_port_en[Group*NUM_OUTPUTS+o])) begin
        fail($sformatf("%s: output_enable[%0d]", where, o));
      end
      if (subport_mode[o] !== m_subport[o]) fail($sformatf("%s: subport_mode[%0d]", where, o));
      if (uc_limit[o] !== m_uc_limit[o]) fail($sformatf("%s: uc_limit[%0d]", where, o));
      for (int unsigned a = 0; a < 5; a++) begin
        if (eg_limit[o][a] !== m_eg_limit[o][a]) fail($sformatf("%s: eg_limit[%0d][%0d]", where, o, a));
      end
      if (class_mode[o] !== m_mode_live[o]) fail($sformatf("%s: class_mode[%0d]", where, o));
      for (int unsigned c = 0; c < 8; c++) begin
        if (class_min_bw[o][c] !== m_min_bw_live[o][c]) fail($sformatf("%s: class_min_bw[%0d][%0d]", where, o, c));
      end
      for (int unsigned b = 0; b < 5; b++) begin
        if (shape_cfg[o][b].enable !== m_shape_live[o][b][20] ||
            shape_cfg[o][b].rate !== m_shape_live[o][b][16:0] ||
            shape_cfg[o][b].depth !== m_shape_live[o][b][31:24]) begin
          fail($sformatf("%s: shape_cfg[%0d][%0d] %h, expected word %h", where, o, b,
                         shape_cfg[o][b], m_shape_live[o][b]));
        end
      end
      // MARK[o] is [7:0] class mask, [15:8] C, [23:16] K_u, [31:24] K_m.
      if (mark_cfg[o].class_mask !== m_mark_live[o][7:0] ||
          mark_cfg[o].contention !== m_mark_live[o][15:8] ||
          mark_cfg[o].uc_backlog !== m_mark_live[o][23:16] ||
          mark_cfg[o].mc_backlog !== m_mark_live[o][31:24]) begin
        fail($sformatf("%s: mark_cfg[%0d] %h, expected word %h", where, o, mark_cfg[o],
                       m_mark_live[o]));
      end
      if (share_cfg[o].enable !== m_share_live[o][0] ||
          32'(share_cfg[o].guarantee) !== 32'(m_share_live[o][13:8]) ||
          share_cfg[o].shift !== m_share_live[o][17:16]) begin
        fail($sformatf("%s: share_cfg[%0d] %h, expected word %h", where, o, share_cfg[o],
                       m_share_live[o]));
      end
      if (share_pending[o] !== (m_share[o] != m_share_live[o])) begin
        fail($sformatf("%s: share_pending[%0d] %b", where, o, share_pending[o]));
      end
      for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
        if (wrr_weight[o][i] !== m_weight_live[o*NUM_INPUTS+i]) begin
          fail($sformatf("%s: wrr_weight[%0d][%0d] %0d, expected %0d", where, o, i, wrr_weight[o][i],
                         m_weight_live[o*NUM_INPUTS+i]));
        end
      end
    end
    if (refresh_period !== m_refresh[15:0]) fail($sformatf("%s: refresh_period", where));
    if (drain_time !== m_drain_time[19:0]) fail($sformatf("%s: drain_time", where));
    if (recall_idle !== m_recall_idle[15:0]) fail($sformatf("%s: recall_idle", where));
    if (recall_idle_writes != m_recall_idle_writes) begin
      fail($sformatf("%s: %0d RECALL_IDLE write pulses, expected %0d", where, recall_idle_writes,
                     m_recall_idle_writes));
    end
    if (drain_timeout !== m_drain_timeout[23:0]) fail($sformatf("%s: drain_timeout", where));
    if (scrub_enable !== m_scrub[0]) fail($sformatf("%s: scrub_enable", where));
    if (err_inject.arm !== m_err_inject[0] || err_inject.pointer_ram !== m_err_inject[1] ||
        err_inject.double_error !== m_err_inject[2] || err_inject.bank !== m_err_inject[15:8] ||
        err_inject.bit_index !== m_err_inject[23:16]) fail($sformatf("%s: err_inject", where));
  endtask

  // Every word of the map, and a stretch above it
  task automatic check_all(string where);
    for (int unsigned a = 0; a < 32'h1800; a += 4) check_reg(16'(a));
    for (int unsigned n = 0; n < 64; n++) check_reg(16'($urandom_range(32'h1800, 32'hFFFF)));
    check_outputs(where);
    if (expected_requests.size() != 0) fail($sformatf("%s: %0d drain requests missing", where,
                                                      expected_requests.size()));
  endtask

  // ---------------------------------------------------------------------------------------
  // Sequences

  function automatic logic [15:0] random_mapped_rw();
    logic [15:0] a;
    forever begin
      case ($urandom_range(0, 11))
        0: a = 16'($urandom_range(4, 13) * 4);
        1: a = 16'h044;
        2: a = 16'(32'h300 + 4 * $urandom_range(0, NUM_INPUTS - 1));
        3: a = 16'(32'h400 + 4 * $urandom_range(0, NUM_INPUTS - 1));
        4: a = 16'(32'h500 + 4 * $urandom_range(0, NUM_OUTPUTS - 1));
        5: a = 16'(32'h580 + 4 * $urandom_range(0, 2 * NUM_OUTPUTS - 1));
        6: a = 16'(32'h600 + 16 * $urandom_range(0, NUM_OUTPUTS - 1) + 4 * $urandom_range(0, 2));
        7: a = shape_address($urandom_range(0, NUM_OUTPUTS - 1), $urandom_range(0, 4));
        8: a = mark_address($urandom_range(0, NUM_OUTPUTS - 1));
        9: a = share_address($urandom_range(0, NUM_OUTPUTS - 1));
        10: a = REG_RECALL_IDLE;
        default: a = 16'(32'h1000 + 4 * $urandom_range(0, NUM_OUTPUTS * NUM_INPUTS / 4 - 1));
      endcase
      if (a != 16'h00C && a != 16'h02C) return a;
    end
  endfunction

  function automatic logic [31:0] random_data();
    case ($urandom_range(0, 3))
      0: return 0;
      1: return 32'hFFFF_FFFF;
      default: return $urandom();
    endcase
  endfunction

  task automatic reset_dut(bit apb_first_clock);
    logic [31:0] value;
    logic error;
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    clear_events();
    model_reset();
    drain_apply = '0;
    stub_count = 0;
    expected_requests.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (apb_first_clock) begin
      // A read and then a write, each starting in the first clock after a reset
      apb_access(REG_ID, 0, 0, 0, value, error, 1);
      if (value !== 32'h5244_4701 || error !== 1'b0) fail($sformatf("first read after reset: %h", value));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Drain sequencer side

  // An applied setting, valid during phase 0
  task automatic apply_setting(drain_op_e op, int unsigned port, logic [7:0] value);
    @(negedge clk);
    while (!phase[0]) @(negedge clk);
    drain_apply = '{valid: 1'b1, op: op, port: PORT_W'(port), value: value};
    @(negedge clk);
    drain_apply = '0;
    model_apply(op, port, value);
  endtask

  // A setting the sequencer could apply: a mode change of an output of this group, a resize
  // of a row of this instance, an enable change (mostly a disable) or a resync
  task automatic random_apply();
    case ($urandom_range(0, 3))
      0: apply_setting(DRAIN_MODE, Group * NUM_OUTPUTS + $urandom_range(0, NUM_OUTPUTS - 1), 8'($urandom()));
      1: apply_setting(DRAIN_RESIZE, $urandom_range(0, NUM_INPUTS - 1), 8'($urandom_range(0, MC_AREA_MAX)));
      2: apply_setting(DRAIN_ENABLE, $urandom_range(0, NUM_PORTS - 1), 8'($urandom_range(0, 2) == 0));
      default: apply_setting(DRAIN_RESYNC, $urandom_range(0, NUM_PORTS - 1), 8'($urandom()));
    endcase
  endtask

  // The sequencer takes every queued request. The wait lets a request of the last write
  // reach the queue first.
  task automatic drain_take_all();
    repeat (2) @(negedge clk);
    stub_count = 0;
    m_queued = 0;
  endtask

  task automatic set_queue(int unsigned count);
    repeat (2) @(negedge clk);
    stub_count = count;
    m_queued = count;
  endtask

  function automatic logic [31:0] request_word(int unsigned op, int unsigned port,
                                                int unsigned value);
    return {8'd0, 8'(value), 2'd0, 6'(port), 5'd0, 3'(op)};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests

  // Every register: reset values, random writes, commit, events, drain requests and resets
  task automatic test_registers();
    logic [31:0] value;
    logic error;
    logic [15:0] address;

    // Reset values, with a read in the first clock after reset
    reset_dut(1);
    check_all("reset");

    // A write in the first clock after reset takes effect
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    apb_access(REG_UC_LIMIT, 1, 32'h0000_0021, 4'hF, value, error, 1);
    model_write(REG_UC_LIMIT, 32'h21, 4'hF);
    check_reg(REG_UC_LIMIT);
    check_outputs("first write");

    // Status inputs and fences
    init_done = 1'b1;
    aligned = 1'b1;
    grant_busy = 1'b1;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) fence[o] = {2{$urandom()}};
    for (int unsigned a = 32'h800; a < 32'h800 + 8 * NUM_OUTPUTS; a += 4) check_reg(16'(a));
    check_reg(REG_STATUS);
    grant_busy = 1'b0;
    init_done = 1'b0;
    check_reg(REG_STATUS);

    // Random writes and read-back, with port enables gated by the init sweep
    for (int unsigned n = 0; n < 3000; n++) begin
      address = random_mapped_rw();
      write_reg(address, random_data(), 4'($urandom_range(0, 15)));
      if (n % 7 == 0) check_reg(address);
      if (n % 8 == 3) random_apply();
      if (n % 40 == 0) drain_take_all();
      if (n % 500 == 0) check_outputs("random writes");
      if (n == 1500) init_done = 1'b1;
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      write_reg(16'(32'h580 + 8 * o), 32'h0000_0000, 4'hF);
      write_reg(16'(32'h584 + 8 * o), 32'h0000_0000, 4'h1);
      write_reg(16'(32'h500 + 4 * o), 32'h0000_0000, 4'hF);
    end
    write_reg(16'h300, 32'h7F, 4'h1);
    write_reg(16'h01C, 32'h0, 4'h3);
    init_done = 1'b1;
    #0.1;
    check_all("read-back");

    // Unmapped holes, reads and writes
    begin
      automatic logic [15:0] holes [14] = '{16'h038, 16'h03C, 16'h04C, 16'h05C, 16'h0FC, 16'h14C,
                                 16'h17C, 16'h60C, 16'h7FC, 16'h8FC, 16'h914, 16'h91C, 16'h2000,
                                 16'hFFFC};
      foreach (holes[k]) begin
        write_reg(holes[k], 32'hFFFF_FFFF);
        check_reg(holes[k]);
      end
    end
    check_all("holes");

    // Shadow commit at the slot boundary
    for (int unsigned n = 0; n < 200; n++) begin
      write_reg(16'(32'h600 + 16 * $urandom_range(0, NUM_OUTPUTS - 1) + 4 * $urandom_range(0, 2)),
                $urandom(), 4'($urandom_range(1, 15)));
      write_reg(shape_address($urandom_range(0, NUM_OUTPUTS - 1), $urandom_range(0, 4)),
                random_data(), 4'($urandom_range(1, 15)));
      write_reg(16'(32'h1000 + 4 * $urandom_range(0, NUM_OUTPUTS * NUM_INPUTS / 4 - 1)),
                random_data(), 4'($urandom_range(1, 15)));
      write_reg(mark_address($urandom_range(0, NUM_OUTPUTS - 1)), random_data(),
                4'($urandom_range(1, 15)));
    end
    check_outputs("before commit");
    aligned = 1'b0;
    write_reg(REG_COMMIT, 1);
    check_reg(REG_COMMIT);
    repeat (20) @(negedge clk);
    check_outputs("commit while unaligned");
    check_reg(REG_COMMIT);
    aligned = 1'b1;
    // Commit moves the shadows at the edge that ends phase 7
    while (!phase[SLOT_CYCLES-1]) begin
      @(negedge clk);
      check_outputs("commit before the boundary");
    end
    @(negedge clk);
    if (!phase[0]) fail("phase tracking");
    m_commit = 0;
    foreach (m_mode[o]) begin
      m_mode_live[o] = m_mode[o];
      for (int unsigned c = 0; c < 8; c++) m_min_bw_live[o][c] = m_min_bw[o][c];
    end
    foreach (m_weight[n]) m_weight_live[n] = m_weight[n];
    foreach (m_shape[o, b]) m_shape_live[o][b] = m_shape[o][b];
    foreach (m_mark[o]) m_mark_live[o] = m_mark[o];
    check_outputs("after commit");
    check_reg(REG_COMMIT);
    check_all("commit");

    // Counters, interrupts and captures under random events
    write_reg(REG_IRQ_ENABLE, 32'h3FF);
    for (int unsigned round = 0; round < 20; round++) begin
      int unsigned clocks;
      clocks = $urandom_range(1, 40);
      for (int unsigned c = 0; c < clocks; c++) event_clock((round % 4 == 0) ? 30 : 3);
      settle();
      for (int unsigned a = 32'h100; a <= 32'h148; a += 4) check_reg(16'(a));
      for (int unsigned i = 0; i < NUM_INPUTS; i++) check_reg(16'(32'h200 + 4 * i));
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) check_reg(shaped_address(o));
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) check_reg(marked_address(o));
      check_reg(REG_IRQ_STATUS);
      check_reg(REG_VIOLATION_CAPTURE);
      check_reg(REG_RAM_ERROR_CAPTURE);
      if (irq !== (|(m_irq_status & m_irq_enable))) fail("irq_o");
      // Clear some
      write_reg(REG_IRQ_STATUS, $urandom(), 4'($urandom_range(0, 15)));
      write_reg(16'(32'h100 + 4 * $urandom_range(0, 17)), $urandom(), 4'($urandom_range(0, 15)));
      write_reg(16'(32'h200 + 4 * $urandom_range(0, NUM_INPUTS - 1)), 0, 4'h0);
      write_reg(shaped_address($urandom_range(0, NUM_OUTPUTS - 1)), $urandom(),
                4'($urandom_range(0, 15)));
      write_reg(marked_address($urandom_range(0, NUM_OUTPUTS - 1)), $urandom(),
                4'($urandom_range(0, 15)));
      if (round % 3 == 0) write_reg(REG_VIOLATION_CAPTURE, 0);
      if (round % 5 == 0) write_reg(REG_RAM_ERROR_CAPTURE, 0);
      write_reg(REG_IRQ_ENABLE, $urandom());
      repeat (2) @(negedge clk);
      if (irq !== (|(m_irq_status & m_irq_enable))) fail("irq_o after enable change");
      check_reg(REG_IRQ_STATUS);
    end

    // Test register sets status bits
    write_reg(REG_IRQ_STATUS, 32'h3FF);
    write_reg(REG_IRQ_TEST, 32'h0000_0125);
    check_reg(REG_IRQ_STATUS);
    check_reg(REG_IRQ_TEST);
    write_reg(REG_IRQ_STATUS, 32'h0000_0101, 4'h1);
    check_reg(REG_IRQ_STATUS);

    // Error injection clears when done
    write_reg(REG_ERR_INJECT, 32'h0012_3407);
    check_outputs("err_inject armed");
    @(negedge clk);
    err_inject_done = 1'b1;
    @(negedge clk);
    err_inject_done = 1'b0;
    m_err_inject = 0;
    check_reg(REG_ERR_INJECT);
    check_outputs("err_inject done");

    // Counter saturation, preloaded just under the top
    force dut.u_events.u_counters.g_counter[8].u_counter.count_o = 32'hFFFF_FFF8;
    force dut.u_events.u_counters.g_counter[16].u_counter.count_o = 32'hFFFF_FFF0;
    force dut.u_events.u_counters.g_crc_input[0].u_counter.count_o = 32'hFFFF_FFFE;
    force dut.u_events.u_counters.g_counter[17].u_counter.count_o = 32'h0001_FFFC;
    #0.1;
    release dut.u_events.u_counters.g_counter[8].u_counter.count_o;
    release dut.u_events.u_counters.g_counter[16].u_counter.count_o;
    release dut.u_events.u_counters.g_crc_input[0].u_counter.count_o;
    release dut.u_events.u_counters.g_counter[17].u_counter.count_o;
    m_counter[8] = 32'hFFFF_FFF8;
    m_counter[16] = 32'hFFFF_FFF0;
    m_crc_counter[0] = 32'hFFFF_FFFE;
    m_counter[17] = 32'h0001_FFFC;
    for (int unsigned c = 0; c < 10; c++) begin
      event_clock(60);
      if (!crc_error[0]) begin
        crc_error[0] = 1'b1;
        m_counter[0] = saturate(m_counter[0], 1);
        m_crc_counter[0] = saturate(m_crc_counter[0], 1);
        m_irq_status[0] = 1;
      end
    end
    settle();
    if (m_counter[8] != 32'hFFFF_FFFF || m_counter[16] != 32'hFFFF_FFFF) fail("saturation not reached");
    if (m_counter[17] < 32'h0002_0000 || m_counter[17] == 32'hFFFF_FFFF) fail("no carry into the high half");
    for (int unsigned a = 32'h100; a <= 32'h148; a += 4) check_reg(16'(a));
    check_reg(16'h200);
    write_reg(16'h120, 0, 4'h0);
    write_reg(16'h140, 0);
    write_reg(16'h200, 0);
    check_reg(16'h120);
    check_reg(16'h140);
    check_reg(16'h200);

    // DRAIN_REQ: refused operations, ports and sizes
    drain_take_all();
    write_reg(REG_DRAIN_REQ, request_word(2, 1, 3));
    check_reg(REG_DRAIN_REQ);
    for (int unsigned op = 0; op < 8; op++) begin
      if (op >= 1 && op <= 4) continue;
      write_reg(REG_DRAIN_REQ, request_word(op, 2, 1));
      check_reg(REG_DRAIN_REQ);
    end
    for (int unsigned port = NUM_PORTS; port < 64; port++) begin
      write_reg(REG_DRAIN_REQ, request_word($urandom_range(1, 4), port, 0));
    end
    write_reg(REG_DRAIN_REQ, request_word(2, 5, MC_AREA_MAX + 1));
    write_reg(REG_DRAIN_REQ, request_word(2, 5, 255));
    check_reg(REG_DRAIN_REQ);
    write_reg(REG_DRAIN_REQ, request_word(2, 5, MC_AREA_MAX));
    write_reg(REG_DRAIN_REQ, request_word(2, NUM_PORTS - 1, 0));
    // Only a resize has its value checked.
    write_reg(REG_DRAIN_REQ, request_word(1, 0, 255));
    write_reg(REG_DRAIN_REQ, request_word(3, 7, 255));
    write_reg(REG_DRAIN_REQ, request_word(4, 9, 200));
    check_reg(REG_DRAIN_REQ);
    // Reserved bits read as zero, and byte strobes merge with the last request.
    write_reg(REG_DRAIN_REQ, 32'hFF07_C0F9);
    check_reg(REG_DRAIN_REQ);
    write_reg(REG_DRAIN_REQ, 32'h0000_0502, 4'b0010);
    check_reg(REG_DRAIN_REQ);
    write_reg(REG_DRAIN_REQ, 32'h0000_0000, 4'b0001);
    check_reg(REG_DRAIN_REQ);
    write_reg(REG_DRAIN_REQ, 32'h00FF_0000, 4'b0100);
    check_reg(REG_DRAIN_REQ);
    write_reg(REG_DRAIN_REQ, 32'hFFFF_FFFF, 4'b0000);
    check_reg(REG_DRAIN_REQ);
    check_reg(REG_DRAIN_STATUS);

    // DRAIN_REQ: a full queue refuses, also right after the write that filled it
    set_queue(DRAIN_QUEUE_DEPTH - 2);
    write_reg(REG_DRAIN_REQ, request_word(3, 4, 1));
    write_reg(REG_DRAIN_REQ, request_word(3, 6, 0));
    write_reg(REG_DRAIN_REQ, request_word(3, 8, 0));
    check_reg(REG_DRAIN_REQ);
    check_reg(REG_DRAIN_STATUS);
    if (m_queued != DRAIN_QUEUE_DEPTH || stub_count != DRAIN_QUEUE_DEPTH) fail("queue not full");
    for (int unsigned n = 0; n < 20; n++) begin
      write_reg(REG_DRAIN_REQ, request_word($urandom_range(1, 4), $urandom_range(0, NUM_PORTS - 1), 0));
    end
    check_reg(REG_DRAIN_REQ);
    drain_take_all();
    write_reg(REG_DRAIN_REQ, request_word(4, 3, 0));
    check_reg(REG_DRAIN_REQ);
    // Back-to-back requests fill an empty queue, and the ones after are refused.
    drain_take_all();
    for (int unsigned n = 0; n < DRAIN_QUEUE_DEPTH + 3; n++) begin
      write_reg(REG_DRAIN_REQ, request_word(1, $urandom_range(0, NUM_PORTS - 1), n));
    end
    check_reg(REG_DRAIN_REQ);
    // Random request words against a queue of random fill
    for (int unsigned n = 0; n < 300; n++) begin
      if (n % 10 == 0) set_queue($urandom_range(0, DRAIN_QUEUE_DEPTH));
      write_reg(REG_DRAIN_REQ, random_data() & 32'h0FFF_FF0F, 4'($urandom_range(0, 15)));
      if (n % 3 == 0) check_reg(REG_DRAIN_REQ);
    end
    drain_take_all();
    check_all("drain requests");

    // DRAIN_STATUS and STATUS follow the sequencer
    for (int unsigned n = 0; n < 40; n++) begin
      @(negedge clk);
      drain_busy = $urandom();
      drain_aborted = $urandom();
      drain_resync_pending = $urandom();
      stub_count = $urandom_range(0, DRAIN_QUEUE_DEPTH);
      m_queued = stub_count;
      check_reg(REG_DRAIN_STATUS);
      check_reg(REG_STATUS);
    end
    drain_busy = 1'b0;
    drain_aborted = 1'b0;
    drain_resync_pending = 1'b0;
    drain_take_all();

    // Drain interrupts and counters
    write_reg(REG_IRQ_STATUS, 32'h3FF);
    write_reg(REG_IRQ_ENABLE, 32'h180);
    write_reg(16'h138, 0);
    write_reg(16'h13C, 0);
    check_reg(REG_IRQ_STATUS);
    @(negedge clk);
    drain_done = 1'b1;
    @(negedge clk);
    drain_done = 1'b0;
    m_irq_status[7] = 1;
    settle();
    check_reg(REG_IRQ_STATUS);
    check_reg(16'h13C);
    if (irq !== 1'b1) fail("irq_o after DRAIN_DONE");
    write_reg(REG_IRQ_STATUS, 32'h080);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq_o after clearing DRAIN_DONE");
    for (int unsigned n = 0; n < 3; n++) begin
      @(negedge clk);
      drain_abort = 1'b1;
      @(negedge clk);
      drain_abort = 1'b0;
    end
    m_irq_status[8] = 1;
    m_counter[15] = saturate(m_counter[15], 3);
    settle();
    check_reg(REG_IRQ_STATUS);
    check_reg(16'h13C);
    if (irq !== 1'b1) fail("irq_o after DRAIN_ABORT");

    // Cells lost: the worst reinit, one row and one column of full crosspoints
    @(negedge clk);
    for (int unsigned o = 1; o < NUM_OUTPUTS; o++) cells_lost[o] = (COUNT_W + 2)'(XP_DEPTH);
    for (int unsigned g = 0; g < NUM_BANK_GROUPS; g++) begin
      cells_lost[g*NUM_OUTPUTS] = (COUNT_W + 2)'(BANK_ROWS * XP_DEPTH);
    end
    m_counter[14] = saturate(m_counter[14], lost_sum(cells_lost));
    @(negedge clk);
    cells_lost = '0;
    cells_lost[Banks-1] = 1;
    m_counter[14] = saturate(m_counter[14], 1);
    settle();
    check_reg(16'h138);
    // Random banks, within what one reinit can lose
    for (int unsigned n = 0; n < 30; n++) begin
      int unsigned lost;
      @(negedge clk);
      cells_lost = '0;
      lost = 0;
      for (int unsigned b = 0; b < Banks; b++) begin
        int unsigned cells;
        cells = ($urandom_range(0, 9) == 0) ? $urandom_range(0, BANK_ROWS * XP_DEPTH) : 0;
        if (lost + cells <= (NUM_INPUTS + NUM_OUTPUTS) * XP_DEPTH) begin
          cells_lost[b] = (COUNT_W + 2)'(cells);
          lost += cells;
        end
      end
      m_counter[14] = saturate(m_counter[14], lost_sum(cells_lost));
    end
    settle();
    check_reg(16'h138);
    write_reg(REG_IRQ_ENABLE, 0);

    // Applied settings and direct writes. First every port is disabled through the sequencer.
    for (int unsigned p = 0; p < NUM_PORTS; p++) apply_setting(DRAIN_ENABLE, p, 8'h00);
    check_all("all disabled");
    // Direct writes to disabled ports take effect.
    write_reg(REG_SUBPORT_MODE, 32'hFFFF_FFFF);
    for (int unsigned i = 0; i < NUM_INPUTS; i++) write_reg(16'(32'h300 + 4 * i), 32'(i % (MC_AREA_MAX + 1)));
    check_outputs("disabled ports written");
    // PORT_EN only sets bits.
    write_reg(REG_PORT_EN_LO, 32'h5A5A_5A5A, 4'b0101);
    write_reg(REG_PORT_EN_HI, 32'hA5A5_A5A5, 4'b1010);
    check_reg(REG_PORT_EN_LO);
    check_reg(REG_PORT_EN_HI);
    write_reg(REG_PORT_EN_LO, 32'h0000_0000);
    write_reg(REG_PORT_EN_HI, 32'h0000_0000);
    check_reg(REG_PORT_EN_LO);
    check_reg(REG_PORT_EN_HI);
    check_outputs("port enables set");
    // Direct writes to enabled ports are dropped, those to disabled ones still act.
    write_reg(REG_SUBPORT_MODE, 32'h0000_0000);
    check_reg(REG_SUBPORT_MODE);
    for (int unsigned i = 0; i < NUM_INPUTS; i++) write_reg(16'(32'h300 + 4 * i), 32'h7F);
    check_outputs("enabled ports written");
    // Applied settings change enabled ports.
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      apply_setting(DRAIN_MODE, Group * NUM_OUTPUTS + o, 8'($urandom()));
      check_outputs("mode applied");
    end
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      apply_setting(DRAIN_RESIZE, i, 8'($urandom_range(0, MC_AREA_MAX)));
    end
    check_outputs("resize applied");
    apply_setting(DRAIN_RESYNC, Group * NUM_OUTPUTS, 8'hFF);
    apply_setting(DRAIN_NONE, 1, 8'hFF);
    check_outputs("resync applied");
    // Enable and disable through the sequencer, then direct writes again
    for (int unsigned n = 0; n < 2 * NUM_PORTS; n++) begin
      apply_setting(DRAIN_ENABLE, $urandom_range(0, NUM_PORTS - 1), 8'($urandom()));
      if (n % 8 == 0) check_outputs("enable applied");
    end
    check_reg(REG_PORT_EN_LO);
    check_reg(REG_PORT_EN_HI);
    write_reg(REG_SUBPORT_MODE, $urandom());
    for (int unsigned i = 0; i < NUM_INPUTS; i++) write_reg(16'(32'h300 + 4 * i), $urandom_range(0, 127));
    check_all("settings");

    // A DRAIN_REQ write in the first clock after a reset is queued.
    for (int unsigned c = 0; c < 5; c++) event_clock(30);
    reset_dut(0);
    write_reg(REG_DRAIN_REQ, request_word(2, NUM_INPUTS - 1, MC_AREA_MAX), 4'hF, 1);
    check_reg(REG_DRAIN_REQ);
    check_reg(REG_DRAIN_STATUS);
    init_done = 1'b1;
    check_all("drain request after reset");
    // A refused one there is answered with an error.
    reset_dut(0);
    write_reg(REG_DRAIN_REQ, request_word(0, 1, 1), 4'hF, 1);
    check_reg(REG_DRAIN_REQ);
    // A direct write there obeys the rules of the reset state, where every port is disabled.
    reset_dut(0);
    write_reg(16'h300, 32'h05, 4'hF, 1);
    write_reg(REG_SUBPORT_MODE, 32'h5, 4'hF);
    check_all("direct writes after reset");

    // Reset in mid-traffic, then an access in the first clock
    for (int unsigned c = 0; c < 5; c++) event_clock(30);
    reset_dut(1);
    init_done = 1'b0;
    check_all("second reset");
  endtask

  // ---------------------------------------------------------------------------------------
  // Shaping settings and counters

  // A read against a value taken from the register table, which the model must give too
  task automatic expect_reg(logic [15:0] address, logic [31:0] expected, bit expected_error = 0);
    logic [31:0] value;
    logic error;
    apb_access(address, 0, 0, 0, value, error);
    if (error !== expected_error) begin
      fail($sformatf("read %h: pslverr %b, expected %b", address, error, expected_error));
    end
    if (value !== expected) fail($sformatf("read %h: %h, expected %h", address, value, expected));
    if (model_read(address) !== expected) begin
      fail($sformatf("model of %h: %h, expected %h", address, model_read(address), expected));
    end
  endtask

  task automatic shape_write_expect(logic [15:0] address, logic [31:0] data, logic [3:0] strobe,
                                    logic [31:0] stored);
    write_reg(address, data, strobe);
    expect_reg(address, stored);
  endtask

  task automatic model_commit();
    m_commit = 0;
    foreach (m_mode[o]) begin
      m_mode_live[o] = m_mode[o];
      for (int unsigned c = 0; c < 8; c++) m_min_bw_live[o][c] = m_min_bw[o][c];
    end
    foreach (m_weight[n]) m_weight_live[n] = m_weight[n];
    foreach (m_shape[o, b]) m_shape_live[o][b] = m_shape[o][b];
    foreach (m_mark[o]) m_mark_live[o] = m_mark[o];
  endtask

  // With a commit pending, the live copies hold through phase 7 and follow the shadows from
  // phase 0 on.
  task automatic commit_at_boundary(string where);
    @(negedge clk);
    while (!phase[SLOT_CYCLES-1]) begin
      check_outputs({where, ", before the boundary"});
      @(negedge clk);
    end
    check_outputs({where, ", phase 7"});
    @(negedge clk);
    if (!phase[0]) fail("phase tracking");
    model_commit();
    check_outputs({where, ", phase 0"});
  endtask

  // Words with every field in range, at its ends and beyond
  function automatic logic [31:0] random_shape_data();
    logic [31:0] word;
    word = $urandom();
    case ($urandom_range(0, 5))
      0: word[16:0] = 17'h1_0000;
      1: word[16:0] = 17'h1_0001;
      2: word[16:0] = 17'h0;
      3: word[31:24] = 8'h0;
      default: ;
    endcase
    return word;
  endfunction

  task automatic pulse_shaped(logic [NUM_OUTPUTS-1:0] outputs);
    @(negedge clk);
    shaped = outputs;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      m_shaped_count[o] = saturate(m_shaped_count[o], outputs[o]);
    end
    @(negedge clk);
    shaped = '0;
  endtask

  task automatic test_shape();
    logic [15:0] address;
    logic [31:0] value;
    logic error;
    logic [31:0] strobe_table [16] = '{
      32'h5A10_1234, 32'h5A10_1265, 32'h5A10_8734, 32'h5A10_8765,
      32'h5A01_0000, 32'h5A01_0000, 32'h5A01_0000, 32'h5A01_0000,
      32'hA510_1234, 32'hA510_1265, 32'hA510_8734, 32'hA510_8765,
      32'hA501_0000, 32'hA501_0000, 32'hA501_0000, 32'hA501_0000
    };

    reset_dut(0);

    // Reset values: disabled, rate 65,536, depth 1
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      expect_reg(shaped_address(o), 0);
      for (int unsigned b = 0; b < NUM_BUCKETS; b++) begin
        expect_reg(shape_address(o, b), 32'h0101_0000);
        if (shape_cfg[o][b].enable !== 1'b0 || shape_cfg[o][b].rate !== 17'h1_0000 ||
            shape_cfg[o][b].depth !== 8'd1) begin
          fail($sformatf("shape_cfg[%0d][%0d] after reset: %h", o, b, shape_cfg[o][b]));
        end
      end
    end

    // Rate clamp
    address = shape_address($urandom_range(0, NUM_OUTPUTS - 1), $urandom_range(0, 4));
    shape_write_expect(address, 32'h0001_0001, 4'hF, 32'h0001_0000);
    shape_write_expect(address, 32'h0001_FFFF, 4'hF, 32'h0001_0000);
    shape_write_expect(address, 32'h0001_0000, 4'hF, 32'h0001_0000);
    shape_write_expect(address, 32'h0000_FFFF, 4'hF, 32'h0000_FFFF);
    shape_write_expect(address, 32'h4010_C000, 4'hF, 32'h4010_C000);

    // The strobes merge before the clamp.
    shape_write_expect(address, 32'h0001_0000, 4'hF, 32'h0001_0000);
    shape_write_expect(address, 32'h0000_1234, 4'b0011, 32'h0001_0000);
    shape_write_expect(address, 32'h0000_0000, 4'b0011, 32'h0001_0000);
    shape_write_expect(address, 32'h0000_8000, 4'hF, 32'h0000_8000);
    shape_write_expect(address, 32'h0001_0000, 4'b0100, 32'h0001_0000);
    shape_write_expect(address, 32'h0000_0000, 4'b0100, 32'h0000_0000);

    // Rate and depth 0 are stored as 0.
    shape_write_expect(address, 32'h0010_0000, 4'hF, 32'h0010_0000);
    shape_write_expect(address, 32'h0000_0000, 4'hF, 32'h0000_0000);
    shape_write_expect(address, 32'h00FF_FFFF, 4'b1000, 32'h0000_0000);

    // Reserved bits
    shape_write_expect(address, 32'hFFFF_FFFF, 4'hF, 32'hFF11_0000);
    shape_write_expect(address, 32'h00EE_0000, 4'b0100, 32'hFF00_0000);
    shape_write_expect(address, 32'h00EE_FFFF, 4'hF, 32'h0000_FFFF);

    // Every strobe pattern over one stored word
    for (int unsigned strobe = 0; strobe < 16; strobe++) begin
      shape_write_expect(address, 32'h5A10_1234, 4'hF, 32'h5A10_1234);
      shape_write_expect(address, 32'hA501_8765, 4'(strobe), strobe_table[strobe]);
    end

    // A word of its own in every bucket
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned b = 0; b < NUM_BUCKETS; b++) begin
        write_reg(shape_address(o, b), {8'(o * 8 + b + 1), 3'b111, 1'(b % 2), 3'b111,
                                        17'(o * 1000 + b * 7)});
      end
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned b = 0; b < NUM_BUCKETS; b++) begin
        expect_reg(shape_address(o, b), {8'(o * 8 + b + 1), 3'b000, 1'(b % 2), 3'b000,
                                          17'(o * 1000 + b * 7)});
      end
    end

    // Random words and strobes, and every word of the map; the live copies keep their reset
    // values without a commit.
    for (int unsigned n = 0; n < 800; n++) begin
      address = shape_address($urandom_range(0, NUM_OUTPUTS - 1), $urandom_range(0, 4));
      write_reg(address, random_shape_data(), 4'($urandom_range(0, 15)));
      if (n % 3 == 0) check_reg(address);
    end
    check_all("shape words");

    // Unmapped words read zero with an error, and writes to them change nothing.
    for (int unsigned o = 0; o < (32'h1000 - 32'h900) / 32; o++) begin
      for (int unsigned b = 0; b < 8; b++) begin
        if (o < NUM_OUTPUTS && b < NUM_BUCKETS) continue;
        // The sharing counters lie above the SHAPE blocks
        if (model_mapped(shape_address(o, b))) continue;
        write_reg(shape_address(o, b), 32'hFFFF_FFFF);
        expect_reg(shape_address(o, b), 0, 1);
      end
    end
    // CNT_MARKED starts at 0x1C0, so the counter table has room for 16 outputs.
    for (int unsigned o = NUM_OUTPUTS; o < 16; o++) begin
      write_reg(shaped_address(o), 32'hFFFF_FFFF);
      expect_reg(shaped_address(o), 0, 1);
    end
    check_all("shape holes");

    // Accesses in the first clock after a reset
    reset_dut(0);
    write_reg(shape_address(NUM_OUTPUTS - 1, 4), 32'h0310_8000, 4'hF, 1);
    expect_reg(shape_address(NUM_OUTPUTS - 1, 4), 32'h0310_8000);
    reset_dut(0);
    apb_access(shape_address(NUM_OUTPUTS - 1, 4), 0, 0, 0, value, error, 1);
    if (value !== 32'h0101_0000 || error !== 1'b0) begin
      fail($sformatf("SHAPE read in the first clock: %h, pslverr %b", value, error));
    end
    reset_dut(0);
    apb_access(shaped_address(0), 0, 0, 0, value, error, 1);
    if (value !== 32'h0 || error !== 1'b0) begin
      fail($sformatf("CNT_SHAPED read in the first clock: %h, pslverr %b", value, error));
    end
    check_all("shape after reset");
  endtask

  task automatic test_shape_commit();
    reset_dut(0);
    init_done = 1'b1;
    aligned = 1'b1;

    // Without a commit the live copies keep their values for slots on end.
    foreach (m_shape[o, b]) begin
      write_reg(shape_address(o, b), random_shape_data(), 4'($urandom_range(1, 15)));
    end
    repeat (3 * SLOT_CYCLES) begin
      @(negedge clk);
      check_outputs("no commit");
    end
    check_all("no commit");

    // A commit while unaligned waits for the alignment and then for the boundary.
    aligned = 1'b0;
    write_reg(REG_COMMIT, 1);
    repeat (20) begin
      @(negedge clk);
      check_outputs("commit while unaligned");
    end
    check_reg(REG_COMMIT);
    aligned = 1'b1;
    commit_at_boundary("first commit");
    check_reg(REG_COMMIT);
    check_all("first commit");

    // Commits written in every phase of the slot, with the class settings and weights
    for (int unsigned round = 0; round < 2 * SLOT_CYCLES; round++) begin
      repeat ($urandom_range(1, 4)) begin
        write_reg(shape_address($urandom_range(0, NUM_OUTPUTS - 1), $urandom_range(0, 4)),
                  random_shape_data(), 4'($urandom_range(1, 15)));
      end
      write_reg(16'(32'h600 + 16 * $urandom_range(0, NUM_OUTPUTS - 1) + 4 * $urandom_range(0, 2)),
                $urandom(), 4'($urandom_range(1, 15)));
      write_reg(16'(32'h1000 + 4 * $urandom_range(0, NUM_OUTPUTS * NUM_INPUTS / 4 - 1)),
                random_data(), 4'($urandom_range(1, 15)));
      repeat (round % SLOT_CYCLES) @(negedge clk);
      write_reg(REG_COMMIT, 1);
      commit_at_boundary($sformatf("commit round %0d", round));
      check_reg(REG_COMMIT);
    end

    // Shadow writes after a commit wait for the next one.
    foreach (m_shape[o, b]) write_reg(shape_address(o, b), random_shape_data());
    repeat (2 * SLOT_CYCLES) begin
      @(negedge clk);
      check_outputs("written after the commit");
    end
    write_reg(REG_COMMIT, 1);
    commit_at_boundary("last commit");
    check_all("last commit");

    // A reset returns shadows and live copies to the reset value.
    reset_dut(0);
    aligned = 1'b1;
    check_all("reset after commits");
  endtask

  task automatic test_shaped_count();
    reset_dut(0);

    // A pulse in the first clock after the reset counts.
    shaped = '1;
    foreach (m_shaped_count[o]) m_shaped_count[o] = 1;
    @(negedge clk);
    shaped = '0;
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) expect_reg(shaped_address(o), 1);

    // Single pulses, a different number on each output
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      repeat (o + 1) pulse_shaped(NUM_OUTPUTS'(1) << o);
    end
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) expect_reg(shaped_address(o), o + 2);

    // An input held high counts once per clock.
    @(negedge clk);
    shaped = '1;
    repeat (10) @(negedge clk);
    shaped = '0;
    foreach (m_shaped_count[o]) m_shaped_count[o] = saturate(m_shaped_count[o], 10);
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) expect_reg(shaped_address(o), o + 12);

    // Random pulses, also back to back
    for (int unsigned n = 0; n < 600; n++) begin
      @(negedge clk);
      shaped = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, (n < 300) ? 50 : 10));
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        m_shaped_count[o] = saturate(m_shaped_count[o], shaped[o]);
      end
    end
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) check_reg(shaped_address(o));

    // A write of any value, with any strobes, clears its own counter alone.
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      write_reg(shaped_address(o), random_data(), 4'($urandom_range(0, 15)));
      expect_reg(shaped_address(o), 0);
      for (int unsigned k = 0; k < NUM_OUTPUTS; k++) check_reg(shaped_address(k));
      pulse_shaped('1);
      settle();
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) check_reg(shaped_address(o));

    // Saturation and the carry into the high half, from counts preloaded near them
    force dut.u_shape.g_counter[0].u_counter.count_o = 32'hFFFF_FFFD;
    force dut.u_shape.g_counter[NUM_OUTPUTS-1].u_counter.count_o = 32'h0000_FFFE;
    #0.1;
    release dut.u_shape.g_counter[0].u_counter.count_o;
    release dut.u_shape.g_counter[NUM_OUTPUTS-1].u_counter.count_o;
    m_shaped_count[0] = 32'hFFFF_FFFD;
    m_shaped_count[NUM_OUTPUTS-1] = 32'h0000_FFFE;
    repeat (6) pulse_shaped('1);
    settle();
    expect_reg(shaped_address(0), 32'hFFFF_FFFF);
    expect_reg(shaped_address(NUM_OUTPUTS - 1), 32'h0001_0004);
    @(negedge clk);
    shaped = '1;
    repeat (5) @(negedge clk);
    shaped = '0;
    foreach (m_shaped_count[o]) m_shaped_count[o] = saturate(m_shaped_count[o], 5);
    settle();
    expect_reg(shaped_address(0), 32'hFFFF_FFFF);
    expect_reg(shaped_address(NUM_OUTPUTS - 1), 32'h0001_0009);
    write_reg(shaped_address(0), 0, 4'h0);
    expect_reg(shaped_address(0), 0);
    pulse_shaped(1);
    settle();
    expect_reg(shaped_address(0), 1);
    check_all("shaped counters");
  endtask

  // ---------------------------------------------------------------------------------------
  // Marking settings and counters

  // The live MARK fields of one output against a word from the register table
  task automatic expect_mark_live(int unsigned o, logic [31:0] word, string where);
    if (mark_cfg[o].class_mask !== word[7:0] || mark_cfg[o].contention !== word[15:8] ||
        mark_cfg[o].uc_backlog !== word[23:16] || mark_cfg[o].mc_backlog !== word[31:24]) begin
      fail($sformatf("%s: mark_cfg[%0d] %h, expected word %h", where, o, mark_cfg[o], word));
    end
  endtask

  function automatic logic [31:0] mark_word(int unsigned o, int unsigned salt);
    return {8'(o * 4 + salt), 8'(o * 4 + salt + 1), 8'(o * 4 + salt + 2), 8'(8'h80 >> (o % 8))};
  endfunction

  task automatic test_mark();
    logic [31:0] value;
    logic error;
    logic [15:0] address;
    int unsigned o;
    // 0x5A3C_0F81 written whole, then 0xA5C3_F07E with the strobe of the index
    logic [31:0] strobe_table [16] = '{
      32'h5A3C_0F81, 32'h5A3C_0F7E, 32'h5A3C_F081, 32'h5A3C_F07E,
      32'h5AC3_0F81, 32'h5AC3_0F7E, 32'h5AC3_F081, 32'h5AC3_F07E,
      32'hA53C_0F81, 32'hA53C_0F7E, 32'hA53C_F081, 32'hA53C_F07E,
      32'hA5C3_0F81, 32'hA5C3_0F7E, 32'hA5C3_F081, 32'hA5C3_F07E
    };

    reset_dut(0);
    init_done = 1'b1;
    aligned = 1'b1;

    // Reset values: every threshold off and no class marked
    for (o = 0; o < NUM_OUTPUTS; o++) begin
      expect_reg(mark_address(o), 0);
      expect_reg(marked_address(o), 0);
      expect_mark_live(o, 0, "after reset");
    end

    // Fields stored as written, with every strobe pattern; thresholds are not clamped.
    o = $urandom_range(0, NUM_OUTPUTS - 1);
    address = mark_address(o);
    for (int unsigned strobe = 0; strobe < 16; strobe++) begin
      write_reg(address, 32'h5A3C_0F81);
      expect_reg(address, 32'h5A3C_0F81);
      write_reg(address, 32'hA5C3_F07E, 4'(strobe));
      expect_reg(address, strobe_table[strobe]);
    end
    write_reg(address, 32'hFFFF_FFFF);
    expect_reg(address, 32'hFFFF_FFFF);
    write_reg(address, 32'h0000_0000, 4'b0110);
    expect_reg(address, 32'hFF00_00FF);
    write_reg(address, 32'h0000_0000);
    expect_reg(address, 32'h0000_0000);

    // A word of its own on every output; the live copies stay at 0 without a commit.
    for (o = 0; o < NUM_OUTPUTS; o++) write_reg(mark_address(o), mark_word(o, 1));
    for (o = 0; o < NUM_OUTPUTS; o++) expect_reg(mark_address(o), mark_word(o, 1));
    repeat (3 * SLOT_CYCLES) begin
      @(negedge clk);
      for (o = 0; o < NUM_OUTPUTS; o++) expect_mark_live(o, 0, "shadow written, no commit");
    end

    // The commit moves every word at the boundary.
    write_reg(REG_COMMIT, 1);
    commit_at_boundary("MARK commit");
    for (o = 0; o < NUM_OUTPUTS; o++) expect_mark_live(o, mark_word(o, 1), "after the commit");
    expect_reg(REG_COMMIT, 0);

    // New shadows wait for the next commit, which moves them together with SHAPE.
    for (o = 0; o < NUM_OUTPUTS; o++) write_reg(mark_address(o), mark_word(o, 2), 4'b0101);
    write_reg(shape_address(0, 0), 32'h0210_1000);
    repeat (2 * SLOT_CYCLES) begin
      @(negedge clk);
      for (o = 0; o < NUM_OUTPUTS; o++) expect_mark_live(o, mark_word(o, 1), "second shadow");
    end
    write_reg(REG_COMMIT, 1);
    commit_at_boundary("second MARK commit");
    for (o = 0; o < NUM_OUTPUTS; o++) begin
      value = mark_word(o, 1);
      value[7:0] = mark_word(o, 2) >> 0;
      value[23:16] = 8'(mark_word(o, 2) >> 16);
      expect_mark_live(o, value, "after the second commit");
      expect_reg(mark_address(o), value);
    end
    if (shape_cfg[0][0].enable !== 1'b1 || shape_cfg[0][0].rate !== 17'h1000 ||
        shape_cfg[0][0].depth !== 8'd2) begin
      fail($sformatf("SHAPE committed with MARK: %h", shape_cfg[0][0]));
    end

    // A write whose access phase is the boundary clock stays in the shadow, and the commit
    // moves the value before it.
    // The commit is written in the boundary clock, so it waits a slot, and the MARK write
    // then has its setup phase in phase 6 and its access phase in phase 7.
    o = $urandom_range(0, NUM_OUTPUTS - 1);
    write_reg(mark_address(o), 32'h1122_3344);
    while (!phase[SLOT_CYCLES-2]) @(negedge clk);
    write_reg(REG_COMMIT, 1, 4'hF, 1);
    while (!phase[SLOT_CYCLES-2]) @(negedge clk);
    apb_access(mark_address(o), 1, 32'h5566_7788, 4'hF, value, error, 1);
    if (error !== 1'b0) fail("MARK write in the boundary clock: pslverr");
    model_commit();
    model_write(mark_address(o), 32'h5566_7788, 4'hF);
    @(negedge clk);
    if (!phase[0]) fail("phase tracking at the boundary write");
    expect_mark_live(o, 32'h1122_3344, "write in the boundary clock");
    check_outputs("write in the boundary clock");
    expect_reg(mark_address(o), 32'h5566_7788);
    expect_reg(REG_COMMIT, 0);
    write_reg(REG_COMMIT, 1);
    commit_at_boundary("commit after the boundary write");
    expect_mark_live(o, 32'h5566_7788, "commit after the boundary write");

    // Random words and strobes, and every word of the map
    for (int unsigned n = 0; n < 400; n++) begin
      address = mark_address($urandom_range(0, NUM_OUTPUTS - 1));
      write_reg(address, random_data(), 4'($urandom_range(0, 15)));
      if (n % 3 == 0) check_reg(address);
      if (n % 50 == 0) begin
        write_reg(REG_COMMIT, 1);
        commit_at_boundary($sformatf("random commit %0d", n));
      end
    end
    check_all("MARK words");

    // Words of outputs at or above NUM_OUTPUTS are not mapped, and a write to one changes
    // nothing.
    for (o = NUM_OUTPUTS; o < 64; o++) begin
      // SHARE and SHARE_LIVE follow the MARK words
      if (model_mapped(mark_address(o))) continue;
      write_reg(mark_address(o), 32'hFFFF_FFFF);
      expect_reg(mark_address(o), 0, 1);
    end
    for (o = NUM_OUTPUTS; o < 16; o++) begin
      write_reg(marked_address(o), 32'hFFFF_FFFF);
      expect_reg(marked_address(o), 0, 1);
    end
    write_reg(REG_COMMIT, 1);
    commit_at_boundary("commit after the unmapped writes");
    check_all("MARK holes");

    // A reset clears shadows and live copies.
    reset_dut(0);
    aligned = 1'b1;
    for (o = 0; o < NUM_OUTPUTS; o++) begin
      expect_reg(mark_address(o), 0);
      expect_mark_live(o, 0, "after the second reset");
    end
    check_all("MARK after reset");
  endtask

  task automatic pulse_marked(logic [NUM_OUTPUTS-1:0] outputs);
    @(negedge clk);
    marked = outputs;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      m_marked_count[o] = saturate(m_marked_count[o], outputs[o]);
    end
    @(negedge clk);
    marked = '0;
  endtask

  task automatic test_marked_count();
    reset_dut(0);

    // A pulse in the first clock after the reset counts.
    marked = '1;
    foreach (m_marked_count[o]) m_marked_count[o] = 1;
    @(negedge clk);
    marked = '0;
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) expect_reg(marked_address(o), 1);

    // Each output alone, a different number of times; no other counter moves.
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      repeat (o + 1) pulse_marked(NUM_OUTPUTS'(1) << o);
      settle();
      for (int unsigned k = 0; k < NUM_OUTPUTS; k++) begin
        expect_reg(marked_address(k), (k <= o) ? k + 2 : 1);
        expect_reg(shaped_address(k), 0);
      end
    end

    // CNT_SHAPED events do not count here.
    pulse_shaped('1);
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      expect_reg(marked_address(o), o + 2);
      expect_reg(shaped_address(o), 1);
    end

    // An input held high counts once per clock.
    @(negedge clk);
    marked = '1;
    repeat (10) @(negedge clk);
    marked = '0;
    foreach (m_marked_count[o]) m_marked_count[o] = saturate(m_marked_count[o], 10);
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) expect_reg(marked_address(o), o + 12);

    // Random pulses, also back to back
    for (int unsigned n = 0; n < 600; n++) begin
      @(negedge clk);
      marked = NUM_OUTPUTS'(random_bits(NUM_OUTPUTS, (n < 300) ? 50 : 10));
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        m_marked_count[o] = saturate(m_marked_count[o], marked[o]);
      end
    end
    settle();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) check_reg(marked_address(o));

    // A write of any value, with any strobes, clears its own counter alone.
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      write_reg(marked_address(o), random_data(), 4'($urandom_range(0, 15)));
      expect_reg(marked_address(o), 0);
      for (int unsigned k = 0; k < NUM_OUTPUTS; k++) check_reg(marked_address(k));
      pulse_marked('1);
      settle();
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) check_reg(marked_address(o));

    // Saturation and the carry into the high half, from counts preloaded near them
    force dut.u_mark.g_counter[0].u_counter.count_o = 32'hFFFF_FFFD;
    force dut.u_mark.g_counter[NUM_OUTPUTS-1].u_counter.count_o = 32'h0000_FFFE;
    #0.1;
    release dut.u_mark.g_counter[0].u_counter.count_o;
    release dut.u_mark.g_counter[NUM_OUTPUTS-1].u_counter.count_o;
    m_marked_count[0] = 32'hFFFF_FFFD;
    m_marked_count[NUM_OUTPUTS-1] = 32'h0000_FFFE;
    repeat (6) pulse_marked('1);
    settle();
    expect_reg(marked_address(0), 32'hFFFF_FFFF);
    expect_reg(marked_address(NUM_OUTPUTS - 1), 32'h0001_0004);
    @(negedge clk);
    marked = '1;
    repeat (5) @(negedge clk);
    marked = '0;
    foreach (m_marked_count[o]) m_marked_count[o] = saturate(m_marked_count[o], 5);
    settle();
    expect_reg(marked_address(0), 32'hFFFF_FFFF);
    expect_reg(marked_address(NUM_OUTPUTS - 1), 32'h0001_0009);
    write_reg(marked_address(0), 0, 4'h0);
    expect_reg(marked_address(0), 0);
    pulse_marked(1);
    settle();
    expect_reg(marked_address(0), 1);
    check_all("marked counters");
  endtask

  // ---------------------------------------------------------------------------------------
  // Commits and slot strobes out of phase

  // One clock of the strobe tests, entered at a falling edge. The commit moves the shadows
  // at the end of an aligned phase 7 clock, before any write whose access phase is that
  // clock, and the outputs are checked in the next clock.
  int unsigned n_commits;
  int unsigned n_wait_clocks;
  int unsigned n_commit_before_wait;
  int unsigned n_wait_writes;
  int unsigned n_wait_commit_writes;
  int unsigned n_wait_reads;
  int unsigned n_wait_events;

  task automatic slot_clock(bit strobe, string where);
    bit commit_now;
    bit waiting;
    // An access that ended at a rising edge leaves us in the first half of a clock
    if (clk) @(negedge clk);
    slot_sync = strobe;
    commit_now = m_commit && aligned && phase[SLOT_CYCLES-1];
    waiting = phase == '0;
    if (waiting) n_wait_clocks++;
    @(posedge clk);
    #0.05;
    if (commit_now) begin
      model_commit();
      n_commits++;
    end
    @(negedge clk);
    if (commit_now && phase == '0) n_commit_before_wait++;
    check_outputs(where);
  endtask

  // A strobe held high for a few clocks, which counts as one edge
  task automatic strobe_now(string where);
    repeat ($urandom_range(1, 3)) slot_clock(1'b1, where);
    slot_clock(1'b0, where);
  endtask

  task automatic write_all_shadows();
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      write_reg(mark_address(o), $urandom(), 4'($urandom_range(1, 15)));
    end
    repeat (2) begin
      write_reg(shape_address($urandom_range(0, NUM_OUTPUTS - 1), $urandom_range(0, 4)),
                random_shape_data(), 4'($urandom_range(1, 15)));
      write_reg(16'(32'h600 + 16 * $urandom_range(0, NUM_OUTPUTS - 1) + 4 * $urandom_range(0, 2)),
                $urandom(), 4'($urandom_range(1, 15)));
      write_reg(16'(32'h1000 + 4 * $urandom_range(0, NUM_OUTPUTS * NUM_INPUTS / 4 - 1)),
                random_data(), 4'($urandom_range(1, 15)));
    end
  endtask

  // Clocks without a strobe until the clock of the given phase, or a waiting clock
  task automatic run_until_phase(int target, string where);
    if (clk) @(negedge clk);
    while (target >= 0 ? !phase[target] : phase != '0) slot_clock(1'b0, where);
  endtask

  // A shadowed word, a register that acts at once or a read of a shadow, or COMMIT, in
  // the clocks from the current one; the write or read is checked against the model.
  task automatic random_access(bit allow_commit, bit start_now);
    logic [31:0] value;
    logic [31:0] expected;
    logic        error;
    logic [15:0] address;
    case ($urandom_range(0, allow_commit ? 6 : 5))
      0: address = mark_address($urandom_range(0, NUM_OUTPUTS - 1));
      1: address = shape_address($urandom_range(0, NUM_OUTPUTS - 1), $urandom_range(0, 4));
      2: address = 16'(32'h600 + 16 * $urandom_range(0, NUM_OUTPUTS - 1) + 4 * $urandom_range(0, 2));
      3: address = 16'(32'h1000 + 4 * $urandom_range(0, NUM_OUTPUTS * NUM_INPUTS / 4 - 1));
      4: address = ($urandom_range(0, 1) == 0) ? REG_DRAIN_TIME : REG_DRAIN_TIMEOUT;
      5: address = 16'hFFFF;
      default: address = REG_COMMIT;
    endcase
    if (address == 16'hFFFF) begin
      // A read of a shadow word
      address = mark_address($urandom_range(0, NUM_OUTPUTS - 1));
      expected = model_read(address);
      apb_access(address, 0, 0, 0, value, error, start_now);
      if (error !== 1'b0 || value !== expected) begin
        fail($sformatf("read %h: %h, expected %h", address, value, expected));
      end
      if (phase == '0) n_wait_reads++;
    end else if (address == REG_COMMIT) begin
      if (phase == '0) n_wait_commit_writes++;
      write_reg(REG_COMMIT, 1, 4'hF, start_now);
    end else begin
      write_reg(address, random_data(), 4'($urandom_range(1, 15)), start_now);
    end
  endtask

  // With a commit pending, an edge lands in the given phase (8 for a waiting clock) of
  // stretches slots in a row. The commit moves the shadows at the end of the first phase 7,
  // before the wait, and writes in the waiting clocks stay in the shadows until the next
  // commit. The commit is written in a phase 7 clock, so it waits for the next boundary.
  task automatic commit_across_strobes(int unsigned strobe_phase, int unsigned stretches,
                                       string where);
    logic [31:0] value;
    logic        error;
    int unsigned commits;
    write_all_shadows();
    run_until_phase(SLOT_CYCLES - 2, where);
    write_reg(REG_COMMIT, 1, 4'hF, 1);
    if (!phase[0] && phase != '0) fail($sformatf("%s: phase %b after phase 7", where, phase));
    commits = n_commits;
    repeat (stretches) begin
      if (strobe_phase < SLOT_CYCLES) begin
        run_until_phase(strobe_phase, {where, ", before the edge"});
      end else begin
        // An edge in phase 7 and another in its wait
        run_until_phase(SLOT_CYCLES - 1, {where, ", before the edge"});
        strobe_now(where);
        run_until_phase(-1, {where, ", before the edge in the wait"});
      end
      strobe_now(where);
      if (strobe_phase != 0) begin
        run_until_phase(-1, {where, ", before the wait"});
        // A shadow write with its setup phase in the first waiting clock
        write_reg(mark_address($urandom_range(0, NUM_OUTPUTS - 1)), $urandom(), 4'hF, 1);
        if (phase == '0) n_wait_writes++;
        check_outputs({where, ", shadow written in the wait"});
      end
      run_until_phase(0, {where, ", waiting for phase 0"});
    end
    if (n_commits != commits + 1) begin
      fail($sformatf("%s: %0d commits across the stretches", where, n_commits - commits));
    end
    apb_access(REG_COMMIT, 0, 0, 0, value, error, 1);
    if (value !== m_commit || error !== 1'b0) fail($sformatf("%s: COMMIT reads %h", where, value));
    write_reg(REG_COMMIT, 1);
    run_until_phase(0, {where, ", last commit"});
    run_until_phase(SLOT_CYCLES - 1, {where, ", last commit"});
    slot_clock(1'b0, {where, ", last commit"});
    if (m_commit) fail({where, ": the last commit is still pending"});
  endtask

  // Strobes at random levels with accesses and events in parallel, in slots, stretches and
  // runs of edges closer than a slot
  task automatic random_strobes(int unsigned clocks);
    bit done;
    done = 0;
    fork
      begin
        for (int unsigned n = 0; n < clocks; n++) begin
          bit strobe;
          case ($urandom_range(0, 9))
            0, 1: strobe = !slot_sync;
            2: strobe = 1'b1;
            default: strobe = 1'b0;
          endcase
          // Edges closer than a slot now and then stop the slots for a while
          if (n % 400 < 40) strobe = (n % 3 == 0);
          slot_clock(strobe, $sformatf("random strobes, clock %0d", n));
        end
        done = 1;
      end
      begin
        while (!done) begin
          repeat ($urandom_range(0, 4)) @(negedge clk);
          if (!done) begin
            bit waiting;
            @(negedge clk);
            waiting = phase == '0;
            random_access(1, 1);
            if (waiting) n_wait_writes++;
          end
        end
      end
      begin
        while (!done) begin
          repeat ($urandom_range(1, 12)) @(negedge clk);
          if (!done) begin
            if (phase == '0) n_wait_events++;
            event_clock(20);
            @(negedge clk);
            clear_events();
          end
        end
      end
    join
    slot_sync = 1'b0;
  endtask

  task automatic test_commit_strobe();
    logic [31:0] value;
    logic        error;
    logic [15:0] address;
    int unsigned clocks;
    n_commits = 0;
    n_wait_clocks = 0;
    n_commit_before_wait = 0;
    n_wait_writes = 0;
    n_wait_commit_writes = 0;
    n_wait_reads = 0;
    n_wait_events = 0;
    follow_timer = 1'b1;
    reset_dut(0);
    init_done = 1'b1;

    // A commit before the first edge waits for the alignment. The first aligned slot starts
    // at the phase 0 eight clocks after the edge and commits at the end of its phase 7.
    write_all_shadows();
    write_reg(REG_COMMIT, 1);
    repeat (3 * SLOT_CYCLES) slot_clock(1'b0, "unaligned");
    run_until_phase(3, "unaligned, phase 3");
    slot_sync = 1'b1;
    clocks = 0;
    do begin
      slot_clock(1'b1, "first edge");
      clocks++;
    end while (!aligned && clocks < 2 * SLOT_CYCLES);
    if (clocks != SLOT_CYCLES || !phase[0]) begin
      fail($sformatf("first aligned phase 0 %0d clocks after the edge, phase %b", clocks, phase));
    end
    if (n_commits != 0) fail("commit before the first aligned slot");
    slot_sync = 1'b0;
    run_until_phase(SLOT_CYCLES - 1, "first aligned slot");
    slot_clock(1'b0, "first aligned phase 7");
    if (n_commits != 1) fail("no commit at the end of the first aligned slot");
    check_all("first aligned commit");

    // An edge in every phase and in a waiting clock, once and in stretches in a row
    for (int unsigned k = 0; k <= SLOT_CYCLES; k++) begin
      commit_across_strobes(k, 1, $sformatf("edge in phase %0d", k));
      commit_across_strobes(k, $urandom_range(2, 4), $sformatf("edges in phase %0d in a row", k));
    end

    // COMMIT written in a waiting clock waits for the next boundary, after phase 0 to 7
    write_all_shadows();
    run_until_phase(6, "commit in a wait");
    strobe_now("commit in a wait");
    run_until_phase(-1, "commit in a wait");
    write_reg(REG_COMMIT, 1, 4'hF, 1);
    n_wait_commit_writes++;
    if (!m_commit) fail("COMMIT written in a waiting clock not pending");
    run_until_phase(0, "commit in a wait, phase 0");
    run_until_phase(SLOT_CYCLES - 1, "commit in a wait, phase 7");
    if (!m_commit) fail("COMMIT written in a waiting clock moved before phase 7");
    slot_clock(1'b0, "commit in a wait, boundary");
    if (m_commit) fail("COMMIT written in a waiting clock still pending after the boundary");

    // Edges closer than a slot stop the slots. A commit written meanwhile moves at the end
    // of the first phase 7 after they stop, and accesses in the first clock after the last
    // edge act as in any clock.
    write_all_shadows();
    run_until_phase(5, "run of edges");
    slot_sync = 1'b1;
    write_reg(REG_COMMIT, 1, 4'hF, 1);
    for (int unsigned n = 0; n < 6 * SLOT_CYCLES; n++) begin
      slot_clock(n % 4 < 2, "run of edges");
      if (phase != '0 && n > SLOT_CYCLES) fail($sformatf("phase %b while edges stop the slots", phase));
    end
    slot_clock(1'b1, "run of edges, last edge");
    if (n_commits == 0) fail("no commit before the run");
    address = mark_address($urandom_range(0, NUM_OUTPUTS - 1));
    fork
      begin
        slot_clock(1'b0, "first clock after the run");
        slot_clock(1'b0, "second clock after the run");
      end
      write_reg(address, 32'hC0DE_F00D, 4'hF, 1);
    join
    expect_reg(address, 32'hC0DE_F00D);
    write_reg(REG_COMMIT, 1);
    run_until_phase(SLOT_CYCLES - 1, "after the run");
    slot_clock(1'b0, "after the run, boundary");
    if (m_commit) fail("commit after the run still pending");
    // A read with its access phase in the first clock after the last edge
    run_until_phase(4, "second run");
    for (int unsigned n = 0; n < 3 * SLOT_CYCLES; n++) slot_clock(n % 2 == 0, "second run");
    fork
      slot_clock(1'b1, "second run, last edge");
      begin
        @(negedge clk);
        apb_access(address, 0, 0, 0, value, error, 1);
      end
    join
    if (value !== model_read(address) || error !== 1'b0) begin
      fail($sformatf("read in the first clock after the run: %h, expected %h", value,
                     model_read(address)));
    end
    n_wait_reads++;

    // Random levels of the strobe, with accesses, commits and events in every kind of clock
    random_strobes(6000);
    settle();
    while (m_commit) slot_clock(1'b0, "pending commit at the end");
    check_all("commit and strobes");
    $display("commits %0d, %0d of them before a wait; waiting clocks %0d", n_commits,
             n_commit_before_wait, n_wait_clocks);
    $display("in waiting clocks: accesses %0d, COMMIT writes %0d, reads %0d, event clocks %0d",
             n_wait_writes, n_wait_commit_writes, n_wait_reads, n_wait_events);
    if (n_commit_before_wait == 0 || n_wait_writes == 0 || n_wait_reads == 0 ||
        n_wait_events == 0 || n_wait_commit_writes == 0) begin
      fail("a kind of access or commit never met a waiting clock");
    end
    follow_timer = 1'b0;
  endtask


  // ---------------------------------------------------------------------------------------
  // Sharing settings, the recall period and the sharing counters

  task automatic pulse_share_events(logic [NUM_OUTPUTS-1:0] loans, logic [NUM_OUTPUTS-1:0] takes,
                                    logic [NUM_OUTPUTS-1:0] recalls);
    @(negedge clk);
    loan = loans;
    take = takes;
    recall_event = recalls;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      m_loan_count[o] = saturate(m_loan_count[o], loans[o]);
      m_take_count[o] = saturate(m_take_count[o], takes[o]);
      m_recall_count[o] = saturate(m_recall_count[o], recalls[o]);
    end
    @(negedge clk);
    loan = '0;
    take = '0;
    recall_event = '0;
  endtask

  task automatic check_share_words(string where);
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      check_reg(share_address(o));
      check_reg(share_live_address(o));
    end
    check_outputs(where);
  endtask

  // A SHARE write whose access phase is the phase 0 clock of a mode apply of its output
  task automatic share_write_at_apply(int unsigned o, logic [31:0] data, logic [7:0] mode);
    logic [31:0] unused;
    logic        error;
    @(negedge clk);
    while (!phase[SLOT_CYCLES-1]) @(negedge clk);
    // Setup in phase 7, access in phase 0 together with the apply
    fork
      apb_access(share_address(o), 1, data, 4'hF, unused, error, 1);
      begin
        @(negedge clk);
        if (!phase[0]) fail("apply clock is not phase 0");
        drain_apply = '{valid: 1'b1, op: DRAIN_MODE, port: PORT_W'(Group * NUM_OUTPUTS + o),
                        value: mode};
        @(negedge clk);
        drain_apply = '0;
      end
    join
    if (error !== 1'b0) fail("SHARE write at an apply: pslverr");
    model_apply(1, Group * NUM_OUTPUTS + o, mode);
    model_write(share_address(o), data, 4'hF);
  endtask

  task automatic test_share();
    logic [31:0] top;
    logic [63:0] own_ports;
    logic [31:0] g_max;
    int unsigned o;
    g_max = XP_DEPTH / 4;
    reset_dut(1);
    aligned = 1'b1;
    init_done = 1'b1;

    // Reset values
    for (int unsigned k = 0; k < NUM_OUTPUTS; k++) begin
      expect_reg(share_address(k), 32'h0000_0100);
      expect_reg(share_live_address(k), 32'h0000_0100);
      if (share_cfg[k] !== SHARE_RESET || share_cfg[k].guarantee !== GUARANTEE_W'(1)) begin
        fail($sformatf("share_cfg[%0d] %h after reset", k, share_cfg[k]));
      end
    end
    expect_reg(REG_RECALL_IDLE, 0);
    if (share_pending !== '0 || recall_idle !== '0) fail("sharing outputs after reset");
    check_all("share reset");

    // Clamps of G after the strobes merge, and reserved bits
    o = $urandom_range(0, NUM_OUTPUTS - 1);
    write_reg(share_address(o), 32'hFFFC_C0FE);
    expect_reg(share_address(o), 32'h0000_0100);
    write_reg(share_address(o), 32'h0002_0301);
    expect_reg(share_address(o), 32'h0002_0301);
    write_reg(share_address(o), 32'h0000_0000, 4'b0001);
    expect_reg(share_address(o), 32'h0002_0300);
    write_reg(share_address(o), 32'h0001_0000, 4'b0010);
    expect_reg(share_address(o), 32'h0002_0100);
    write_reg(share_address(o), 32'h00FF_FFFF, 4'b0110);
    expect_reg(share_address(o), 32'h0003_0000 | (g_max << 8));
    write_reg(share_address(o), 32'h0000_0000 | ((g_max + 1) << 8), 4'b0010);
    expect_reg(share_address(o), 32'h0003_0000 | (g_max << 8));
    write_reg(share_address(o), 32'h0000_0000 | (g_max << 8) | 32'h1, 4'b0011);
    expect_reg(share_address(o), 32'h0003_0001 | (g_max << 8));
    write_reg(share_address(o), 32'h0000_0000 | ((g_max - 1) << 8), 4'b1110);
    expect_reg(share_address(o), 32'h0000_0001 | ((g_max == 1 ? 1 : g_max - 1) << 8));
    // SHARE_LIVE is read only, and follows SHARE of the disabled output
    write_reg(share_live_address(o), 32'h0003_0201);
    expect_reg(share_live_address(o), 32'h0000_0001 | ((g_max == 1 ? 1 : g_max - 1) << 8));
    check_share_words("clamps");

    // Random words into disabled outputs are live at once
    for (int unsigned n = 0; n < 200; n++) begin
      write_reg(share_address($urandom_range(0, NUM_OUTPUTS - 1)), random_data(),
                4'($urandom_range(0, 15)));
      if (share_pending !== '0) fail("share pending on a disabled output");
      if (n % 10 == 0) check_share_words("disabled outputs");
    end

    // Enabled outputs keep SHARE_LIVE until a mode apply
    own_ports = ((64'(1) << NUM_OUTPUTS) - 1) << (Group * NUM_OUTPUTS);
    write_reg(REG_PORT_EN_LO, own_ports[31:0]);
    write_reg(REG_PORT_EN_HI, own_ports[63:32]);
    check_share_words("enabled");
    for (int unsigned n = 0; n < 100; n++) begin
      o = $urandom_range(0, NUM_OUTPUTS - 1);
      write_reg(share_address(o), random_data(), 4'($urandom_range(0, 15)));
      if (n % 4 == 0) apply_setting(DRAIN_MODE, Group * NUM_OUTPUTS + o, 8'($urandom()));
      if (n % 9 == 0) random_apply();
      if (n % 5 == 0) check_share_words("enabled, random");
    end
    write_reg(REG_PORT_EN_LO, own_ports[31:0]);
    write_reg(REG_PORT_EN_HI, own_ports[63:32]);
    for (int unsigned k = 0; k < NUM_OUTPUTS; k++) begin
      do top = $urandom(); while (share_store(m_share[k], top, 4'hF) == m_share_live[k]);
      write_reg(share_address(k), top);
      if (!share_pending[k]) fail($sformatf("no share pending on output %0d", k));
      check_share_words("pending");
      apply_setting(DRAIN_MODE, Group * NUM_OUTPUTS + k, 8'(m_subport[k]));
      if (share_pending[k]) fail($sformatf("share still pending on output %0d", k));
      check_share_words("applied");
    end

    // A write in the apply clock stays pending
    o = $urandom_range(0, NUM_OUTPUTS - 1);
    write_reg(share_address(o), 32'h0000_0201);
    share_write_at_apply(o, 32'h0003_0101, 8'h01);
    expect_reg(share_live_address(o), 32'h0000_0201);
    expect_reg(share_address(o), 32'h0003_0101);
    if (!share_pending[o]) fail("a SHARE write in the apply clock was taken or lost");
    check_share_words("write at apply");
    apply_setting(DRAIN_MODE, Group * NUM_OUTPUTS + o, 8'h01);
    expect_reg(share_live_address(o), 32'h0003_0101);

    // Other applies leave SHARE_LIVE, and a disable lets it follow again
    write_reg(share_address(o), 32'h0002_0401);
    apply_setting(DRAIN_RESIZE, 0, 8'd1);
    apply_setting(DRAIN_RESYNC, Group * NUM_OUTPUTS + o, 8'h00);
    apply_setting(DRAIN_ENABLE, ((Group + 1) % NUM_GROUPS) * NUM_OUTPUTS + o, 8'h00);
    expect_reg(share_live_address(o), 32'h0003_0101);
    apply_setting(DRAIN_ENABLE, Group * NUM_OUTPUTS + o, 8'h00);
    repeat (2) @(negedge clk);
    expect_reg(share_live_address(o), 32'h0002_0401);
    check_share_words("disabled by a drain");

    // RECALL_IDLE: strobes, and one pulse per write, also with no strobe
    write_reg(REG_RECALL_IDLE, 32'hFFFF_1234);
    expect_reg(REG_RECALL_IDLE, 32'h0000_1234);
    write_reg(REG_RECALL_IDLE, 32'h0000_AB00, 4'b0010);
    expect_reg(REG_RECALL_IDLE, 32'h0000_AB34);
    write_reg(REG_RECALL_IDLE, 32'hFFFF_FFFF, 4'b0000);
    expect_reg(REG_RECALL_IDLE, 32'h0000_AB34);
    write_reg(REG_RECALL_IDLE, 32'h0000_0000, 4'b1101);
    expect_reg(REG_RECALL_IDLE, 32'h0000_AB00);
    for (int unsigned n = 0; n < 50; n++) begin
      write_reg(REG_RECALL_IDLE, random_data(), 4'($urandom_range(0, 15)));
      if (n % 7 == 0) check_reg(REG_RECALL_IDLE);
    end
    check_outputs("recall idle");
    if (m_recall_idle_writes < 54) fail("RECALL_IDLE writes not counted");

    // Counters of loans, take-backs and recalls
    for (int unsigned round = 0; round < 10; round++) begin
      repeat ($urandom_range(1, 30)) begin
        pulse_share_events(NUM_OUTPUTS'($urandom()), NUM_OUTPUTS'($urandom()),
                           NUM_OUTPUTS'($urandom()));
      end
      settle();
      for (int unsigned k = 0; k < NUM_OUTPUTS; k++) begin
        check_reg(16'(32'hB00 + 4 * k));
        check_reg(16'(32'hB40 + 4 * k));
        check_reg(16'(32'hB80 + 4 * k));
      end
      write_reg(16'(32'hB00 + 4 * $urandom_range(0, NUM_OUTPUTS - 1)), $urandom(), 4'h0);
      write_reg(16'(32'hB40 + 4 * $urandom_range(0, NUM_OUTPUTS - 1)), 0);
      write_reg(16'(32'hB80 + 4 * $urandom_range(0, NUM_OUTPUTS - 1)), $urandom());
    end
    // A write of any value, with any strobes, clears
    pulse_share_events('1, '1, '1);
    settle();
    write_reg(16'hB00, 32'hFFFF_FFFF, 4'h0);
    write_reg(16'(32'hB40 + 4 * (NUM_OUTPUTS - 1)), 32'h1234_5678, 4'h5);
    write_reg(16'hB80, 0);
    expect_reg(16'hB00, 0);
    expect_reg(16'(32'hB40 + 4 * (NUM_OUTPUTS - 1)), 0);
    expect_reg(16'hB80, 0);

    // Saturation, preloaded just under the top
    force dut.u_events.u_counters.g_share[0].u_loan.count_o = 32'hFFFF_FFFD;
    force dut.u_events.u_counters.g_share[NUM_OUTPUTS-1].u_take.count_o = 32'hFFFF_FFFE;
    force dut.u_events.u_counters.g_share[0].u_recall.count_o = 32'h0000_FFFF;
    #0.1;
    release dut.u_events.u_counters.g_share[0].u_loan.count_o;
    release dut.u_events.u_counters.g_share[NUM_OUTPUTS-1].u_take.count_o;
    release dut.u_events.u_counters.g_share[0].u_recall.count_o;
    m_loan_count[0] = 32'hFFFF_FFFD;
    m_take_count[NUM_OUTPUTS-1] = 32'hFFFF_FFFE;
    m_recall_count[0] = 32'h0000_FFFF;
    repeat (6) pulse_share_events('1, '1, '1);
    settle();
    if (m_loan_count[0] != 32'hFFFF_FFFF || m_take_count[NUM_OUTPUTS-1] != 32'hFFFF_FFFF) begin
      fail("saturation not reached");
    end
    for (int unsigned k = 0; k < NUM_OUTPUTS; k++) begin
      check_reg(16'(32'hB00 + 4 * k));
      check_reg(16'(32'hB40 + 4 * k));
      check_reg(16'(32'hB80 + 4 * k));
    end
    expect_reg(16'hB00, 32'hFFFF_FFFF);
    expect_reg(16'hB80, 32'h0001_0005);
    write_reg(16'hB00, 0, 4'h0);
    expect_reg(16'hB00, 0);

    // Words of outputs at or above NUM_OUTPUTS and the rest of each block are not mapped
    begin
      automatic logic [15:0] bases [5] = '{16'h740, 16'h780, 16'hB00, 16'hB40, 16'hB80};
      foreach (bases[b]) begin
        for (int unsigned k = NUM_OUTPUTS; k < 16; k++) begin
          write_reg(16'(bases[b] + 4 * k), 32'hFFFF_FFFF);
          expect_reg(16'(bases[b] + 4 * k), 0, 1);
        end
      end
      expect_reg(16'h7C0, 0, 1);
      expect_reg(16'hBC0, 0, 1);
      expect_reg(16'h05C, 0, 1);
    end
    check_all("share");

    // A reset brings back the reset values
    reset_dut(0);
    check_all("share after reset");
    for (int unsigned k = 0; k < NUM_OUTPUTS; k++) expect_reg(share_live_address(k), 32'h100);
  endtask

  // Plane switch-over: PLANE_LEFT_LO/HI, PLANE_DRAINED and the PLANE_DRAINED interrupt
  task automatic drained_clocks(logic [NUM_OUTPUTS-1:0] value, int unsigned clocks);
    @(negedge clk);
    drained = value;
    repeat (clocks - 1) @(negedge clk);
  endtask

  task automatic check_plane(string where);
    check_reg(REG_PLANE_LEFT_LO);
    check_reg(REG_PLANE_LEFT_HI);
    check_reg(REG_PLANE_DRAINED);
    check_reg(REG_IRQ_STATUS);
    if (irq !== (|(m_irq_status & m_irq_enable))) fail($sformatf("%s: irq_o", where));
  endtask

  task automatic test_plane();
    logic [NUM_OUTPUTS-1:0] one_low;
    int unsigned rises_before;

    // Reset with every output drained sets nothing
    drained = '1;
    plane_left = '0;
    reset_dut(0);
    repeat (4) @(negedge clk);
    check_plane("reset");
    if (m_irq_status[10] !== 1'b0) fail("PLANE_DRAINED set by reset");
    write_reg(REG_IRQ_ENABLE, 32'h400);

    // Left bits of every input, read through both words
    for (int unsigned n = 0; n < 20; n++) begin
      @(negedge clk);
      for (int unsigned i = 0; i < NUM_INPUTS; i++) plane_left[i] = $urandom_range(1);
      if (n == 0) plane_left = '1;
      check_plane("left bits");
    end

    // Writes to the read-only words change nothing
    write_reg(REG_PLANE_LEFT_LO, 32'h0);
    write_reg(REG_PLANE_LEFT_HI, 32'h0);
    write_reg(REG_PLANE_DRAINED, 32'h0);
    check_plane("read-only");

    // One output falls and comes back: the AND rises once. The bits change at a clock edge
    // here, as the arbiters' do, and the status bit is set at the end of the clock after it
    // and irq_o follows one clock later.
    one_low = '1;
    one_low[$urandom_range(NUM_OUTPUTS - 1)] = 1'b0;
    drained_clocks(one_low, 5);
    check_plane("one output not drained");
    if (m_irq_status[10] !== 1'b0) fail("PLANE_DRAINED without a rise");
    @(posedge clk);
    drained <= '1;
    @(negedge clk);
    if (dut.u_events.irq_status_q[10] !== 1'b0) fail("PLANE_DRAINED set in the clock of the rise");
    @(negedge clk);
    if (dut.u_events.irq_status_q[10] !== 1'b1) fail("PLANE_DRAINED not set in the clock after");
    if (irq !== 1'b0) fail("irq_o before the status bit");
    @(negedge clk);
    if (irq !== 1'b1) fail("irq_o one clock after the status bit");
    repeat (2) @(negedge clk);
    check_plane("all drained again");
    if (m_irq_status[10] !== 1'b1 || irq !== 1'b1) fail("PLANE_DRAINED not raised by the rise");

    // W1C, and no new rise while every bit stays set
    write_reg(REG_IRQ_STATUS, 32'h400);
    repeat (4) @(negedge clk);
    check_plane("cleared");

    // Outputs fall one after another and rise in turn: only the last rise counts
    drained_clocks('0, 3);
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      drained_clocks(drained | NUM_OUTPUTS'(1 << o), 2);
      check_plane($sformatf("output %0d drained", o));
    end
    if (m_irq_status[10] !== 1'b1) fail("PLANE_DRAINED not raised by the last output");

    // A low pulse of one clock is a fall and a rise
    write_reg(REG_IRQ_STATUS, 32'h400);
    drained_clocks(one_low, 1);
    drained_clocks('1, 4);
    check_plane("one-clock pulse");
    if (m_irq_status[10] !== 1'b1) fail("PLANE_DRAINED missed a one-clock pulse");

    // Enable and test bits
    write_reg(REG_IRQ_STATUS, 32'h7FF);
    write_reg(REG_IRQ_ENABLE, 32'h0);
    write_reg(REG_IRQ_TEST, 32'h400);
    repeat (2) @(negedge clk);
    check_plane("test bit, disabled");
    write_reg(REG_IRQ_ENABLE, 32'h400);
    repeat (2) @(negedge clk);
    check_plane("test bit, enabled");
    write_reg(REG_IRQ_STATUS, 32'h400);
    repeat (2) @(negedge clk);
    check_plane("test bit cleared");

    // Random changes beside other events
    rises_before = drained_rises;
    for (int unsigned round = 0; round < 200; round++) begin
      drained_clocks(($urandom_range(2) == 0) ? '1 : NUM_OUTPUTS'($urandom()),
                     $urandom_range(1, 6));
      if (round % 10 == 0) begin
        event_clock(5);
        settle();
        check_plane("random");
        write_reg(REG_IRQ_STATUS, $urandom());
        write_reg(REG_IRQ_ENABLE, $urandom());
      end
    end
    settle();
    check_plane("random end");
    $display("plane: %0d rises of the drained AND", drained_rises);
    if (drained_rises - rises_before < 10) fail("too few rises in the random changes");

    // Reset while a bit is low, then all set: the first rise after reset counts
    drained = one_low;
    reset_dut(0);
    repeat (3) @(negedge clk);
    check_plane("reset with a bit low");
    drained_clocks('1, 4);
    check_plane("rise after reset");
    if (m_irq_status[10] !== 1'b1) fail("PLANE_DRAINED missed the first rise after reset");
  endtask

  initial begin
    string test;

    rst_n = 1'b0;
    aligned = 1'b0;
    slot_sync = 1'b0;
    marked = '0;
    init_done = 1'b0;
    grant_busy = 1'b0;
    drain_apply = '0;
    drain_busy = 1'b0;
    drain_aborted = 1'b0;
    drain_resync_pending = 1'b0;
    stub_count = 0;
    monitor_cycle = 0;
    fence = '0;
    plane_left = '0;
    drained = '1;
    drained_rises = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    clear_events();
    model_reset();
    repeat (4) @(negedge clk);

    if (!$value$plusargs("test=%s", test)) test = "registers";
    case (test)
      "registers": test_registers();
      "shape": test_shape();
      "shape_commit": test_shape_commit();
      "shaped_count": test_shaped_count();
      "mark": test_mark();
      "marked_count": test_marked_count();
      "commit_strobe": test_commit_strobe();
      "share": test_share();
      "plane": test_plane();
      default: fail($sformatf("unknown test %s", test));
    endcase

    report_result();
    $finish;
  end

endmodule
