// Drain sequencer testbench
//
// A slot-level model of the drain steps, written from the specification, predicts every
// record of the sequencer in every clock. The testbench plays the register block (it
// applies the apply records to its copy of the settings), the queue flags, the fences,
// the egress idle flags, the grant walker of the ingress credit manager, the reinit
// records still pending in the multicast address manager and the recall offers of the
// queue manager. The phase and alignment come
// from a model of the slot timer that takes a rising edge of the slot strobe in any clock.

`timescale 1ns / 1ps

module tb_rdg_drain;

  import rdg_pkg::*;
  import rdg_drain_pkg::*;

  localparam int unsigned NI = NUM_INPUTS;
  localparam int unsigned NO = NUM_OUTPUTS;
  localparam int unsigned NQ = XP_QUEUES;
  localparam int unsigned TimeW = rdg_icrd_pkg::DRAIN_TIME_W;
  localparam int unsigned MaxCycles = 4_000_000;
  localparam int Never = 32'h7fff_ffff;
  localparam int Waiting = SLOT_CYCLES;

  // DUT
  logic                                                    clk;
  logic                                                    rst_n;
  logic         [        GROUP_W-1:0]                      group;
  logic         [    SLOT_CYCLES-1:0]                      phase;
  logic                                                    aligned;
  drain_req_t                                              req;
  logic         [             NI-1:0]                      crc_error;
  logic         [             NI-1:0]                      input_enable;
  logic         [             NO-1:0]                      output_enable;
  logic         [             NO-1:0]                      subport_mode;
  logic         [             NI-1:0][COUNT_W-1:0]         mc_area;
  logic         [          TimeW-1:0]                      drain_time;
  logic         [DRAIN_TIMEOUT_W-1:0]                      drain_timeout;
  logic         [             NO-1:0][     NI-1:0][NQ-1:0] nonempty;
  logic         [             NO-1:0][     NI-1:0]         fence;
  logic         [             NO-1:0]                      uc_idle;
  logic                                                    grant_busy;
  logic         [             NI-1:0]                      records_pending;
  drain_scope_t                                            revoke;
  drain_scope_t                                            grant;
  drain_req_t                                              apply;
  logic         [             NO-1:0]                      reload;
  logic         [             NO-1:0]                      clear;
  logic         [             NO-1:0]                      flush;
  logic         [             NO-1:0][     NI-1:0]         reinit;
  logic                                                    done;
  logic                                                    abort;
  logic                                                    busy;
  logic                                                    aborted;
  logic         [  DRAIN_COUNT_W-1:0]                      queued;
  logic                                                    resync_pending;
  logic                                                    full;
  recall_t                                                 recall;
  logic         [             NO-1:0]                      share_pending;
  logic                                                    recall_taken;
  logic         [             NO-1:0]                      recall_event;

  rdg_drain dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .group_id_i      (group),
      .phase_i         (phase),
      .aligned_i       (aligned),
      .req_i           (req),
      .crc_error_i     (crc_error),
      .input_enable_i  (input_enable),
      .output_enable_i (output_enable),
      .subport_mode_i  (subport_mode),
      .mc_area_i       (mc_area),
      .drain_time_i    (drain_time),
      .drain_timeout_i (drain_timeout),
      .nonempty_i      (nonempty),
      .fence_i         (fence),
      .uc_idle_i       (uc_idle),
      .grant_busy_i    (grant_busy),
      .records_pending_i(records_pending),
      .recall_i        (recall),
      .share_pending_i (share_pending),
      .recall_taken_o  (recall_taken),
      .recall_o        (recall_event),
      .revoke_o        (revoke),
      .grant_o         (grant),
      .apply_o         (apply),
      .reload_o        (reload),
      .clear_o         (clear),
      .flush_o         (flush),
      .reinit_o        (reinit),
      .done_o          (done),
      .abort_o         (abort),
      .busy_o          (busy),
      .aborted_o       (aborted),
      .queued_o        (queued),
      .resync_pending_o(resync_pending),
      .full_o          (full)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  bit          verbose = 1'b0;
  int unsigned cycles = 0;
  string       test_name;

  // Errors carry the slot and phase, and a run stops once many have piled up
  task automatic fail(string what);
    rdg_unit_check_pkg::fail($sformatf("slot %0d phase %0d: %s", slot, phase_index, what));
    if (rdg_unit_check_pkg::errors > 40) begin
      rdg_unit_check_pkg::report_result();
      $finish;
    end
  endtask

  // Slot counter of the testbench. phase_index is Waiting in a waiting clock, and the
  // boundary is the end of an aligned phase 7 clock.
  int                         slot = 0;
  int                         phase_index = 0;
  bit                         sync;
  bit                         boundary;
  int                         edge_age = Never;
  bit                         edge_seen = 1'b0;
  int                         last_phase = 0;
  bit                         last_boundary = 1'b0;
  logic [NO-1:0]              last_flush = '0;

  // Settings as the register block holds them
  logic [NI-1:0]              cfg_input_enable;
  logic [NO-1:0]              cfg_output_enable;
  logic [NO-1:0]              cfg_mode;
  logic [NO-1:0]              cfg_share_pending;
  int                         cfg_area            [NI];
  int                         cfg_time;
  int                         cfg_timeout;

  // A software request is judged against the settings of the clock before its start
  logic [NI-1:0]              judge_input_enable;
  logic [NO-1:0]              judge_output_enable;
  logic [NO-1:0]              judge_mode;
  logic [NO-1:0]              judge_share_pending;
  logic [NI-1:0][COUNT_W-1:0] judge_area;
  int                         queue_before;

  // Reference model
  typedef struct {
    int op;
    int port;
    int value;
  } request_t;

  localparam int KindNoop = 0;
  localparam int KindDirect = 1;
  localparam int KindDrain = 2;
  localparam int KindRecall = 3;

  // Kinds that take turns on a free sequencer, in this order
  localparam int TurnQueued = 0;
  localparam int TurnHardware = 1;
  localparam int TurnRecall = 2;

  request_t              m_queue             [$];
  bit           [NI-1:0] m_pending;
  bit                    m_run;
  request_t              m_req;
  int                    m_kind;
  bit                    m_row_hit;
  bit                    m_owned;
  int                    m_row;
  int                    m_column;
  bit                    m_cover_row;
  bit                    m_cover_column;
  int                    m_s0;
  int                    m_s1;
  int                    m_timeout;
  int                    m_apply_slot;
  int                    m_abort_slot;
  int                    m_reinit_slot;
  bit                    m_aborted;
  bit                    m_hardware;
  int                    m_next_input;
  int                    m_subport;
  int                    m_last;

  // The recall's turn at a boundary: the kind started there as the next in turn (0 none,
  // 1 queued, 2 hardware), which a recall offered in the next phase 0 takes over and hands
  // back. A queued request goes back to the head of the queue, and a hardware resync back
  // to the pending set with the round-robin pointer as it was.
  bit                    m_offer;
  int                    m_offer_kind;
  request_t              m_offer_req;
  int                    m_offer_input;
  int                    m_offer_pointer;
  bit                    m_hand_back;
  int                    m_boundary_time;
  int                    m_second_slot = -1;
  drain_scope_t          m_second_grant;

  // Row grant held for reinit records: the first end of slot that may release it, and the
  // slot of the row's grant once known
  bit                    m_hold;
  int                    m_hold_from;
  int                    m_row_grant_slot;

  // Counts for the summary, so that a test that exercised nothing fails
  int                    n_done              [5] [3];
  int                    n_abort = 0;
  int                    n_hw = 0;
  int                    n_reinit_fenced = 0;
  int                    n_flush_slots = 0;
  int                    n_hold = 0;
  int                    n_hold_fenced = 0;
  int                    n_hold_slots = 0;
  int                    n_recall = 0;
  int                    n_recall_back_sw = 0;
  int                    n_recall_back_hw = 0;
  int                    n_recall_dropped = 0;
  int                    n_dropped_fallback = 0;
  int                    n_share_only = 0;
  int                    n_turn[3][8];

  function automatic bit owned_port(int port);
    return port / NO == int'(group);
  endfunction

  function automatic bit port_enabled(int port);
    bit enabled;
    enabled = 1'b0;
    if (port < NI) enabled |= judge_input_enable[port];
    if (owned_port(port)) enabled |= judge_output_enable[port%NO];
    return enabled;
  endfunction

  // Judging a request against the settings when it starts. A hardware resync covers its
  // row only.
  task automatic model_start(request_t r, bit hardware);
    int column;
    m_run = 1'b1;
    m_hardware = hardware;
    m_req = r;
    m_row_hit = r.port < NI;
    m_owned = owned_port(r.port);
    m_row = r.port % NI;
    column = r.port % NO;
    m_column = column;
    m_kind = KindNoop;
    m_cover_row = 1'b0;
    m_cover_column = 1'b0;
    case (r.op)
      1: begin
        if (m_owned && (r.value[0] != judge_mode[column] || judge_share_pending[column])) begin
          m_kind = judge_output_enable[column] ? KindDrain : KindDirect;
          m_cover_column = judge_output_enable[column];
        end
      end
      2: begin
        if (m_row_hit && r.value != int'(judge_area[m_row])) begin
          m_kind = judge_input_enable[m_row] ? KindDrain : KindDirect;
          m_cover_row = judge_input_enable[m_row];
        end
      end
      3: begin
        if (r.value[0] == 1'b0 && port_enabled(r.port)) begin
          m_kind = KindDrain;
          m_cover_row = m_row_hit;
          m_cover_column = m_owned;
        end else if (r.value[0] == 1'b1 && !port_enabled(r.port)) begin
          m_kind = KindDirect;
        end
      end
      4: begin
        if (m_row_hit || m_owned) begin
          m_kind = KindDrain;
          m_cover_row = m_row_hit;
          m_cover_column = m_owned && !hardware;
        end
      end
      default: m_kind = KindNoop;
    endcase
    // Both times as the registers hold them in the boundary clock of the start. A DRAIN_TIME
    // of 0 acts as 1.
    m_s0 = slot + 1;
    m_s1 = m_s0 + ((drain_time == 0) ? 1 : int'(drain_time));
    m_timeout = int'(drain_timeout);
    m_apply_slot = -1;
    m_abort_slot = -1;
    m_reinit_slot = -1;
    m_hold = 1'b0;
    m_row_grant_slot = -1;
    if (m_kind == KindDrain && r.op == 4) m_apply_slot = m_s1;
    if (m_kind == KindDrain && r.op == 1 && r.value[0] == judge_mode[column]) n_share_only++;
    if (verbose)
      $display(
          "slot %0d: start op %0d port %0d value %0d kind %0d%s",
          m_s0,
          r.op,
          r.port,
          r.value,
          m_kind,
          hardware ? " (hardware)" : ""
      );
  endtask

  function automatic bit two_grants();
    return m_cover_row && m_cover_column;
  endfunction

  // A disable that applies leaves nothing live, so its output grant does not hold it up
  function automatic bit second_counts();
    return two_grants() && !(m_req.op == 3 && m_apply_slot >= 0);
  endfunction

  function automatic int grant_slot();
    return (m_apply_slot >= 0) ? m_apply_slot : m_abort_slot;
  endfunction

  // Slot of the first grant set: the row's, which may be held, or the output's alone
  function automatic int first_grant_slot();
    if (m_hold) return -1;
    if (m_row_grant_slot >= 0) return m_row_grant_slot;
    return grant_slot();
  endfunction

  function automatic bit row_fenced(int row);
    for (int o = 0; o < NO; o++) if (fence[o][row]) return 1'b1;
    return 1'b0;
  endfunction

  // Step 3: covered queues empty or fenced, and the unicast areas idle for a mode change
  function automatic bit check_passes();
    bit pass;
    pass = 1'b1;
    for (int o = 0; o < NO; o++) begin
      for (int i = 0; i < NI; i++) begin
        bit in_row;
        bit in_column;
        in_row = m_cover_row && i == m_row;
        in_column = m_cover_column && o == m_column;
        if ((in_row || in_column) && !fence[o][i]) begin
          for (int q = 0; q < NQ; q++) begin
            if (nonempty[o][i][q] && (m_req.op != 1 || q < UC_QUEUES)) pass = 1'b0;
          end
        end
      end
    end
    if (m_req.op == 1 && !uc_idle[m_column]) pass = 1'b0;
    return pass;
  endfunction

  // Expected records of the current clock
  drain_scope_t                  e_revoke;
  drain_scope_t                  e_grant;
  drain_req_t                    e_apply;
  logic         [NO-1:0]         e_reload;
  logic         [NO-1:0]         e_clear;
  logic         [NO-1:0]         e_flush;
  logic         [NO-1:0][NI-1:0] e_reinit;
  logic                          e_done;
  logic                          e_finish;
  logic                          e_abort;
  logic                          e_recall_taken;
  logic         [NO-1:0]         e_recall_event;

  function automatic drain_scope_t scope(bit row_scope);
    drain_scope_t s;
    s = '0;
    s.valid = 1'b1;
    s.scope = row_scope ? SCOPE_INPUT : SCOPE_OUTPUT;
    s.row = INPUT_W'(m_row);
    s.output_index = OUTPUT_W'(m_column);
    return s;
  endfunction

  function automatic drain_scope_t domain_scope();
    drain_scope_t s;
    s = '0;
    s.valid = 1'b1;
    s.scope = SCOPE_DOMAIN;
    s.row = INPUT_W'(m_row);
    s.output_index = OUTPUT_W'(m_column);
    s.subport = SUBPORT_W'(m_subport);
    return s;
  endfunction

  // A recall offered in the phase 0 clock after a boundary that gave the recall its turn
  // starts there, as the control record of that slot
  task automatic model_recall();
    m_hand_back = 1'b0;
    if (!(aligned && phase_index == 0 && m_offer)) return;
    m_offer = 1'b0;
    if (!recall.valid) begin
      n_recall_dropped++;
      if (m_offer_kind != 0) n_dropped_fallback++;
      return;
    end
    m_hand_back = m_offer_kind != 0;
    if (m_offer_kind == 1) n_recall_back_sw++;
    if (m_offer_kind == 2) n_recall_back_hw++;
    m_run = 1'b1;
    m_kind = KindRecall;
    m_hardware = 1'b0;
    m_last = TurnRecall;
    m_req.op = 0;
    m_req.port = 0;
    m_req.value = 0;
    m_row = int'(recall.row);
    m_column = int'(recall.output_index);
    m_subport = int'(recall.subport);
    m_cover_row = 1'b0;
    m_cover_column = 1'b0;
    m_s0 = slot;
    m_s1 = m_s0 + ((m_boundary_time == 0) ? 1 : m_boundary_time);
    m_apply_slot = m_s1;
    m_abort_slot = -1;
    m_reinit_slot = -1;
    m_hold = 1'b0;
    m_row_grant_slot = -1;
    e_recall_taken = 1'b1;
    e_recall_event[m_column] = 1'b1;
    n_recall++;
    if (verbose) $display("slot %0d: recall (%0d, %0d, %0d)", slot, m_row, m_column, m_subport);
  endtask

  task automatic model_expect();
    int g;
    e_revoke = '0;
    e_grant  = '0;
    e_apply  = '0;
    e_reload = '0;
    e_clear  = '0;
    e_flush  = '0;
    e_reinit = '0;
    e_done   = 1'b0;
    e_finish = 1'b0;
    e_abort  = 1'b0;
    e_recall_taken = 1'b0;
    e_recall_event = '0;
    model_recall();
    if (!aligned) return;
    if (phase_index == 0 && slot == m_second_slot) e_grant = m_second_grant;
    if (!m_run) return;
    g = first_grant_slot();
    if (m_kind == KindRecall) begin
      if (phase_index == 0 && slot == m_s0) e_revoke = domain_scope();
      if (phase_index == 0 && slot == m_apply_slot) e_grant = domain_scope();
    end else if (m_kind == KindDrain) begin
      if (phase_index == 0 && slot == m_s0) e_revoke = scope(m_cover_row);
      if (phase_index == 0 && slot == m_s0 + 1 && two_grants()) e_revoke = scope(1'b0);
      if (phase_index == 0 && g >= 0 && slot == g) e_grant = scope(m_cover_row);
      if (phase_index == 0 && slot == m_apply_slot && m_req.op != 4) begin
        e_apply.valid = 1'b1;
        e_apply.op = drain_op_e'(m_req.op);
        e_apply.port = PORT_W'(m_req.port);
        e_apply.value = 8'(m_req.value);
      end
      if (phase_index == 0 && slot == m_apply_slot && m_req.op == 1) e_reload[m_column] = 1'b1;
      if (phase_index == 0 && slot == m_apply_slot && (m_req.op == 1 || m_req.op == 3) &&
          m_cover_column) begin
        e_clear[m_column] = 1'b1;
      end
      if (phase_index == 0 && slot == m_abort_slot) e_abort = 1'b1;
      if (phase_index == 0 && m_hold && slot >= grant_slot()) n_hold_slots++;
      if (m_req.op == 3 && m_cover_column && slot >= m_s1 &&
          (m_apply_slot < 0 || slot < m_apply_slot) && (m_abort_slot < 0 || slot < m_abort_slot)) begin
        e_flush[m_column] = 1'b1;
      end
      // Once, in the first phase 7 clock of slot A
      if (phase_index == 7 && slot == m_apply_slot && m_reinit_slot != slot) begin
        for (int o = 0; o < NO; o++) begin
          for (int i = 0; i < NI; i++) begin
            bit covered;
            covered = (m_cover_row && i == m_row) || (m_cover_column && o == m_column);
            e_reinit[o][i] = covered && (m_req.op == 2 || m_req.op == 3 || fence[o][i]);
          end
        end
      end
    end else begin
      if (phase_index == 0 && slot == m_s0 && m_kind == KindDirect) begin
        e_apply.valid = 1'b1;
        e_apply.op = drain_op_e'(m_req.op);
        e_apply.port = PORT_W'(m_req.port);
        e_apply.value = 8'(m_req.value);
        if ((m_req.op == 1 || m_req.op == 3) && m_owned) e_clear[m_column] = 1'b1;
      end
    end
    // A recall finishes as a resync of one domain, but sets no done
    e_finish = boundary && done_due();
    e_done = e_finish && m_kind != KindRecall;
  endtask

  // The running request finishes at the next boundary
  function automatic bit done_due();
    int g;
    if (!m_run) return 1'b0;
    if (m_kind != KindDrain && m_kind != KindRecall) return slot == m_s0;
    g = first_grant_slot();
    return g >= 0 && slot >= g + (second_counts() ? 1 : 0) && !grant_busy;
  endfunction

  function automatic bit scope_equal(drain_scope_t seen, drain_scope_t expected);
    if (seen.valid != expected.valid) return 1'b0;
    if (!expected.valid) return 1'b1;
    if (seen.scope != expected.scope) return 1'b0;
    if (expected.scope == SCOPE_INPUT) return seen.row == expected.row;
    if (expected.scope == SCOPE_DOMAIN) begin
      return seen.row == expected.row && seen.output_index == expected.output_index &&
          seen.subport == expected.subport;
    end
    return seen.output_index == expected.output_index;
  endfunction

  task automatic compare();
    if (!scope_equal(revoke, e_revoke)) fail($sformatf("revoke %p, expected %p", revoke, e_revoke));
    if (!scope_equal(grant, e_grant)) fail($sformatf("grant %p, expected %p", grant, e_grant));
    if (apply.valid != e_apply.valid || (e_apply.valid && apply != e_apply)) begin
      fail($sformatf("apply %p, expected %p", apply, e_apply));
    end
    if (reload !== e_reload) fail($sformatf("reload %b, expected %b", reload, e_reload));
    if (clear !== e_clear) fail($sformatf("clear %b, expected %b", clear, e_clear));
    if (flush !== e_flush) fail($sformatf("flush %b, expected %b", flush, e_flush));
    if (reinit !== e_reinit) fail($sformatf("reinit %h, expected %h", reinit, e_reinit));
    if (done !== e_done) fail($sformatf("done %b, expected %b", done, e_done));
    if (abort !== e_abort) fail($sformatf("abort %b, expected %b", abort, e_abort));
    if (busy !== m_run) fail($sformatf("busy %b, expected %b", busy, m_run));
    if (aborted !== m_aborted) fail($sformatf("aborted %b, expected %b", aborted, m_aborted));
    if (int'(queued) != m_queue.size()) begin
      fail($sformatf("queued %0d, expected %0d", queued, m_queue.size()));
    end
    if (full !== (m_queue.size() >= DRAIN_QUEUE_DEPTH)) fail($sformatf("full %b", full));
    if (recall_taken !== e_recall_taken) begin
      fail($sformatf("recall_taken %b, expected %b", recall_taken, e_recall_taken));
    end
    if (recall_event !== e_recall_event) begin
      fail($sformatf("recall %b, expected %b", recall_event, e_recall_event));
    end
    if (resync_pending !== (m_pending != '0)) fail($sformatf("pending %b", resync_pending));

    // Phase 0 records only in an aligned phase 0 clock, never in a waiting clock, and flush
    // changes only at a boundary
    if ((revoke.valid || grant.valid || apply.valid || reload != '0 || clear != '0 || abort) &&
        !(phase_index == 0 && aligned)) begin
      fail("a phase 0 record outside an aligned phase 0 clock");
    end
    if (flush !== last_flush && !last_boundary) fail("flush changed away from a boundary");
    if (reinit != '0 && phase_index != 7) fail("reinit outside a phase 7 clock");
    if (apply.valid) n_apply_seen++;
    if (abort) abort_seen_slot = slot;
    if (e_flush != '0 && phase_index == 0) n_flush_slots++;
    if (e_reinit != '0 && (m_req.op == 1 || m_req.op == 4) && (e_reinit & fence) != '0)
      n_reinit_fenced++;
  endtask

  // Model step at the end of the clock, on the inputs of the clock
  task automatic model_step();
    bit [NI-1:0] suppress;
    bit [NI-1:0] candidates;
    bit          finished;
    queue_before = m_queue.size();
    if (req.valid) begin
      request_t r;
      r.op = int'(req.op);
      r.port = int'(req.port);
      r.value = int'(req.value);
      m_queue.push_back(r);
    end
    if (!aligned) return;

    // The request that a recall took the slot from waits again
    if (m_hand_back) begin
      if (m_offer_kind == 1) m_queue.push_front(m_offer_req);
      if (m_offer_kind == 2) begin
        m_pending[m_offer_input] = 1'b1;
        m_next_input = m_offer_pointer;
      end
      m_hand_back = 1'b0;
    end

    // Register block: the applied setting is live from the next clock, and a mode apply
    // moves SHARE to SHARE_LIVE
    if (e_apply.valid) begin
      case (int'(e_apply.op))
        1: begin
          cfg_mode[e_apply.port%NO] = e_apply.value[0];
          cfg_share_pending[e_apply.port%NO] = 1'b0;
        end
        2: cfg_area[e_apply.port] = int'(e_apply.value);
        3: begin
          if (e_apply.port < NI) cfg_input_enable[e_apply.port] = e_apply.value[0];
          if (owned_port(int'(e_apply.port))) cfg_output_enable[e_apply.port%NO] = e_apply.value[0];
        end
        default: ;
      endcase
    end

    // The second grant of a resync is noted in slot A, since the output grant of a disable
    // that finished in the slot before S0 is still due in S0
    if (phase_index == 0 && m_run && m_kind == KindDrain && m_req.op == 4 && slot == m_apply_slot &&
        two_grants() && !m_hold && m_row_grant_slot < 0) begin
      m_second_slot  = m_apply_slot + 1;
      m_second_grant = scope(1'b0);
    end

    if (phase_index == 0 && m_run && m_kind == KindDrain && m_req.op != 4 &&
        m_apply_slot < 0 && m_abort_slot < 0 && slot >= m_s1) begin
      if (check_passes()) begin
        m_apply_slot = slot + 2;
        if (two_grants()) begin
          m_second_slot  = m_apply_slot + 1;
          m_second_grant = scope(1'b0);
        end
      end
    end

    if (phase_index == 7 && m_run && m_kind == KindDrain && slot == m_apply_slot) begin
      m_reinit_slot = slot;
    end

    // CRC errors wait in the pending set for the boundary
    suppress = '0;
    if (m_run && m_hardware) suppress[m_row] = 1'b1;
    candidates = m_pending | (crc_error & ~suppress);
    if (!boundary) begin
      m_pending = candidates;
      return;
    end

    // Row grant hold, decided at the end of the slot before the grant. The reinit of slot A
    // is seen as pending from the end of slot A + 1 on, so a fenced row looks first then.
    if (m_run && m_kind == KindDrain && m_hold && slot >= m_hold_from && !records_pending[m_row])
    begin
      m_hold = 1'b0;
      m_row_grant_slot = slot + 1;
      if (two_grants()) begin
        m_second_slot  = slot + 2;
        m_second_grant = scope(1'b0);
      end
    end
    if (m_run && m_kind == KindDrain && m_cover_row && grant_slot() == slot + 1 && !m_hold &&
        m_row_grant_slot < 0 && !(m_req.op == 3 && m_apply_slot >= 0)) begin
      bit fenced;
      fenced = m_apply_slot >= 0 && row_fenced(m_row);
      if (records_pending[m_row] || fenced) begin
        m_hold = 1'b1;
        m_hold_from = fenced ? slot + 2 : slot + 1;
        n_hold++;
        if (fenced) n_hold_fenced++;
        if (m_second_slot > slot) m_second_slot = -1;
      end
    end

    finished = e_finish;
    if (finished) begin
      if (m_kind != KindRecall) begin
        m_aborted = m_abort_slot >= 0;
        n_done[m_req.op][m_kind]++;
      end
      m_run = 1'b0;
    end
    m_pending = candidates;
    m_boundary_time = int'(drain_time);
    // Turns go queued request, hardware resync, recall, from the kind served last. The
    // recall is known only at the next phase 0, so when its turn comes before the kind we
    // start here, it is offered then. The oldest request is judged one clock ahead, so one
    // that arrives in this clock waits for the next slot.
    m_offer = 1'b0;
    if (!m_run) begin
      bit hw_waiting;
      bit sw_waiting;
      int first;
      hw_waiting = candidates != '0;
      sw_waiting = queue_before > 0;
      n_turn[m_last][{1'b0, hw_waiting, sw_waiting}]++;
      case (m_last)
        TurnQueued: begin
          first = hw_waiting ? 2 : sw_waiting ? 1 : 0;
          m_offer = !hw_waiting;
        end
        TurnHardware: begin
          first = sw_waiting ? 1 : hw_waiting ? 2 : 0;
          m_offer = 1'b1;
        end
        default: begin
          first = sw_waiting ? 1 : hw_waiting ? 2 : 0;
          m_offer = !sw_waiting && !hw_waiting;
        end
      endcase
      m_offer_kind = first;
      if (first == 2) begin
        request_t r;
        int input_index;
        input_index = m_next_input;
        m_offer_pointer = m_next_input;
        while (!candidates[input_index]) input_index = (input_index + 1) % NI;
        m_pending[input_index] = 1'b0;
        m_next_input = (input_index + 1) % NI;
        m_offer_input = input_index;
        r.op = 4;
        r.port = input_index;
        r.value = 0;
        model_start(r, 1'b1);
        m_last = TurnHardware;
        n_hw++;
      end else if (first == 1) begin
        m_offer_req = m_queue.pop_front();
        model_start(m_offer_req, 1'b0);
        m_last = TurnQueued;
      end
    end
    if (m_run && m_kind == KindDrain && m_req.op != 4 && m_apply_slot < 0 &&
        m_abort_slot < 0 && slot + 1 == m_s1 + m_timeout) begin
      m_abort_slot = slot + 1;
      n_abort++;
      if (m_cover_row && records_pending[m_row]) begin
        m_hold = 1'b1;
        m_hold_from = slot + 1;
        n_hold++;
      end else if (two_grants()) begin
        m_second_slot  = m_abort_slot + 1;
        m_second_grant = scope(1'b0);
      end
    end
  endtask

  // Grant walker of the ingress credit manager: each grant set gives a few grants, one per
  // slot from the next slot; an enable keeps it busy for a while as well.
  int grants_ready = 0;
  int grants_new = 0;
  int enable_wait = 0;
  int max_grants = 3;

  task automatic walker_step();
    if (!aligned) return;
    if (grant.valid && phase_index == 0) begin
      grants_new += (grant.scope == SCOPE_DOMAIN) ? 1 : $urandom_range(max_grants, 0);
    end
    if (apply.valid && apply.op == DRAIN_ENABLE && apply.value[0]) begin
      enable_wait = $urandom_range(4, 0);
    end
    if (phase_index == 4 && grants_ready > 0) grants_ready--;
    if (phase_index == 7) begin
      grants_ready += grants_new;
      grants_new = 0;
      if (enable_wait > 0) enable_wait--;
    end
  endtask

  // Reinit records of the multicast address manager: a reinit of a fenced crosspoint at
  // phase 7 of slot A leaves records of its row pending from the end of slot A + 1 for a
  // few slots, and rows can also have records left from earlier reinits.
  int pending_from[NI];
  int pending_until[NI];
  int max_records = 5;

  task automatic drive_records();
    for (int i = 0; i < NI; i++) begin
      records_pending[i] = slot >= pending_from[i] && slot < pending_until[i];
    end
  endtask

  task automatic note_reinit_records();
    if (phase_index != 7 || !aligned) return;
    for (int i = 0; i < NI; i++) begin
      bit fenced;
      fenced = 1'b0;
      for (int o = 0; o < NO; o++) if (reinit[o][i] && fence[o][i]) fenced = 1'b1;
      if (fenced) begin
        int last;
        last = slot + 1 + $urandom_range(max_records, 0);
        if (!records_pending[i]) pending_from[i] = slot + 1;
        if (last > pending_until[i]) pending_until[i] = last;
      end
    end
  endtask

  task automatic old_records(int row, int slots);
    pending_from[row]  = slot;
    pending_until[row] = slot + slots;
  endtask

  // Queue flags: busy locations that clear at a given slot
  typedef struct {
    int o;
    int i;
    int q;
    int clear_slot;
  } busy_t;

  busy_t busy_list[$];

  task automatic add_busy(int o, int i, int q, int clear_slot);
    busy_t b;
    b.o = o;
    b.i = i;
    b.q = q;
    b.clear_slot = clear_slot;
    busy_list.push_back(b);
  endtask

  task automatic drive_flags();
    nonempty = '0;
    foreach (busy_list[k]) begin
      if (busy_list[k].clear_slot > slot)
        nonempty[busy_list[k].o][busy_list[k].i][busy_list[k].q] = 1'b1;
    end
  endtask

  // Start order seen on the revokes of the DUT. Every request of the order test covers a
  // row, so its row revoke in S0 marks its start, and the rows of hw_rows are left to
  // hardware resyncs.
  bit            watch_order = 1'b0;
  logic [NI-1:0] hw_rows;
  int            hw_since_sw;
  int            hw_starts;
  int            sw_starts;
  int            hw_served          [NI];

  task automatic order_watch();
    int row;
    if (!watch_order || phase_index != 0 || !revoke.valid || revoke.scope != SCOPE_INPUT) return;
    row = int'(revoke.row);
    if (!hw_rows[row]) begin
      sw_starts++;
      hw_since_sw = 0;
      return;
    end
    hw_starts++;
    hw_served[row]++;
    hw_since_sw++;
    if (hw_since_sw > 1 && m_queue.size() > 0) begin
      fail($sformatf(
           "resync of input %0d is the second in a row while %0d requests wait", row, m_queue.size()
           ));
    end
  endtask

  // Recall offers of the queue manager: valid only in phase 0, at a given rate or on demand,
  // and with junk in the other phases when asked for
  int recall_percent = 0;
  bit recall_junk = 1'b0;
  bit recall_next = 1'b0;
  int recall_grant_slot = -1;

  task automatic drive_recall();
    recall = '0;
    if (aligned && phase_index == 0) begin
      recall.valid = recall_next || $urandom_range(99, 0) < recall_percent;
      recall_next = 1'b0;
    end else if (recall_junk) begin
      recall.valid = $urandom_range(1, 0);
    end
    if (recall.valid || recall_junk) begin
      recall.row = INPUT_W'($urandom_range(NI - 1, 0));
      recall.output_index = OUTPUT_W'($urandom_range(NO - 1, 0));
      recall.subport = SUBPORT_W'($urandom_range(NUM_SUBPORTS - 1, 0));
    end
  endtask

  // Start order on the revokes: a recall revokes one domain, a hardware resync a row of
  // hw_rows and a queued request any other row
  bit watch_turns = 1'b0;
  int last_start = -1;
  int n_turn_checked = 0;

  task automatic turn_watch();
    int kind;
    if (phase_index != 0 || !revoke.valid) return;
    if (revoke.scope == SCOPE_DOMAIN) begin
      kind = TurnRecall;
    end else if (revoke.scope == SCOPE_INPUT) begin
      kind = hw_rows[revoke.row] ? TurnHardware : TurnQueued;
    end else begin
      return;
    end
    if (watch_turns && last_start >= 0) begin
      if (kind != (last_start + 1) % 3) begin
        fail($sformatf("start of kind %0d after kind %0d while all three wait", kind, last_start));
      end
      n_turn_checked++;
    end
    last_start = kind;
  endtask

  task automatic grant_watch();
    if (phase_index == 0 && grant.valid && grant.scope == SCOPE_DOMAIN) recall_grant_slot = slot;
  endtask

  // Slot timer
  // A rising edge of the strobe puts phase 0 eight clocks after it. The running slot goes on
  // to its phase 7 and then waits with no phase active. The first edge after reset aligns
  // from the phase 0 that it places. Edges closer than eight clocks stop the slots.
  bit strobe_next = 1'b0;
  bit edge_storm = 1'b0;
  int storm_gap = 1;
  int strobe_percent[SLOT_CYCLES] = '{default: 0};
  int wait_strobe_percent = 0;

  // Aborts are few, so the phase 7 clock before one takes a strobe every other time
  function automatic bit abort_next();
    return m_run && m_kind == KindDrain && m_req.op != 4 && m_apply_slot < 0 &&
        m_abort_slot < 0 && slot >= m_s1 && slot + 1 == m_s1 + m_timeout;
  endfunction

  function automatic bit strobe_due();
    if (strobe_next) return 1'b1;
    if (!aligned) return 1'b0;
    if (edge_storm && edge_age >= storm_gap) begin
      storm_gap = $urandom_range(SLOT_CYCLES - 1, 1);
      return 1'b1;
    end
    if (phase_index == Waiting) return $urandom_range(99, 0) < wait_strobe_percent;
    if (strobe_percent[7] > 0 && phase_index == 7 && abort_next()) return $urandom_range(1, 0);
    return $urandom_range(99, 0) < strobe_percent[phase_index];
  endfunction

  task automatic align();
    strobe_next = 1'b1;
    clock();
  endtask

  // Stretched slots by what waits across them, so that the strobe test can show its reach.
  // A stretch is noted in its first waiting clock, where the model already names the next
  // slot.
  int n_edge_out = 0;
  int n_edge_wait = 0;
  int n_edge_slot_a = 0;
  int n_wait_clocks = 0;
  int n_stretch = 0;
  int n_stretch_row = 0;
  int n_wait_start = 0;
  int n_wait_revoke = 0;
  int n_wait_flush = 0;
  int n_wait_apply = 0;
  int n_wait_reinit = 0;
  int n_wait_abort = 0;
  int n_wait_grant = 0;
  int n_wait_done = 0;
  int n_wait_crc = 0;
  int n_apply_seen = 0;
  int n_sample_cases = 0;
  int abort_seen_slot = -1;
  bit began_after_wait = 1'b0;
  bit last_done = 1'b0;
  bit last_reinit = 1'b0;
  bit last_crc = 1'b0;
  logic [NO-1:0] last_e_flush = '0;

  task automatic stretch_note();
    int g;
    if (!aligned) return;
    if (sync && phase_index == Waiting) n_edge_wait++;
    if (sync && phase_index != 0 && phase_index != Waiting) begin
      n_edge_out++;
      if (phase_index < 7 && m_run && m_kind == KindDrain && slot == m_apply_slot) n_edge_slot_a++;
    end
    if (phase_index == 0) began_after_wait = last_phase == Waiting;
    if (phase_index != Waiting) return;
    n_wait_clocks++;
    if (phase != '0) fail($sformatf("phase %b in a waiting clock", phase));
    if (last_phase != 7) return;
    n_stretch++;
    if (began_after_wait) n_stretch_row++;
    if (last_done) n_wait_done++;
    if (last_reinit) n_wait_reinit++;
    if (last_crc) n_wait_crc++;
    if (e_flush !== last_e_flush) n_wait_flush++;
    if (!m_run) return;
    if (slot == m_s0) n_wait_start++;
    if (m_kind != KindDrain) return;
    g = first_grant_slot();
    if (slot == m_s0 || (slot == m_s0 + 1 && two_grants())) n_wait_revoke++;
    if (slot == m_apply_slot) n_wait_apply++;
    if (slot == m_abort_slot) n_wait_abort++;
    if ((g >= 0 && slot == g) || slot == m_second_slot) n_wait_grant++;
  endtask

  // Clock loop
  drain_req_t next_req;
  logic [NI-1:0] next_crc;
  logic [NI-1:0] crc_every_slot;
  bit last_req;

  task automatic drive_settings();
    input_enable  = cfg_input_enable;
    output_enable = cfg_output_enable;
    subport_mode  = cfg_mode;
    share_pending = cfg_share_pending;
    for (int i = 0; i < NI; i++) mc_area[i] = COUNT_W'(cfg_area[i]);
    drain_time = TimeW'(cfg_time);
    drain_timeout = DRAIN_TIMEOUT_W'(cfg_timeout);
  endtask

  task automatic clock();
    @(posedge clk);
    #0.2;
    cycles++;
    if (cycles > MaxCycles) begin
      fail($sformatf("watchdog: %0d cycles", cycles));
      rdg_unit_check_pkg::report_result();
      $finish;
    end
    phase = rdg_unit_check_pkg::phase_onehot(phase_index);
    if (phase_index == 0 && edge_seen) aligned = 1'b1;
    sync = strobe_due();
    strobe_next = 1'b0;
    boundary = aligned && phase_index == 7;
    judge_input_enable = input_enable;
    judge_output_enable = output_enable;
    judge_mode = subport_mode;
    judge_share_pending = share_pending;
    judge_area = mc_area;
    drive_settings();
    req = next_req;
    next_req = '0;
    // The header receiver evaluates in phase 6, so its errors show in phase 7
    crc_error = (phase_index == 7) ? next_crc | crc_every_slot : '0;
    if (phase_index == 7) next_crc = '0;
    if (phase_index == 1) drive_flags();
    for (int o = 0; o < NO; o++) uc_idle[o] = slot >= idle_from[o];
    grant_busy = grants_ready + grants_new > 0 || enable_wait > 0;
    drive_records();
    drive_recall();
    #0.2;
    model_expect();
    compare();
    stretch_note();
    order_watch();
    turn_watch();
    grant_watch();
    note_reinit_records();
    model_step();
    walker_step();
    last_phase = phase_index;
    last_boundary = boundary;
    last_flush = flush;
    last_e_flush = e_flush;
    last_done = done;
    last_reinit = reinit != '0;
    last_crc = crc_error != '0;
    if (boundary) slot++;

    // Next phase: phase 0 comes eight clocks after the last edge
    if (sync) begin
      edge_age = 0;
      edge_seen = 1'b1;
    end
    if (edge_age < Never) edge_age++;
    if (phase_index < SLOT_CYCLES - 1) phase_index++;
    else phase_index = (edge_age >= SLOT_CYCLES) ? 0 : Waiting;
  endtask

  // A request as the register block sends it: one clock, never into a full queue, and
  // at least two clocks apart
  task automatic write_request(int op, int port, int value);
    drain_req_t r;
    while (m_queue.size() >= DRAIN_QUEUE_DEPTH || full) clock();
    r.valid = 1'b1;
    r.op = drain_op_e'(op);
    r.port = PORT_W'(port);
    r.value = 8'(value);
    next_req = r;
    clock();
    clock();
  endtask

  // Slots as phase 7 clocks, aligned or not
  task automatic wait_slots(int n);
    repeat (n) begin
      do clock(); while (last_phase != SLOT_CYCLES - 1);
    end
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((m_run || m_queue.size() > 0 || m_pending != '0 || next_crc != '0 || crc_every_slot != '0) &&
           guard < 200000) begin
      clock();
      guard++;
    end
    if (guard >= 200000) fail("the sequencer did not go idle");
    wait_slots(2);
  endtask

  task automatic raise_crc(int row);
    while (phase_index == 7) clock();
    next_crc[row] = 1'b1;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    aligned = 1'b0;
    boundary = 1'b0;
    sync = 1'b0;
    strobe_next = 1'b0;
    edge_age = Never;
    edge_seen = 1'b0;
    last_boundary = 1'b0;
    last_flush = '0;
    last_phase = 0;
    phase_index = 0;
    phase = SLOT_CYCLES'(1);
    next_req = '0;
    req = '0;
    next_crc = '0;
    crc_every_slot = '0;
    crc_error = '0;
    m_queue.delete();
    m_pending = '0;
    m_next_input = 0;
    m_run = 1'b0;
    m_hardware = 1'b0;
    m_last = TurnQueued;
    m_offer = 1'b0;
    m_hand_back = 1'b0;
    m_aborted = 1'b0;
    m_second_slot = -1;
    grants_ready = 0;
    grants_new = 0;
    enable_wait = 0;
    foreach (pending_from[i]) pending_from[i] = 0;
    foreach (pending_until[i]) pending_until[i] = 0;
    records_pending = '0;
    m_hold = 1'b0;
    m_row_grant_slot = -1;
    cfg_input_enable = '0;
    cfg_output_enable = '0;
    cfg_mode = '0;
    cfg_share_pending = '0;
    foreach (cfg_area[i]) cfg_area[i] = 0;
    recall = '0;
    drive_settings();
  endtask

  // Settings for a test: most ports enabled, a few areas and modes set
  task automatic set_enables(int percent);
    for (int i = 0; i < NI; i++) cfg_input_enable[i] = $urandom_range(99, 0) < percent;
    for (int o = 0; o < NO; o++) cfg_output_enable[o] = $urandom_range(99, 0) < percent;
    for (int i = 0; i < NI; i++) cfg_area[i] = $urandom_range(MC_AREA_MAX, 0);
    for (int o = 0; o < NO; o++) cfg_mode[o] = $urandom_range(1, 0);
  endtask

  function automatic int own_port(int o);
    return int'(group) * NO + o;
  endfunction

  // Busy queues in the set that a request covers, clearing over the slots after its wait
  task automatic fill_covered(int op, int port, int spread, bit forever_busy);
    int start;
    start = slot + cfg_time + 1;
    repeat ($urandom_range(
        6, 1
    )) begin
      int o;
      int i;
      int q;
      int clear_slot;
      clear_slot = forever_busy ? Never : start + $urandom_range(spread, 0);
      q = $urandom_range(NQ - 1, 0);
      if ((op == 1 || (op != 2 && $urandom_range(1, 0) == 1)) && owned_port(port)) begin
        o = port % NO;
        i = $urandom_range(NI - 1, 0);
        if (op == 1) q = $urandom_range(UC_QUEUES - 1, 0);
      end else begin
        o = $urandom_range(NO - 1, 0);
        i = port % NI;
      end
      add_busy(o, i, q, clear_slot);
    end
    // Queues outside the set, and multicast queues of the column for a mode change
    repeat (4) begin
      add_busy($urandom_range(NO - 1, 0), $urandom_range(NI - 1, 0), $urandom_range(NQ - 1, 0),
               slot + $urandom_range(4 * spread + 8, 0));
    end
    if (op == 1 && owned_port(port)) begin
      add_busy(port % NO, $urandom_range(NI - 1, 0), UC_QUEUES + $urandom_range(MC_QUEUES - 1, 0),
               Never);
    end
  endtask

  // The unicast areas of an output are idle from a given slot on
  int idle_from[NO];

  task automatic uc_idle_after(int o, int slots);
    idle_from[o] = slot + slots;
  endtask

  // Tests
  task automatic test_operations();
    for (int round = 0; round < 12; round++) begin
      int o;
      int port;
      set_enables(100);
      cfg_time = $urandom_range(6, 2);
      cfg_timeout = 40;
      o = $urandom_range(NO - 1, 0);
      port = own_port(o);
      fill_covered(1, port, 6, 1'b0);
      uc_idle_after(o, cfg_time + $urandom_range(10, 0));
      write_request(1, port, !cfg_mode[o]);
      wait_idle();
      fill_covered(2, port % NI, 6, 1'b0);
      write_request(2, port % NI, (cfg_area[port%NI] + 1) % (MC_AREA_MAX + 1));
      wait_idle();
      port = $urandom_range(NUM_PORTS - 1, 0);
      fill_covered(3, port, 6, 1'b0);
      write_request(3, port, 0);
      wait_idle();
      port = own_port($urandom_range(NO - 1, 0));
      fill_covered(3, port, 6, 1'b0);
      write_request(3, port, 0);
      wait_idle();
      write_request(4, $urandom_range(NUM_PORTS - 1, 0), $urandom_range(255, 0));
      wait_idle();
      busy_list.delete();
    end
  endtask

  task automatic test_noop_direct();
    int o;
    set_enables(100);
    cfg_time = 3;
    cfg_timeout = 10;
    o = $urandom_range(NO - 1, 0);
    write_request(1, own_port(o), cfg_mode[o]);
    write_request(1, (own_port(o) + NO) % NUM_PORTS, 1);
    write_request(2, 1, cfg_area[1]);
    write_request(3, own_port(o), 1);
    wait_idle();
    cfg_output_enable[o] = 1'b0;
    if (own_port(o) < NI) cfg_input_enable[own_port(o)] = 1'b0;
    cfg_input_enable[2] = 1'b0;
    write_request(3, own_port(o), 0);
    write_request(1, own_port(o), !cfg_mode[o]);
    write_request(2, 2, (cfg_area[2] + 3) % (MC_AREA_MAX + 1));
    write_request(3, own_port(o), 1);
    write_request(3, own_port(o), 1);
    wait_idle();
    if (NUM_PORTS > NI) begin
      write_request(2, NI, 1);
      write_request(4, NUM_PORTS - 1, 0);
      wait_idle();
    end
  endtask

  task automatic test_queue();
    set_enables(100);
    cfg_time = 30;
    cfg_timeout = 5;
    for (int k = 0; k < DRAIN_QUEUE_DEPTH + 4; k++) begin
      write_request(4, $urandom_range(NI - 1, 0), 0);
      if (k == DRAIN_QUEUE_DEPTH + 1 && !full) fail("queue not full");
    end
    wait_idle();
    // Back to back: several requests in one slot start in consecutive slots
    cfg_time = 2;
    for (int k = 0; k < 3; k++) write_request(2, k, (cfg_area[k] + 1) % (MC_AREA_MAX + 1));
    write_request(2, 0, (cfg_area[0] + 1) % (MC_AREA_MAX + 1));
    write_request(2, 0, (cfg_area[0] + 1) % (MC_AREA_MAX + 1));
    write_request(1, own_port(0), !cfg_mode[0]);
    write_request(1, own_port(0), !cfg_mode[0]);
    wait_idle();
  endtask

  task automatic test_crc();
    set_enables(100);
    cfg_time = 6;
    cfg_timeout = 20;
    write_request(2, 3, (cfg_area[3] + 1) % (MC_AREA_MAX + 1));
    raise_crc(5);
    clock();
    raise_crc(2);
    wait_slots(2);
    raise_crc(5);
    wait_slots(cfg_time + 2);
    raise_crc(2);
    raise_crc(NI - 1);
    wait_slots(1);
    raise_crc(NI - 1);
    wait_idle();
    // Errors in the phase-7 clock of the last slot of a resync of the same input
    raise_crc(7);
    while (!(m_run && m_hardware)) clock();
    while (!e_done) begin
      if (phase_index == 6) next_crc[7] = 1'b1;
      clock();
    end
    if (n_hw > 5) fail("a resync was raised while one ran for the same input");
    wait_idle();
  endtask

  // Two inputs raise a CRC error in every slot while software resyncs of other rows wait,
  // and a third input raises one error partway through.
  localparam int StormRequests = 6;

  task automatic test_crc_storm();
    int noisy_a;
    int noisy_b;
    int quiet;
    int rows[StormRequests];
    int quiet_raised_at;
    int quiet_served_at;
    int guard;
    set_enables(100);
    cfg_time = 2;
    cfg_timeout = 20;
    noisy_a = 3;
    noisy_b = 9;
    quiet = NI - 1;
    rows = '{4, 5, 6, 10, 11, 12};
    hw_rows = '0;
    hw_rows[noisy_a] = 1'b1;
    hw_rows[noisy_b] = 1'b1;
    hw_rows[quiet] = 1'b1;
    hw_since_sw = 0;
    hw_starts = 0;
    sw_starts = 0;
    foreach (hw_served[i]) hw_served[i] = 0;
    watch_order = 1'b1;
    foreach (rows[k]) write_request(4, rows[k], 0);
    crc_every_slot[noisy_a] = 1'b1;
    crc_every_slot[noisy_b] = 1'b1;

    // The quiet input comes in once the pointer stands past the lower noisy input
    while (hw_served[noisy_a] == 0) clock();
    raise_crc(quiet);
    quiet_raised_at = hw_starts;
    quiet_served_at = -1;
    guard = 0;
    while ((sw_starts < StormRequests || hw_served[quiet] == 0) && guard < 400 * SLOT_CYCLES) begin
      clock();
      if (quiet_served_at < 0 && hw_served[quiet] > 0) quiet_served_at = hw_starts;
      guard++;
    end
    crc_every_slot = '0;
    wait_idle();
    watch_order = 1'b0;

    if (sw_starts != StormRequests) begin
      fail($sformatf("%0d of %0d software requests started", sw_starts, StormRequests));
    end
    if (hw_served[quiet] != 1)
      fail($sformatf("input %0d resynced %0d times, expected once", quiet, hw_served[quiet]));
    else if (quiet_served_at - quiet_raised_at > 2) begin
      fail($sformatf(
           "input %0d waited for %0d resyncs of other inputs",
           quiet,
           quiet_served_at - quiet_raised_at - 1
           ));
    end
    if (hw_served[noisy_a] < 2 || hw_served[noisy_b] < 2) begin
      fail($sformatf(
           "noisy inputs resynced %0d and %0d times", hw_served[noisy_a], hw_served[noisy_b]));
    end
  endtask

  task automatic test_timeout();
    int o;
    set_enables(100);
    cfg_time = 3;
    cfg_timeout = 7;
    o = $urandom_range(NO - 1, 0);
    fill_covered(3, own_port(o), 2, 1'b1);
    write_request(3, own_port(o), 0);
    fill_covered(2, 4, 2, 1'b1);
    write_request(2, 4, (cfg_area[4] + 1) % (MC_AREA_MAX + 1));
    idle_from[o] = Never;
    write_request(1, own_port(o), !cfg_mode[o]);
    wait_idle();
    busy_list.delete();
    idle_from[o] = 0;
    write_request(1, own_port(o), !cfg_mode[o]);
    wait_idle();
    cfg_timeout = 0;
    fill_covered(2, 6, 2, 1'b0);
    write_request(2, 6, (cfg_area[6] + 1) % (MC_AREA_MAX + 1));
    cfg_timeout = 1;
    wait_idle();
    write_request(2, 6, (cfg_area[6] + 1) % (MC_AREA_MAX + 1));
    wait_idle();
  endtask

  task automatic test_fence();
    int o;
    set_enables(100);
    cfg_time = 2;
    cfg_timeout = 30;
    o = $urandom_range(NO - 1, 0);
    for (int k = 0; k < 4; k++) begin
      int i;
      i = $urandom_range(NI - 1, 0);
      fence[o][i] = 1'b1;
      add_busy(o, i, $urandom_range(UC_QUEUES - 1, 0), Never);
      fence[$urandom_range(NO-1, 0)][own_port(o)%NI] = 1'b1;
    end
    write_request(1, own_port(o), !cfg_mode[o]);
    write_request(4, own_port(o), 0);
    write_request(2, own_port(o) % NI, (cfg_area[own_port(o)%NI] + 1) % (MC_AREA_MAX + 1));
    write_request(3, own_port(o), 0);
    wait_idle();
    if (n_reinit_fenced == 0) fail("no fenced crosspoint was reinitialized");
    // A resize and a resync of a row with a fenced crosspoint, each with records left
    // from an earlier reinit
    for (int k = 0; k < 2; k++) begin
      int row;
      row = own_port(o) % NI;
      cfg_input_enable[row] = 1'b1;
      fence[$urandom_range(NO-1, 0)][row] = 1'b1;
      old_records(row, 4 + cfg_time);
      write_request(2, row, (cfg_area[row] + 1) % (MC_AREA_MAX + 1));
      wait_idle();
      fence[$urandom_range(NO-1, 0)][row] = 1'b1;
      write_request(4, row, 0);
      wait_idle();
    end
    if (n_hold_fenced == 0) fail("no row grant waited for a fenced reinit");
    fence = '0;
    busy_list.delete();
  endtask

  task automatic test_reset();
    set_enables(100);
    cfg_time = 8;
    cfg_timeout = 30;
    fill_covered(3, own_port(1 % NO), 20, 1'b0);
    write_request(3, own_port(1 % NO), 0);
    write_request(2, 3, (cfg_area[3] + 1) % (MC_AREA_MAX + 1));
    raise_crc(4);
    wait_slots(cfg_time + 3);
    if (!m_run) fail("no drain ran at the reset");
    @(negedge clk);
    reset_all();
    busy_list.delete();
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    set_enables(100);
    next_req.valid = 1'b1;
    next_req.op = DRAIN_RESIZE;
    next_req.port = PORT_W'(5);
    next_req.value = 8'((cfg_area[5] + 1) % (MC_AREA_MAX + 1));
    clock();
    clock();
    if (m_queue.size() != 1) fail("the request after the reset was not queued");
    wait_slots(3);
    align();
    wait_idle();
  endtask

  task automatic test_random(int requests);
    set_enables(75);
    for (int k = 0; k < requests; k++) begin
      int op;
      int port;
      int value;
      if (!m_run && m_queue.size() == 0 && $urandom_range(3, 0) == 0) begin
        wait_idle();
        cfg_time = $urandom_range(6, 0);
        cfg_timeout = $urandom_range(40, 0);
        max_grants = $urandom_range(3, 0);
        max_records = $urandom_range(12, 0);
      end
      op   = $urandom_range(4, 1);
      port = $urandom_range(NUM_PORTS - 1, 0);
      case (op)
        1: value = $urandom_range(1, 0);
        2: value = $urandom_range(MC_AREA_MAX, 0);
        3: value = $urandom_range(1, 0);
        default: value = $urandom_range(255, 0);
      endcase
      if ($urandom_range(1, 0) == 1) fill_covered(op, port, 12, $urandom_range(9, 0) == 0);
      for (int o = 0; o < NO; o++) begin
        if ($urandom_range(3, 0) == 0) idle_from[o] = slot + $urandom_range(30, 0) - 10;
        if ($urandom_range(15, 0) == 0) idle_from[o] = Never;
      end
      if ($urandom_range(7, 0) == 0)
        fence[$urandom_range(NO-1, 0)][$urandom_range(NI-1, 0)] ^= 1'b1;
      if ($urandom_range(5, 0) == 0) raise_crc($urandom_range(NI - 1, 0));
      if ($urandom_range(3, 0) == 0) old_records($urandom_range(NI - 1, 0), $urandom_range(40, 1));
      if ($urandom_range(9, 0) == 0) begin
        // Direct writes of the register block
        cfg_input_enable[$urandom_range(NI-1, 0)]  = 1'b1;
        cfg_output_enable[$urandom_range(NO-1, 0)] = 1'b1;
      end
      write_request(op, port, value);
      repeat ($urandom_range(3 * SLOT_CYCLES, 0)) clock();
      while (busy_list.size() > 64) busy_list.pop_front();
      // CRC errors in every slot on the last input and on input 0, so the round robin of
      // pending resyncs wraps from the last input to the first
      if (k == requests / 2) begin
        crc_every_slot[NI-1] = 1'b1;
        crc_every_slot[0] = 1'b1;
        wait_slots(8 * (cfg_time + 8));
        crc_every_slot = '0;
        wait_idle();
      end
    end
    wait_idle();
  endtask

  // DRAIN_TIME and DRAIN_TIMEOUT are taken at the boundary at which a request starts. The
  // register output changes in the clock after a write's access phase, so a write in the
  // clock before that boundary counts, and one in the boundary clock, or in the boundary
  // clock before S1, applies to the next request only. Each request is a resize of a row
  // that never empties, so it aborts in S1 + DRAIN_TIMEOUT.
  localparam int SampleBefore = 0;
  localparam int SampleStart = 1;
  localparam int SampleBeforeS1 = 2;

  task automatic sample_case(int what, int when);
    int row;
    int old_time;
    int new_time;
    int old_timeout;
    int new_timeout;
    int expected_time;
    int expected_timeout;
    int s0;
    string where;
    case (what)
      0: begin
        old_time = 2;
        new_time = 2;
        old_timeout = 4;
        new_timeout = 0;
      end
      1: begin
        old_time = 1;
        new_time = 1;
        old_timeout = 0;
        new_timeout = 3;
      end
      default: begin
        old_time = 2;
        new_time = 5;
        old_timeout = 2;
        new_timeout = 2;
      end
    endcase
    where = $sformatf("DRAIN_TIME %0d to %0d, DRAIN_TIMEOUT %0d to %0d, %s", old_time, new_time,
                      old_timeout, new_timeout,
                      (when == SampleBefore) ? "in the clock before the start" :
                      (when == SampleStart) ? "in the boundary clock of the start" :
                      "in the boundary clock before S1");
    expected_time = (when == SampleBefore) ? new_time : old_time;
    expected_timeout = (when == SampleBefore) ? new_timeout : old_timeout;

    wait_idle();
    busy_list.delete();
    fence = '0;
    cfg_time = old_time;
    cfg_timeout = old_timeout;
    row = $urandom_range(NI - 1, 0);
    cfg_input_enable[row] = 1'b1;
    fill_covered(2, row, 0, 1'b1);

    // The request reaches the queue in phases 1 and 2 and starts at the end of phase 7
    while (!(aligned && phase_index == 1)) clock();
    write_request(2, row, (cfg_area[row] + 1) % (MC_AREA_MAX + 1));
    while (phase_index != 6) clock();
    if (m_run) fail({where, ": the sequencer is busy"});
    clock();
    if (when == SampleBefore) begin
      cfg_time = new_time;
      cfg_timeout = new_timeout;
    end
    clock();
    if (!(last_boundary && m_run && m_s0 == slot)) fail({where, ": the request did not start"});
    s0 = slot;
    if (when == SampleStart) begin
      cfg_time = new_time;
      cfg_timeout = new_timeout;
    end
    while (!(last_boundary && slot == s0 + ((expected_time == 0) ? 1 : expected_time))) clock();
    if (when == SampleBeforeS1) begin
      cfg_time = new_time;
      cfg_timeout = new_timeout;
    end
    abort_seen_slot = -1;
    wait_idle();
    if (abort_seen_slot != s0 + ((expected_time == 0) ? 1 : expected_time) + expected_timeout) begin
      fail($sformatf("%s: abort in slot %0d, expected %0d", where, abort_seen_slot - s0,
                     ((expected_time == 0) ? 1 : expected_time) + expected_timeout));
    end
    n_sample_cases++;
    busy_list.delete();
  endtask

  task automatic test_sample();
    set_enables(100);
    for (int when = SampleBefore; when <= SampleBeforeS1; when++) begin
      for (int what = 0; what < 3; what++) sample_case(what, when);
    end
  endtask

  // Slot strobes out of phase while drains of every kind run. The model counts slots in
  // boundaries, so a stretched slot moves no step to another slot.
  task automatic test_strobe();
    int row;
    int applies;
    int waits;
    set_enables(100);
    cfg_time = 3;
    cfg_timeout = 20;

    // A resize of a disabled row while edges closer than a slot stop the slots applies once,
    // at the first phase 0 after they stop
    row = $urandom_range(NI - 1, 0);
    cfg_input_enable[row] = 1'b0;
    applies = n_apply_seen;
    waits = n_wait_clocks;
    edge_storm = 1'b1;
    write_request(2, row, (cfg_area[row] + 1) % (MC_AREA_MAX + 1));
    repeat (6 * SLOT_CYCLES) clock();
    if (n_apply_seen != applies) fail("apply while edges stopped the slots");
    if (n_wait_clocks - waits < 4 * SLOT_CYCLES) fail("edges closer than a slot did not stop it");
    edge_storm = 1'b0;
    wait_idle();
    if (n_apply_seen != applies + 1) begin
      fail($sformatf("%0d apply clocks for one direct resize", n_apply_seen - applies));
    end

    // Random edges, most of them in phases 6 and 7, and some in the waits
    strobe_percent = '{4, 3, 3, 3, 3, 3, 12, 30};
    wait_strobe_percent = 10;
    test_operations();
    test_noop_direct();
    test_timeout();
    test_fence();
    test_queue();
    test_crc();
    test_sample();
    test_random(200);
    test_reset();
    strobe_percent = '{default: 0};
    wait_strobe_percent = 0;
  endtask


  // Recalls alone, at several rates and drain times, with junk outside phase 0
  task automatic test_recall();
    set_enables(100);
    recall_junk = 1'b1;
    for (int round = 0; round < 8; round++) begin
      cfg_time = (round < 3) ? round : $urandom_range(6, 0);
      cfg_timeout = 10;
      recall_percent = (round % 2 == 0) ? 100 : $urandom_range(60, 10);
      wait_slots(12 * (cfg_time + 3));
    end
    recall_percent = 0;
    wait_idle();
    recall_junk = 1'b0;
  endtask

  // All three kinds wait all the time, so the starts go queued, hardware, recall in a ring
  task automatic test_recall_turns();
    int noisy;
    set_enables(100);
    cfg_time = 2;
    cfg_timeout = 10;
    noisy = NI - 2;
    hw_rows = '0;
    hw_rows[noisy] = 1'b1;
    crc_every_slot[noisy] = 1'b1;
    recall_percent = 100;
    recall_junk = 1'b1;
    last_start = -1;
    for (int k = 0; k < 30; k++) begin
      while (m_queue.size() >= 3) clock();
      write_request(4, k % (NI - 2), 0);
      if (k == 3) begin
        watch_turns = 1'b1;
        last_start = -1;
      end
    end
    watch_turns = 1'b0;
    crc_every_slot = '0;
    recall_percent = 0;
    recall_junk = 1'b0;
    wait_idle();
    if (n_turn_checked < 15) fail($sformatf("only %0d starts in turn checked", n_turn_checked));
  endtask

  // Recalls at random beside every kind of request and resync, so that every order of
  // the three kinds comes up, with recalls that the queue manager drops at their turn
  task automatic test_recall_random();
    recall_percent = 40;
    recall_junk = 1'b1;
    test_random(150);
    // Short drains in segments with each mix of CRC errors, requests and offers, so that
    // free boundaries meet every set of waiting kinds after every kind
    cfg_timeout = 4;
    max_grants = 1;
    for (int k = 0; k < 720; k++) begin
      int mix;
      int crc_rate;
      int request_rate;
      mix = (k / 40) % 6;
      crc_rate = (mix == 0 || mix == 2) ? 0 : (mix == 1 || mix == 5) ? 100 : 33;
      request_rate = (mix == 0 || mix == 1) ? 0 : 50;
      if (k % 40 == 0) begin
        recall_percent = (mix == 4) ? 0 : (mix == 2) ? 30 : (mix == 5) ? 50 : 100;
        cfg_time = $urandom_range(3, 0);
        crc_every_slot = '0;
        if (crc_rate == 100) begin
          crc_every_slot[$urandom_range(NI / 2 - 1, 0)] = 1'b1;
          crc_every_slot[$urandom_range(NI - 1, NI / 2)] = 1'b1;
        end
      end
      if ($urandom_range(99, 0) < crc_rate && crc_rate < 100) raise_crc($urandom_range(NI - 1, 0));
      if ($urandom_range(99, 0) < request_rate && m_queue.size() < 3) begin
        if ($urandom_range(1, 0) == 0) write_request(4, $urandom_range(NUM_PORTS - 1, 0), 0);
        else write_request(2, $urandom_range(NI - 1, 0), $urandom_range(MC_AREA_MAX, 0));
      end
      repeat ($urandom_range(2 * SLOT_CYCLES, 0)) clock();
    end
    crc_every_slot = '0;
    recall_percent = 0;
    wait_idle();
    recall_junk = 1'b0;
  endtask

  // A recall's turn with no recall offered starts the next kind in the same slot
  task automatic test_recall_drop();
    set_enables(100);
    cfg_time = 2;
    cfg_timeout = 10;
    recall_junk = 1'b1;
    for (int round = 0; round < 6; round++) begin
      recall_percent = (round < 2) ? 0 : 50;
      raise_crc($urandom_range(NI - 1, 0));
      write_request(4, $urandom_range(NI - 1, 0), 0);
      write_request(2, 3, (cfg_area[3] + 1) % (MC_AREA_MAX + 1));
      raise_crc($urandom_range(NI - 1, 0));
      write_request(4, $urandom_range(NUM_PORTS - 1, 0), 0);
      write_request(1, own_port($urandom_range(NO - 1, 0)), $urandom_range(1, 0));
      wait_idle();
    end
    recall_percent = 0;
    recall_junk = 1'b0;
  endtask

  // A mode change that changes only SHARE drains in full, one that changes nothing does
  // nothing, and one of a disabled output applies at once
  task automatic test_share_mode();
    int o;
    int port;
    int noops;
    int drains;
    int directs;
    set_enables(100);
    cfg_time = 3;
    cfg_timeout = 30;
    for (int round = 0; round < 6; round++) begin
      o = $urandom_range(NO - 1, 0);
      port = own_port(o);
      cfg_output_enable[o] = 1'b1;
      drains = n_done[1][KindDrain];
      noops = n_done[1][KindNoop];
      cfg_share_pending[o] = 1'b1;
      fill_covered(1, port, 6, 1'b0);
      uc_idle_after(o, cfg_time + $urandom_range(8, 0));
      write_request(1, port, cfg_mode[o]);
      wait_idle();
      if (cfg_share_pending[o]) fail("SHARE still pending after its drain");
      if (n_done[1][KindDrain] != drains + 1) fail("a change of SHARE alone did not drain");
      write_request(1, port, cfg_mode[o]);
      wait_idle();
      if (n_done[1][KindNoop] != noops + 1) fail("a mode change of nothing was not a no-op");
      // SHARE written while the request waits behind another is judged at the start
      write_request(4, $urandom_range(NI - 1, 0), 0);
      write_request(1, port, cfg_mode[o]);
      cfg_share_pending[o] = 1'b1;
      wait_idle();
      if (n_done[1][KindDrain] != drains + 2) fail("SHARE written behind a request not drained");
      // Both the mode and SHARE
      cfg_share_pending[o] = 1'b1;
      write_request(1, port, !cfg_mode[o]);
      wait_idle();
      if (n_done[1][KindDrain] != drains + 3) fail("mode and SHARE change did not drain");
      // A disabled output applies at once
      directs = n_done[1][KindDirect];
      cfg_output_enable[o] = 1'b0;
      cfg_share_pending[o] = 1'b1;
      write_request(1, port, cfg_mode[o]);
      wait_idle();
      if (n_done[1][KindDirect] != directs + 1) fail("SHARE of a disabled output not applied");
      cfg_output_enable[o] = 1'b1;
      busy_list.delete();
    end
  endtask

  // DRAIN_TIME is taken at the boundary before a recall's phase 0: a value visible in the
  // boundary clock counts, and one written in it (visible from phase 0) does not
  task automatic recall_sample_case(int old_time, int new_time, bit in_boundary);
    int s0;
    int expected;
    wait_idle();
    cfg_time = old_time;
    while (!(aligned && phase_index == 6)) clock();
    if (!in_boundary) cfg_time = new_time;
    clock();
    recall_next = 1'b1;
    clock();
    if (in_boundary) cfg_time = new_time;
    clock();
    if (!(m_run && m_kind == KindRecall && m_s0 == slot)) fail("the recall did not start");
    s0 = slot;
    recall_grant_slot = -1;
    wait_idle();
    expected = in_boundary ? old_time : new_time;
    if (expected == 0) expected = 1;
    if (recall_grant_slot != s0 + expected) begin
      fail($sformatf("DRAIN_TIME %0d to %0d %s: recall grant in slot S0 + %0d, expected S0 + %0d",
                     old_time, new_time, in_boundary ? "in the boundary clock" : "before it",
                     recall_grant_slot - s0, expected));
    end
    n_sample_cases++;
  endtask

  task automatic test_recall_sample();
    set_enables(100);
    cfg_timeout = 10;
    recall_percent = 0;
    recall_sample_case(2, 5, 1'b0);
    recall_sample_case(2, 5, 1'b1);
    recall_sample_case(4, 0, 1'b0);
    recall_sample_case(0, 3, 1'b1);
    recall_sample_case(3, 1, 1'b1);
    recall_sample_case(1, 3, 1'b0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("group=%d", seed)) seed = 1;
    group = GROUP_W'(seed);
    nonempty = '0;
    recall = '0;
    share_pending = '0;
    fence = '0;
    uc_idle = '1;
    foreach (idle_from[o]) idle_from[o] = 0;
    cfg_time = 4;
    cfg_timeout = 16;
    reset_all();
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    wait_slots(2);
    align();
    while (phase_index != 0) clock();
    case (test_name)
      "operations": test_operations();
      "noop_direct": test_noop_direct();
      "queue": test_queue();
      "crc": test_crc();
      "crc_storm": test_crc_storm();
      "timeout": test_timeout();
      "fence": test_fence();
      "reset": test_reset();
      "random": test_random(400);
      "strobe": test_strobe();
      "sample": test_sample();
      "recall": test_recall();
      "recall_turns": test_recall_turns();
      "recall_random": test_recall_random();
      "recall_drop": test_recall_drop();
      "share_mode": test_share_mode();
      "recall_sample": test_recall_sample();
      "all": begin
        test_operations();
        test_noop_direct();
        test_queue();
        test_crc();
        test_crc_storm();
        test_timeout();
        test_fence();
        test_reset();
        test_sample();
        test_random(200);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();

    // Summary
    $display("requests finished by operation (no-op, direct, drain):");
    for (int op = 1; op <= 4; op++) begin
      $display("  op %0d: %0d %0d %0d", op, n_done[op][0], n_done[op][1], n_done[op][2]);
    end
    $display("aborts %0d, hardware resyncs %0d, flush slots %0d, fenced reinit slots %0d", n_abort,
             n_hw, n_flush_slots, n_reinit_fenced);
    $display("row grants held %0d (after a fenced reinit %0d), slots held %0d", n_hold,
             n_hold_fenced, n_hold_slots);
    $display("edges out of phase %0d (in phases 1 to 6 of slot A %0d), in waiting clocks %0d",
             n_edge_out, n_edge_slot_a, n_edge_wait);
    $display("stretched slots %0d (after a stretched slot %0d), waiting clocks %0d", n_stretch,
             n_stretch_row, n_wait_clocks);
    $display("  before a start %0d, a revoke %0d, a flush change %0d, an apply %0d", n_wait_start,
             n_wait_revoke, n_wait_flush, n_wait_apply);
    $display("  before an abort %0d, a grant set %0d; after a finish %0d, a reinit %0d, a CRC error %0d",
             n_wait_abort, n_wait_grant, n_wait_done, n_wait_reinit, n_wait_crc);
    $display("DRAIN_TIME and DRAIN_TIMEOUT write cases %0d", n_sample_cases);
    $display("recalls %0d (taking the slot of a queued request %0d, of a resync %0d), turns with no recall %0d (another kind started %0d)",
             n_recall, n_recall_back_sw, n_recall_back_hw, n_recall_dropped, n_dropped_fallback);
    $display("mode changes of SHARE alone %0d, starts in turn checked %0d", n_share_only,
             n_turn_checked);
    case (test_name)
      "operations": begin
        for (int op = 1; op <= 4; op++)
        if (n_done[op][KindDrain] == 0) fail($sformatf("no drain of op %0d", op));
        if (n_flush_slots == 0) fail("no flush");
      end
      "noop_direct": begin
        if (n_done[1][KindNoop] == 0 || n_done[2][KindNoop] == 0 || n_done[3][KindNoop] == 0)
          fail("no-op missing");
        if (n_done[1][KindDirect] == 0 || n_done[2][KindDirect] == 0 || n_done[3][KindDirect] == 0)
          fail("direct missing");
      end
      "crc": if (n_hw < 3) fail("too few hardware resyncs");
      "timeout": if (n_abort < 3) fail("too few aborts");
      "random":
      if (n_abort == 0 || n_hw == 0 || n_done[3][KindDrain] == 0 || n_hold == 0)
        fail("random run too narrow");
      "strobe": begin
        for (int op = 1; op <= 4; op++)
        if (n_done[op][KindDrain] == 0) fail($sformatf("no drain of op %0d", op));
        if (n_abort == 0 || n_hw == 0 || n_hold == 0 || n_flush_slots == 0)
          fail("strobe run without an abort, a resync, a held grant or a flush");
        if (n_wait_start == 0 || n_wait_revoke == 0 || n_wait_flush == 0 || n_wait_apply == 0 ||
            n_wait_abort == 0 || n_wait_grant == 0 || n_wait_done == 0 || n_wait_reinit == 0 ||
            n_edge_slot_a == 0)
          fail("a drain step never met a stretched slot");
        if (n_stretch_row == 0 || n_edge_wait == 0) fail("no stretch in a row or edge in a wait");
        if (n_wait_crc == 0) fail("no CRC error before a stretch");
        if (n_sample_cases != 9) fail("DRAIN_TIME and DRAIN_TIMEOUT cases missing");
      end
      "sample": if (n_sample_cases != 9) fail("DRAIN_TIME and DRAIN_TIMEOUT cases missing");
      "recall": if (n_recall < 30) fail("too few recalls");
      "recall_turns": if (n_recall < 10 || n_hw < 10) fail("too few recalls or resyncs");
      "recall_random": begin
        if (n_recall < 20 || n_recall_back_sw == 0 || n_recall_back_hw == 0 || n_dropped_fallback == 0)
          fail("random run without a recall that took a slot of each kind, or a dropped one");
        for (int last = 0; last < 3; last++) begin
          for (int waiting = 0; waiting < 4; waiting++) begin
            if (n_turn[last][waiting] == 0)
              fail($sformatf("no free boundary after kind %0d with waiting set %0d", last, waiting));
          end
        end
      end
      "recall_drop": if (n_dropped_fallback < 4 || n_recall_back_sw + n_recall_back_hw == 0)
        fail("too few turns handed on");
      "share_mode": if (n_share_only < 12) fail("too few mode changes of SHARE alone");
      "recall_sample": if (n_sample_cases != 6) fail("recall DRAIN_TIME cases missing");
      default: ;
    endcase
    rdg_unit_check_pkg::report_result();
    $finish;
  end

  // Proof properties as concurrent assertions. The walker model here may take one grant
  // per domain of a row and of an output, after an enable wait of up to four slots.
  localparam int unsigned PropGrantSlots = NO * NUM_SUBPORTS + 1 + NI * NUM_SUBPORTS + 8;

  rdg_drain_props u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (aligned),
      .drain_time_i   (drain_time),
      .drain_timeout_i(drain_timeout),
      .grant_slots_i  (26'(PropGrantSlots)),
      .busy_i         (busy),
      .finishing_i    (dut.u_seq.finishing),
      .work_i         (queued != '0 || resync_pending),
      .op_i           (dut.u_seq.op_q),
      .row_i          (dut.u_seq.row_q),
      .column_i       (dut.u_seq.column_q),
      .cover_row_i    (dut.u_seq.cover_row_q),
      .cover_column_i (dut.u_seq.cover_column_q),
      .recall_offer_i (recall),
      .recall_taken_i (recall_taken),
      .revoke_i       (revoke),
      .grant_i        (grant),
      .flush_i        (flush),
      .reinit_i       (reinit)
  );

endmodule
