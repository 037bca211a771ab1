// Ingress credit manager testbench
//
// A coalescer model written from the specification predicts every credit update. The first
// part drives random records from all four sources. The second part runs a small credit
// flow: interface models spend credits, the cells depart on the right lanes, the grant
// walker and three peer walkers grant the live domains, peers and a drain model resync some
// domains, and the credit invariant is checked for every settled domain in every slot. A model
// of the walker predicts each control record of this instance, with the grant amounts from an
// occupancy model of the lanes. Slot strobes out of phase stretch random slots in both parts.
// With +share the outputs share by random SHARE_LIVE settings: decisions carry lend and take
// flags, the interface models follow each domain's allocation, sharing grants are checked
// against max(G, n) - n, and recalls revoke and grant single domains. A last part, after a
// reset, lays directed grants on unfrozen peer domains over the random records, in the landing
// of a loan record of the same domain and in the landings around it, and compares every total
// of the coalescer in every slot. A walk part, after further resets, drives an enable, a
// disable, a mode change or a resize to arrive in phase 5, 6 or 7 while a row's domains are
// granted, and checks every lookup and control record against a clock-by-clock model of the
// walk's choice.

`timescale 1ns / 1ps

module tb_rdg_icrd;

  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned DirectedRounds = 16;
  localparam int unsigned ND = NUM_DOMAINS;
  localparam int unsigned NO = NUM_OUTPUTS;
  localparam int unsigned NI = NUM_INPUTS;

  // DUT
  logic                                          clk;
  logic                                          rst_n;
  logic           [GROUP_W-1:0]                  group;
  logic           [SLOT_CYCLES-1:0]              phase;
  logic                                          aligned;
  logic                                          init_done;
  logic           [NI-1:0]                       input_enable;
  logic           [NO-1:0]                       output_enable;
  logic           [NO-1:0]                       subport_mode;
  logic           [NI-1:0][COUNT_W-1:0]          mc_area;
  logic           [NO-1:0][LIMIT_W-1:0]          uc_limit;
  logic           [NI-1:0][LIMIT_W-1:0]          mc_limit;
  logic           [DRAIN_TIME_W-1:0]             drain_time;
  logic           [REFRESH_PERIOD_W-1:0]         refresh_period;
  decision_t      [NO-1:0]                       decision;
  mc_record_t     [NO-1:0]                       mc_release;
  logic           [NI-1:0]                       immediate;
  xch_records_t                                  records_out;
  xch_records_t   [NUM_GROUPS-1:0]               records_in;
  credit_update_t [NO-1:0]                       credit_update;
  logic           [NI-1:0][NO*NUM_SUBPORTS:0]    granted;
  logic                                          grant_busy;
  drain_scope_t                                  revoke_req;
  drain_scope_t                                  grant_req;
  occ_query_t                                    occ_query;
  logic           [NUM_SUBPORTS-1:0][COUNT_W-1:0] uc_occupancy;
  logic           [COUNT_W-1:0]                  mc_occupancy;
  share_cfg_t     [NO-1:0]                       share_cfg;
  logic           [NO-1:0]                       loan;
  logic           [NO-1:0]                       take;

  rdg_icrd dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .group_id_i      (group),
    .phase_i         (phase),
    .aligned_i       (aligned),
    .init_done_i     (init_done),
    .input_enable_i  (input_enable),
    .output_enable_i (output_enable),
    .subport_mode_i  (subport_mode),
    .mc_area_i       (mc_area),
    .uc_limit_i      (uc_limit),
    .mc_limit_i      (mc_limit),
    .share_cfg_i     (share_cfg),
    .drain_time_i    (drain_time),
    .refresh_period_i(refresh_period),
    .decision_i      (decision),
    .mc_release_i    (mc_release),
    .immediate_i     (immediate),
    .revoke_i        (revoke_req),
    .grant_i         (grant_req),
    .occ_query_o     (occ_query),
    .uc_occupancy_i  (uc_occupancy),
    .mc_occupancy_i  (mc_occupancy),
    .records_o       (records_out),
    .records_i       (records_in),
    .credit_update_o (credit_update),
    .granted_o       (granted),
    .grant_busy_o    (grant_busy),
    .loan_o          (loan),
    .take_o          (take)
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

  // Slot phases by the rule of the slot timer
  // phase_strobe marks a rising edge of the strobe in this clock. Phase 0 comes eight clocks
  // after the last edge, and the running slot always goes on to its phase 7, so the clocks
  // from there to that phase 0 are waiting clocks with no phase.
  logic        phase_strobe = 1'b0;
  bit          edge_pending = 1'b0;
  int unsigned edge_age = 0;
  int unsigned strobe_edges = 0;
  int unsigned waiting_clocks = 0;
  int unsigned moved_waits = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 8'd1;
      edge_pending = 1'b0;
    end else begin
      if (phase_strobe) begin
        strobe_edges++;
        if (phase == '0) moved_waits++;
        edge_pending = 1'b1;
        edge_age = 0;
      end
      if (edge_pending) edge_age++;
      if (phase[SLOT_CYCLES-1] || phase == '0) begin
        phase <= (edge_pending && edge_age < SLOT_CYCLES) ? '0 : 8'd1;
      end else begin
        phase <= phase << 1;
      end
      if (edge_pending && edge_age >= SLOT_CYCLES) edge_pending = 1'b0;
    end
  end

  always @(posedge clk) if (rst_n && phase == '0) waiting_clocks++;

  // Random edges while strobe_permille is set: in any phase but 0, now and then in one to
  // three slots after a stretched one, and in a waiting clock with a chance of one in six
  int unsigned strobe_permille = 0;
  int unsigned burst_left = 0;
  int unsigned burst_phase = 1;

  always @(negedge clk) begin
    if (strobe_permille != 0) begin
      if (phase == '0) begin
        phase_strobe = $urandom_range(0, 5) == 0;
      end else if (phase[0]) begin
        phase_strobe = 1'b0;
      end else if (burst_left != 0 && phase[burst_phase]) begin
        phase_strobe = 1'b1;
        burst_left--;
        burst_phase = $urandom_range(1, SLOT_CYCLES - 1);
      end else begin
        phase_strobe = $urandom_range(0, 999) < strobe_permille;
        if (phase_strobe && $urandom_range(0, 3) == 0) begin
          burst_left = $urandom_range(1, 3);
          burst_phase = $urandom_range(1, SLOT_CYCLES - 1);
        end
      end
    end
  end

  task automatic wait_phase(int unsigned k);
    do @(negedge clk); while (!phase[k]);
  endtask

  function automatic int unsigned local_input_row(int unsigned l);
    return int'(group) * NO + l;
  endfunction

  function automatic int unsigned uc_domain_of(int unsigned k, int unsigned o, int unsigned s);
    return (k * NO + o) * NUM_SUBPORTS + s;
  endfunction

  function automatic int unsigned mc_domain_of(int unsigned k);
    return MC_DOMAIN_BASE + k;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Coalescer model

  int unsigned m_total [NO][ND];
  bit          m_frozen [NO][ND];
  int unsigned m_repeats [NO][ND];
  bit          m_changed [NO][ND];
  int unsigned m_revoke_pointer [NO];
  int unsigned m_changed_pointer [NO];
  int unsigned m_refresh_pointer [NO];
  int unsigned m_refresh_count;
  credit_update_t m_expect [NO];
  bit          m_expect_valid;

  // Coverage of the cases that matter
  int unsigned cover_turn_over_revoke;
  int unsigned cover_revoke_over_changed;
  int unsigned cover_wrap;
  int unsigned cover_four_sources;
  int unsigned cover_absorbed;
  int unsigned cover_grant_after_revoke;
  int unsigned cover_refresh_of_frozen;

  // Records counted in the landing being modelled, so that a grant can see them
  bit          landed_loan [NO][ND];
  bit          landed_plain [NO][ND];
  int unsigned cover_grant_beside_loan;
  int unsigned cover_grant_beside_plain;
  int unsigned cover_grant_absorbing_loan;

  task automatic model_reset();
    for (int unsigned l = 0; l < NO; l++) begin
      for (int unsigned d = 0; d < ND; d++) begin
        m_total[l][d] = 0;
        m_frozen[l][d] = 1;
        m_repeats[l][d] = REVOKE_REPEATS;
        m_changed[l][d] = 0;
      end
      m_revoke_pointer[l] = 0;
      m_changed_pointer[l] = 0;
      m_refresh_pointer[l] = 0;
    end
    m_refresh_count = 0;
    m_expect_valid = 0;
  endtask

  // Toy flow bookkeeping, indexed like the model
  bit          flow_on;
  bit          sending;
  bit          align_next;
  int          period_next;
  int          queued [NO][ND];

  // Sharing settings and what the sharing cases reached
  bit          share_on;
  int unsigned cover_loan_landed;
  int unsigned cover_loan_records;
  int unsigned cover_take_departures;
  int unsigned cover_share_grant;
  int unsigned cover_share_departed;
  int unsigned cover_share_zero;
  int unsigned cover_share_over;
  int unsigned cover_g_field;
  int unsigned cover_g_quarter;
  int unsigned cover_g_limit;
  int unsigned cover_domain_revoke;
  int unsigned cover_domain_grant;
  int unsigned loan_events;
  int unsigned take_events;

  task automatic model_count(int unsigned l, int unsigned d, int unsigned amount,
                             ref int unsigned landed);
    if (flow_on) queued[l][d]--;
    if (m_frozen[l][d]) begin
      cover_absorbed++;
      return;
    end
    if (m_total[l][d] + amount > 255) cover_wrap++;
    if (amount == 2) cover_loan_landed++;
    if (amount == 2 && d < MC_DOMAIN_BASE) landed_loan[l][d] = 1;
    if (amount == 1 && d < MC_DOMAIN_BASE) landed_plain[l][d] = 1;
    m_total[l][d] = (m_total[l][d] + amount) % 256;
    m_changed[l][d] = 1;
    landed++;
  endtask

  task automatic model_revoke(int unsigned l, int unsigned d);
    m_frozen[l][d] = 1;
    m_repeats[l][d] = REVOKE_REPEATS;
  endtask

  // A loan record of domain d among the records of one instance
  function automatic bit has_loan_record(int unsigned l, int unsigned d, xch_records_t r);
    int unsigned o;
    if (d >= MC_DOMAIN_BASE) return 0;
    o = (d / NUM_SUBPORTS) % NO;
    return r.uc[o].valid && r.uc[o].loan && r.uc[o].row == local_input_row(l) &&
        r.uc[o].subport == SUBPORT_W'(d % NUM_SUBPORTS);
  endfunction

  // All records of a slot, in instance order: the credit records, then the control records
  task automatic model_land(xch_records_t by_instance[NUM_GROUPS]);
    int unsigned landed;
    bit source_hit [NUM_GROUPS];
    for (int unsigned k = 0; k < NUM_GROUPS; k++) source_hit[k] = 0;
    foreach (landed_loan[l, d]) begin
      landed_loan[l][d] = 0;
      landed_plain[l][d] = 0;
    end
    for (int unsigned l = 0; l < NO; l++) begin
      int unsigned row;
      row = local_input_row(l);
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        landed = 0;
        for (int unsigned o = 0; o < NO; o++) begin
          if (by_instance[k].uc[o].valid && by_instance[k].uc[o].row == row) begin
            model_count(l, uc_domain_of(k, o, by_instance[k].uc[o].subport),
                        by_instance[k].uc[o].loan ? 2 : 1, landed);
            source_hit[k] = 1;
          end
          if (by_instance[k].mc[o].valid && by_instance[k].mc[o].row == row) begin
            model_count(l, mc_domain_of(k), 1, landed);
            source_hit[k] = 1;
          end
        end
        if (row < NI && by_instance[k].immediate[row]) begin
          model_count(l, mc_domain_of(k), 1, landed);
          source_hit[k] = 1;
        end
      end
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        ctrl_record_t c;
        c = by_instance[k].ctrl;
        if (c.kind == CTRL_REVOKE) begin
          if (c.scope == SCOPE_DOMAIN && c.row == row) begin
            model_revoke(l, c.mc ? mc_domain_of(k) : uc_domain_of(k, c.output_index, c.subport));
          end else if (c.scope == SCOPE_OUTPUT && !c.mc) begin
            for (int unsigned s = 0; s < NUM_SUBPORTS; s++) model_revoke(l, uc_domain_of(k, c.output_index, s));
          end else if (c.scope == SCOPE_INPUT && c.row == row) begin
            for (int unsigned o = 0; o < NO; o++) begin
              for (int unsigned s = 0; s < NUM_SUBPORTS; s++) model_revoke(l, uc_domain_of(k, o, s));
            end
            model_revoke(l, mc_domain_of(k));
          end
        end else if (c.kind == CTRL_GRANT && c.scope == SCOPE_DOMAIN && c.row == row) begin
          int unsigned d;
          d = c.mc ? mc_domain_of(k) : uc_domain_of(k, c.output_index, c.subport);
          if (m_frozen[l][d]) cover_grant_after_revoke++;
          if (!m_frozen[l][d] && landed_loan[l][d]) cover_grant_beside_loan++;
          if (!m_frozen[l][d] && landed_plain[l][d]) cover_grant_beside_plain++;
          if (m_frozen[l][d] && has_loan_record(l, d, by_instance[k])) cover_grant_absorbing_loan++;
          m_total[l][d] = (m_total[l][d] + c.amount) % 256;
          m_frozen[l][d] = 0;
          m_repeats[l][d] = 0;
          m_changed[l][d] = 1;
          grant_landed(l, d, c.amount);
        end
      end
    end
    if (source_hit[0] && source_hit[1] && source_hit[2] && source_hit[3]) cover_four_sources++;
  endtask

  // The pick of phase 0, from the state after the landing
  task automatic model_pick();
    bit turn;
    int unsigned last;
    // A turn in the first slot after reset and then every period
    last = (refresh_period == 0) ? 0 : refresh_period - 1;
    turn = m_refresh_count == 0;
    m_refresh_count = (m_refresh_count >= last) ? 0 : m_refresh_count + 1;
    for (int unsigned l = 0; l < NO; l++) begin
      int unsigned d;
      int unsigned source;  // 0 refresh, 1 revoke, 2 changed
      int revoke_hit;
      int changed_hit;
      revoke_hit = -1;
      changed_hit = -1;
      for (int unsigned i = 0; i < ND; i++) begin
        int unsigned c;
        c = (m_revoke_pointer[l] + i) % ND;
        if (revoke_hit < 0 && m_frozen[l][c] && m_repeats[l][c] > 0) revoke_hit = c;
        c = (m_changed_pointer[l] + i) % ND;
        if (changed_hit < 0 && m_changed[l][c] && !m_frozen[l][c]) changed_hit = c;
      end
      if (turn) begin
        d = m_refresh_pointer[l];
        source = 0;
        if (revoke_hit >= 0) cover_turn_over_revoke++;
      end else if (revoke_hit >= 0) begin
        d = revoke_hit;
        source = 1;
        if (changed_hit >= 0) cover_revoke_over_changed++;
      end else if (changed_hit >= 0) begin
        d = changed_hit;
        source = 2;
      end else begin
        d = m_refresh_pointer[l];
        source = 0;
      end
      if (source == 0 && m_frozen[l][d]) cover_refresh_of_frozen++;
      m_expect[l].revoke = m_frozen[l][d];
      m_expect[l].domain = DOMAIN_FIELD_W'(d);
      m_expect[l].total = TOTAL_W'(m_total[l][d]);
      m_changed[l][d] = 0;
      // Only a revoke repeat uses a repeat; a refresh of a frozen domain does not.
      if (source == 1) m_repeats[l][d]--;
      case (source)
        1: m_revoke_pointer[l] = (d + 1) % ND;
        2: m_changed_pointer[l] = (d + 1) % ND;
        default: m_refresh_pointer[l] = (m_refresh_pointer[l] + 1) % ND;
      endcase
    end
    m_expect_valid = 1;
  endtask

  // ---------------------------------------------------------------------------------------
  // Interface models and the credit invariant

  int unsigned if_credit [NO][ND];
  int unsigned if_last [NO][ND];
  int unsigned limit_of [NO][ND];
  bit          settled [NO][ND];
  int unsigned invariant_checks;

  task automatic grant_landed(int unsigned l, int unsigned d, int unsigned amount);
    if (!flow_on) return;
    settled[l][d] = 1;
  endtask

  task automatic interface_apply();
    for (int unsigned l = 0; l < NO; l++) begin
      int unsigned d;
      d = credit_update[l].domain;
      if (d >= ND) begin
        fail($sformatf("update names domain %0d", d));
        continue;
      end
      if (credit_update[l].revoke) begin
        if_credit[l][d] = 0;
      end else begin
        if_credit[l][d] += (credit_update[l].total - if_last[l][d]) % 256;
      end
      if_last[l][d] = credit_update[l].total;
    end
  endtask

  task automatic check_invariant();
    for (int unsigned l = 0; l < NO; l++) begin
      for (int unsigned d = 0; d < ND; d++) begin
        if (settled[l][d]) begin
          int unsigned in_flight_back;
          in_flight_back = (m_total[l][d] - if_last[l][d]) % 256;
          invariant_checks++;
          if (if_credit[l][d] + queued[l][d] + in_flight_back != limit_of[l][d]) begin
            fail($sformatf("input %0d domain %0d: credits %0d + queued %0d + returning %0d != limit %0d",
                           l, d, if_credit[l][d], queued[l][d], in_flight_back, limit_of[l][d]));
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Slot engine

  typedef struct {
    int unsigned local_index;
    int unsigned subport;
  } cell_t;

  cell_t       uc_lane [NUM_GROUPS][NO][$];
  int unsigned mc_lane [NUM_GROUPS][$];

  xch_records_t own_records;
  xch_records_t peer_records [NUM_GROUPS];
  credit_update_t [NO-1:0] update_held;
  logic [NI-1:0] immediate_sent;
  bit          immediate_aligned;
  bit          random_mode;
  bit          lane_hold [NO];
  int unsigned force_percent;
  mc_record_t  planned_mc [NO];

  // Directed landing on one peer domain, laid over the random records of a slot
  typedef struct {
    bit          valid;
    int unsigned k;
    int unsigned l;
    int unsigned o;
    int unsigned s;
    bit          record;
    bit          loan;
    ctrl_kind_e  kind;
    int unsigned amount;
  } directed_t;

  directed_t   directed_now;
  bit          directed_check;
  int unsigned directed_total_checks;
  logic [TOTAL_W-1:0] dut_total [NO][ND];

  // Walkers
  ctrl_record_t peer_queue [NUM_GROUPS][$];
  bit          own_granted [NI][NO * NUM_SUBPORTS + 1];
  int          last_event_slot;
  int unsigned slot_index;
  int unsigned own_grants;
  int          first_grant_slot;

  function automatic logic [NI-1:0] random_rows(int unsigned percent);
    logic [NI-1:0] value;
    for (int unsigned i = 0; i < NI; i++) value[i] = ($urandom_range(0, 99) < percent);
    return value;
  endfunction

  function automatic logic [INPUT_W-1:0] random_row();
    if ($urandom_range(0, 1)) return INPUT_W'(local_input_row($urandom_range(0, NO - 1)));
    return INPUT_W'($urandom_range(0, NI - 1));
  endfunction

  function automatic ctrl_record_t random_ctrl();
    ctrl_record_t c;
    c = $urandom();
    case ($urandom_range(0, 9))
      0, 1, 2, 3, 4: c.kind = CTRL_NONE;
      5, 6: c.kind = CTRL_REVOKE;
      default: c.kind = CTRL_GRANT;
    endcase
    c.scope = ($urandom_range(0, 3) == 0) ? ctrl_scope_e'($urandom_range(1, 2)) : SCOPE_DOMAIN;
    c.row = random_row();
    c.mc = ($urandom_range(0, 4) == 0);
    c.amount = $urandom();
    return c;
  endfunction

  // Expected limit of a domain of this instance, from the specification's formulas
  function automatic int unsigned own_limit(int unsigned row, int unsigned d);
    int unsigned area;
    int unsigned cap;
    if (d == NO * NUM_SUBPORTS) begin
      cap = mc_limit[row];
      return (cap < mc_area[row]) ? cap : mc_area[row];
    end
    area = XP_DEPTH - mc_area[row];
    if (subport_mode[d/NUM_SUBPORTS]) area = area / 4;
    cap = uc_limit[d/NUM_SUBPORTS];
    return (cap < area) ? cap : area;
  endfunction

  function automatic bit own_live(int unsigned row, int unsigned d);
    if (!init_done || !input_enable[row]) return 0;
    if (d == NO * NUM_SUBPORTS) return mc_area[row] != 0;
    return output_enable[d/NUM_SUBPORTS] && (d % NUM_SUBPORTS == 0 || subport_mode[d/NUM_SUBPORTS]);
  endfunction

  // Peer configuration of the flow
  bit          peer_port_enable [NUM_GROUPS][NO];
  bit          peer_subport_mode [NUM_GROUPS][NO];
  int unsigned peer_mc_area [NUM_GROUPS];

  // ---------------------------------------------------------------------------------------
  // Walker model: revokes and grant sets from the drain, holds, frozen shadow, amounts

  localparam int unsigned RowDomains = NO * NUM_SUBPORTS + 1;

  bit           own_regrant [NI][RowDomains];
  bit           own_frozen [NI][RowDomains];
  bit           hold_row_valid;
  int unsigned  hold_row;
  bit           hold_output_valid;
  int unsigned  hold_output;
  bit           hold_domain_valid;
  int unsigned  hold_domain_row;
  int unsigned  hold_domain_index;
  drain_scope_t revoke_drive;
  drain_scope_t grant_drive;
  drain_scope_t revoke_now;
  drain_scope_t grant_now;
  int           flip_drive;
  occ_query_t   query_now;
  int unsigned  occ_uc_now [NUM_SUBPORTS];
  int unsigned  occ_mc_now;
  bit           expect_set_grant;
  int unsigned  own_revokes;
  int unsigned  set_grants;
  int unsigned  cover_correction;
  int unsigned  cover_zero_grant;
  int unsigned  cover_clamp;
  int unsigned  cover_held_skip;
  int unsigned  cover_revoke_over_grant;
  int           last_set_grant_slot;

  // Occupancy of crosspoints of rows owned elsewhere, which the lanes do not model
  int unsigned  other_occ [NI][NO][NUM_SUBPORTS];
  int unsigned  other_mc_occ [NI];

  function automatic bit in_scope(drain_scope_t sc, int unsigned row, int unsigned d);
    if (sc.scope == SCOPE_INPUT) return row == sc.row;
    if (sc.scope == SCOPE_OUTPUT) return d < NO * NUM_SUBPORTS && d / NUM_SUBPORTS == sc.output_index;
    if (sc.scope == SCOPE_DOMAIN) return row == sc.row && d == sc.output_index * NUM_SUBPORTS + sc.subport;
    return 0;
  endfunction

  function automatic bit own_held(int unsigned row, int unsigned d);
    return (hold_row_valid && row == hold_row) ||
        (hold_output_valid && d < NO * NUM_SUBPORTS && d / NUM_SUBPORTS == hold_output) ||
        (hold_domain_valid && row == hold_domain_row && d == hold_domain_index);
  endfunction

  // Sharing by the rules of Dynamic sharing: the crosspoint's output in sub-port mode with
  // its enable set, and G the field (0 as 1) clamped to a quarter of the unicast range and
  // to UC_LIMIT
  function automatic bit own_shares(int unsigned o);
    return subport_mode[o] && share_cfg[o].enable;
  endfunction

  function automatic int unsigned own_guarantee(int unsigned row, int unsigned o, bit count);
    int unsigned field;
    int unsigned quarter;
    int unsigned g;
    field = (share_cfg[o].guarantee == 0) ? 1 : share_cfg[o].guarantee;
    quarter = (XP_DEPTH - mc_area[row]) / 4;
    g = field;
    if (quarter < g) g = quarter;
    if (uc_limit[o] < g) g = uc_limit[o];
    if (count) begin
      if (g == field) cover_g_field++;
      else if (g == quarter) cover_g_quarter++;
      else cover_g_limit++;
    end
    return g;
  endfunction

  function automatic bit any_regrant();
    foreach (own_regrant[i, d]) if (own_regrant[i][d]) return 1;
    return 0;
  endfunction

  function automatic bit any_fresh();
    foreach (own_granted[i, d]) begin
      if (own_live(i, d) && !own_granted[i][d] && !own_held(i, d) && !own_regrant[i][d]) return 1;
    end
    return 0;
  endfunction

  function automatic bit is_local_row(int unsigned row);
    return row / NO == group;
  endfunction

  // Occupancy before this slot's departures: the cells still in the lanes, less the multicast
  // releases that go on the exchange in this slot
  function automatic int unsigned uc_occupancy_of(int unsigned row, int unsigned o, int unsigned s);
    int unsigned count;
    if (!is_local_row(row)) return other_occ[row][o][s];
    count = 0;
    foreach (uc_lane[group][o][n]) begin
      if (uc_lane[group][o][n].local_index == row - group * NO && uc_lane[group][o][n].subport == s) count++;
    end
    return count;
  endfunction

  function automatic int unsigned mc_occupancy_of(int unsigned row);
    int unsigned count;
    if (!is_local_row(row)) return other_mc_occ[row];
    count = 0;
    foreach (mc_lane[group][n]) if (mc_lane[group][n] == row - group * NO) count++;
    return count;
  endfunction

  task automatic apply_own_revoke(drain_scope_t sc);
    for (int unsigned i = 0; i < NI; i++) begin
      for (int unsigned d = 0; d < RowDomains; d++) begin
        if (!in_scope(sc, i, d)) continue;
        own_frozen[i][d] = 1;
        own_regrant[i][d] = 0;
        if (is_local_row(i) && flow_on) begin
          int unsigned dom;
          dom = (d == NO * NUM_SUBPORTS) ? mc_domain_of(group) : uc_domain_of(group, d / NUM_SUBPORTS, d % NUM_SUBPORTS);
          settled[i - group * NO][dom] = 0;
        end
      end
    end
    if (sc.scope == SCOPE_INPUT) begin
      hold_row_valid = 1;
      hold_row = sc.row;
    end else if (sc.scope == SCOPE_OUTPUT) begin
      hold_output_valid = 1;
      hold_output = sc.output_index;
    end else begin
      hold_domain_valid = 1;
      hold_domain_row = sc.row;
      hold_domain_index = sc.output_index * NUM_SUBPORTS + sc.subport;
      cover_domain_revoke++;
    end
  endtask

  // The record of this slot, at phase 4 after the decisions are driven
  task automatic check_own_ctrl(ctrl_record_t c);
    int unsigned d;
    int          amount;
    bit          departed;
    if (revoke_now.valid) begin
      ctrl_record_t want;
      want = '0;
      want.kind = CTRL_REVOKE;
      want.scope = revoke_now.scope;
      want.row = revoke_now.row;
      want.output_index = revoke_now.output_index;
      if (revoke_now.scope == SCOPE_DOMAIN) want.subport = revoke_now.subport;
      if (c !== want) fail($sformatf("slot %0d: record %p for a revoke, expected %p", slot_index, c, want));
      own_revokes++;
      if (expect_set_grant) cover_revoke_over_grant++;
      apply_own_revoke(revoke_now);
      return;
    end
    if (c.kind == CTRL_NONE) begin
      if (expect_set_grant) fail($sformatf("slot %0d: no grant while the grant set waits", slot_index));
      return;
    end
    if (!init_done) fail($sformatf("control record of kind %0d before the init sweep ended", c.kind));
    if (c.kind != CTRL_GRANT || c.scope != SCOPE_DOMAIN) begin
      fail($sformatf("walker sent kind %0d scope %0d", c.kind, c.scope));
      return;
    end
    d = c.mc ? NO * NUM_SUBPORTS : c.output_index * NUM_SUBPORTS + c.subport;
    if (c.row >= NI) begin
      fail("walker row out of range");
      return;
    end
    if (!query_now.valid || query_now.row != c.row ||
        query_now.output_index != (c.mc ? '0 : c.output_index)) begin
      fail($sformatf("slot %0d: grant of row %0d index %0d, lookup %p", slot_index, c.row, d, query_now));
    end
    if (!own_live(c.row, d)) fail($sformatf("walker granted a dead domain row %0d index %0d", c.row, d));
    if (!own_frozen[c.row][d]) fail($sformatf("walker granted row %0d index %0d, which is not frozen", c.row, d));
    if (expect_set_grant) begin
      if (!own_regrant[c.row][d]) fail($sformatf("slot %0d: grant of row %0d index %0d outside the waiting set", slot_index, c.row, d));
      set_grants++;
      last_set_grant_slot = slot_index;
    end else begin
      if (own_granted[c.row][d]) fail($sformatf("walker granted row %0d index %0d twice", c.row, d));
      if (own_held(c.row, d)) fail($sformatf("walker granted held row %0d index %0d", c.row, d));
      if (int'(slot_index) <= last_event_slot + int'(drain_time)) begin
        fail($sformatf("grant in slot %0d, before the wait from slot %0d ended", slot_index,
                       last_event_slot));
      end
      if (first_grant_slot < 0) first_grant_slot = slot_index;
    end
    // The limit minus the occupancy after this slot's departures
    departed = !c.mc && decision[c.output_index].valid && decision[c.output_index].cell_type == CELL_UNICAST &&
        decision[c.output_index].row == c.row &&
        (subport_mode[c.output_index] ? decision[c.output_index].subport : '0) == c.subport;
    if (!c.mc && own_shares(c.output_index)) begin
      // The allocation becomes max(G, n) for the occupancy n after the departures of the slot
      int n;
      int g;
      int allocation;
      g = own_guarantee(c.row, c.output_index, 1);
      n = int'(occ_uc_now[c.subport]) - int'(departed);
      allocation = (n > g) ? n : g;
      amount = allocation - n;
      cover_share_grant++;
      if (departed) cover_share_departed++;
      if (amount == 0) cover_share_zero++;
      if (n > g) cover_share_over++;
      if (expect_set_grant && grant_now_domain(c.row, d)) cover_domain_grant++;
      if (flow_on && is_local_row(c.row)) begin
        limit_of[c.row - group * NO][uc_domain_of(group, c.output_index, c.subport)] = allocation;
      end
    end else begin
      amount = int'(own_limit(c.row, d)) - int'(c.mc ? occ_mc_now : occ_uc_now[c.subport]) + int'(departed);
      if (departed) cover_correction++;
      if (amount < 0) cover_clamp++;
      if (amount <= 0) begin
        amount = 0;
        cover_zero_grant++;
      end
      if (amount > 255) amount = 255;
      if (expect_set_grant && grant_now_domain(c.row, d)) cover_domain_grant++;
    end
    if (c.amount != amount) begin
      fail($sformatf("slot %0d: walker amount %0d for row %0d index %0d, expected %0d", slot_index,
                     c.amount, c.row, d, amount));
    end
    own_granted[c.row][d] = 1;
    own_regrant[c.row][d] = 0;
    own_frozen[c.row][d] = 0;
    own_grants++;
  endtask

  // The domain of the last grant set of scope domain
  bit           domain_set_valid;
  int unsigned  domain_set_row;
  int unsigned  domain_set_index;

  function automatic bit grant_now_domain(int unsigned row, int unsigned d);
    return domain_set_valid && row == domain_set_row && d == domain_set_index;
  endfunction

  // Grant sets, holds and liveness at the end of the slot
  task automatic walker_slot_end();
    if (grant_now.valid) begin
      for (int unsigned i = 0; i < NI; i++) begin
        for (int unsigned d = 0; d < RowDomains; d++) begin
          if (in_scope(grant_now, i, d) && own_live(i, d)) own_regrant[i][d] = 1;
        end
      end
      if (grant_now.scope == SCOPE_INPUT && hold_row_valid && grant_now.row == hold_row) hold_row_valid = 0;
      if (grant_now.scope == SCOPE_OUTPUT && hold_output_valid && grant_now.output_index == hold_output) hold_output_valid = 0;
      if (grant_now.scope == SCOPE_DOMAIN) begin
        domain_set_valid = 1;
        domain_set_row = grant_now.row;
        domain_set_index = grant_now.output_index * NUM_SUBPORTS + grant_now.subport;
        if (hold_domain_valid && domain_set_row == hold_domain_row && domain_set_index == hold_domain_index) begin
          hold_domain_valid = 0;
        end
      end
    end
    foreach (own_granted[i, d]) begin
      if (!own_live(i, d)) begin
        own_granted[i][d] = 0;
        own_regrant[i][d] = 0;
      end
      if (own_live(i, d) && !own_granted[i][d] && own_held(i, d) && int'(slot_index) > last_event_slot + int'(drain_time)) cover_held_skip++;
    end
    expect_set_grant = any_regrant();
  endtask

  // Grants of the peers' domains for our local rows, each after its wait
  task automatic queue_peer_grants();
    for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
      if (k == group) continue;
      for (int unsigned l = 0; l < NO; l++) begin
        int unsigned row;
        row = local_input_row(l);
        if (!input_enable[row]) continue;
        for (int unsigned o = 0; o < NO; o++) begin
          for (int unsigned s = 0; s < NUM_SUBPORTS; s++) begin
            int unsigned d;
            ctrl_record_t c;
            d = uc_domain_of(k, o, s);
            if (!peer_port_enable[k][o] || (s > 0 && !peer_subport_mode[k][o])) continue;
            if (settled[l][d] || limit_of[l][d] != 0) continue;
            c = '0;
            c.kind = CTRL_GRANT;
            c.scope = SCOPE_DOMAIN;
            c.row = INPUT_W'(row);
            c.output_index = OUTPUT_W'(o);
            c.subport = SUBPORT_W'(s);
            c.amount = LIMIT_W'($urandom_range(1, 40));
            limit_of[l][d] = c.amount;
            peer_queue[k].push_back(c);
          end
        end
        if (peer_mc_area[k] != 0 && limit_of[l][mc_domain_of(k)] == 0) begin
          ctrl_record_t c;
          c = '0;
          c.kind = CTRL_GRANT;
          c.scope = SCOPE_DOMAIN;
          c.mc = 1;
          c.row = INPUT_W'(row);
          c.amount = LIMIT_W'($urandom_range(1, peer_mc_area[k]));
          limit_of[l][mc_domain_of(k)] = c.amount;
          peer_queue[k].push_back(c);
        end
      end
    end
  endtask

  // A peer revokes a set of its domains and grants each again later as a resync
  ctrl_record_t resync_queue [NUM_GROUPS][$];

  task automatic peer_revoke(int unsigned k, ctrl_scope_e scope, int unsigned l, int unsigned o,
                             int unsigned s, bit mc);
    ctrl_record_t c;
    c = '0;
    c.kind = CTRL_REVOKE;
    c.scope = scope;
    c.row = INPUT_W'(local_input_row(l));
    c.output_index = OUTPUT_W'(o);
    c.subport = SUBPORT_W'(s);
    c.mc = mc;
    peer_queue[k].push_back(c);
  endtask

  // Regrants are built when they are sent, from the occupancy of that slot
  typedef struct {
    int unsigned k;
    int unsigned l;
    int unsigned d;
    int unsigned ready_slot;
  } regrant_t;

  regrant_t regrants [$];

  // Departures in this slot's records of peer k that free a location of domain d of input l
  function automatic int unsigned peer_departures(int unsigned k, int unsigned l, int unsigned d);
    int unsigned count;
    int unsigned row;
    count = 0;
    row = local_input_row(l);
    for (int unsigned o = 0; o < NO; o++) begin
      if (d < MC_DOMAIN_BASE) begin
        if (peer_records[k].uc[o].valid && peer_records[k].uc[o].row == row &&
            uc_domain_of(k, o, peer_records[k].uc[o].subport) == d) count++;
      end else if (d == mc_domain_of(k)) begin
        if (peer_records[k].mc[o].valid && peer_records[k].mc[o].row == row) count++;
      end
    end
    if (d == mc_domain_of(k) && peer_records[k].immediate[row]) count++;
    return count;
  endfunction

  task automatic schedule_regrants(int unsigned k, ctrl_scope_e scope, int unsigned l,
                                   int unsigned o, int unsigned s, bit mc);
    regrant_t r;
    r.k = k;
    // Wider revokes take longer to reach the interface, one domain a slot and each repeated.
    r.ready_slot = slot_index + ((scope == SCOPE_DOMAIN) ? 6 :
        REVOKE_REPEATS * ND + ND / int'(refresh_period) + 10);
    for (int unsigned ll = 0; ll < NO; ll++) begin
      for (int unsigned d = 0; d < ND; d++) begin
        bit hit;
        bit own_group;
        own_group = (d >= MC_DOMAIN_BASE) ? (d - MC_DOMAIN_BASE == k)
                                          : (d / (NO * NUM_SUBPORTS) == k);
        hit = 0;
        if (scope == SCOPE_DOMAIN) hit = (ll == l) && (mc ? d == mc_domain_of(k) : d == uc_domain_of(k, o, s));
        if (scope == SCOPE_OUTPUT) hit = d < MC_DOMAIN_BASE && own_group && ((d / NUM_SUBPORTS) % NO == o);
        if (scope == SCOPE_INPUT) hit = (ll == l) && own_group;
        if (hit && limit_of[ll][d] != 0) begin
          settled[ll][d] = 0;
          r.l = ll;
          r.d = d;
          regrants.push_back(r);
        end
      end
    end
  endtask

  // Flags of an own decision of the flow. At a sharing crosspoint of a local row they follow
  // the allocation: a lend while A < L and the crosspoint has a free location, a take-back
  // while A > G. Other unicast rows and multicast decisions get any one flag or none.
  task automatic own_flags(int unsigned o);
    int unsigned l;
    int unsigned dom;
    int unsigned sum;
    int unsigned pick;
    decision[o].lend = 1'b0;
    decision[o].take = 1'b0;
    if (!share_on || !decision[o].valid || !own_shares(o)) return;
    pick = $urandom_range(0, 2);
    if (decision[o].cell_type == CELL_MULTICAST || !is_local_row(decision[o].row)) begin
      decision[o].lend = pick == 1;
      decision[o].take = pick == 2;
      return;
    end
    l = decision[o].row - group * NO;
    dom = uc_domain_of(group, o, decision[o].subport);
    sum = 0;
    for (int unsigned sp = 0; sp < NUM_SUBPORTS; sp++) sum += limit_of[l][uc_domain_of(group, o, sp)];
    if (pick == 1 && limit_of[l][dom] < uc_limit[o] && sum < XP_DEPTH - mc_area[decision[o].row]) begin
      decision[o].lend = 1'b1;
      limit_of[l][dom]++;
    end else if (pick == 2 && limit_of[l][dom] > own_guarantee(decision[o].row, o, 0)) begin
      decision[o].take = 1'b1;
      limit_of[l][dom]--;
      queued[l][dom]--;
      cover_take_departures++;
    end
  endtask

  // One slot. The flow part spends credits and moves cells; the random part sends noise.
  task automatic run_slot();
    xch_records_t by_instance [NUM_GROUPS];
    logic [NI-1:0] immediate_next;
    xch_records_t expected;

    // Phase 2: the updates of this slot. The drain records carry noise from here to phase 0.
    wait_phase(2);
    revoke_req = $urandom();
    grant_req = $urandom();
    if (occ_query.valid !== 1'b0) fail($sformatf("slot %0d: lookup valid outside phase 0", slot_index));
    if (aligned && directed_check) begin
      foreach (dut_total[l, d]) begin
        directed_total_checks++;
        if (dut_total[l][d] !== TOTAL_W'(m_total[l][d])) begin
          fail($sformatf("slot %0d input %0d domain %0d: total %0d, expected %0d", slot_index, l,
                         d, dut_total[l][d], m_total[l][d]));
        end
      end
    end
    if (aligned && m_expect_valid) begin
      for (int unsigned l = 0; l < NO; l++) begin
        if (credit_update[l] !== m_expect[l]) begin
          fail($sformatf("slot %0d input %0d: update %p, expected %p", slot_index, l,
                         credit_update[l], m_expect[l]));
        end
      end
    end

    // Phase 3: the lookup answers, then the interfaces take the updates and send cells. The
    // multicast releases of this slot are chosen first, as they count as free in the lookup.
    wait_phase(3);
    for (int unsigned o = 0; o < NO; o++) planned_mc[o] = '0;
    if (flow_on && aligned) begin
      for (int unsigned o = 0; o < NO; o++) begin
        if (mc_lane[group].size() > 0 && $urandom_range(0, 99) < 50) begin
          planned_mc[o].valid = 1;
          planned_mc[o].row = INPUT_W'(local_input_row(mc_lane[group].pop_front()));
        end
      end
    end
    if (query_now.valid) begin
      for (int unsigned sp = 0; sp < NUM_SUBPORTS; sp++) begin
        occ_uc_now[sp] = uc_occupancy_of(query_now.row, query_now.output_index, sp);
        uc_occupancy[sp] = COUNT_W'(occ_uc_now[sp]);
      end
      occ_mc_now = mc_occupancy_of(query_now.row);
      mc_occupancy = COUNT_W'(occ_mc_now);
    end else begin
      uc_occupancy = $urandom();
      mc_occupancy = $urandom();
    end
    if (flow_on && aligned) begin
      interface_apply();
      check_invariant();
      for (int unsigned l = 0; l < NO; l++) begin
        int unsigned choices [$];
        if (!sending || $urandom_range(0, 99) >= 80) continue;
        for (int unsigned d = 0; d < ND; d++) if (if_credit[l][d] > 0) choices.push_back(d);
        if (choices.size() == 0) continue;
        begin
          int unsigned d;
          d = choices[$urandom_range(0, choices.size() - 1)];
          if_credit[l][d]--;
          queued[l][d]++;
          if (d >= MC_DOMAIN_BASE) begin
            mc_lane[d-MC_DOMAIN_BASE].push_back(l);
          end else begin
            cell_t entry;
            entry.local_index = l;
            entry.subport = d % NUM_SUBPORTS;
            uc_lane[d/(NO*NUM_SUBPORTS)][(d/NUM_SUBPORTS)%NO].push_back(entry);
          end
        end
      end
    end

    // Phase 4: departures of this instance and the source-side records
    wait_phase(PH_DECISION);
    for (int unsigned k = 0; k < NUM_GROUPS; k++) peer_records[k] = '0;
    for (int unsigned o = 0; o < NO; o++) begin
      decision[o] = '0;
      mc_release[o] = '0;
    end
    if (random_mode) begin
      for (int unsigned o = 0; o < NO; o++) begin
        decision[o] = $urandom();
        decision[o].valid = $urandom_range(0, 1);
        decision[o].row = random_row();
        if (share_on && decision[o].lend && decision[o].take) decision[o].take = 1'b0;
        mc_release[o].valid = $urandom_range(0, 1);
        mc_release[o].row = random_row();
      end
    end else if (flow_on) begin
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        for (int unsigned o = 0; o < NO; o++) begin
          bit forced;
          forced = 0;
          // Departures from the crosspoint whose grant goes out in this slot
          if (k == group && query_now.valid && query_now.output_index == o &&
              $urandom_range(0, 99) < force_percent) begin
            if (is_local_row(query_now.row)) begin
              int found;
              found = -1;
              foreach (uc_lane[k][o][n]) begin
                if (found < 0 && uc_lane[k][o][n].local_index == query_now.row - group * NO) found = n;
              end
              if (found >= 0) begin
                decision[o].valid = 1;
                decision[o].cell_type = CELL_UNICAST;
                decision[o].row = query_now.row;
                decision[o].subport = SUBPORT_W'(uc_lane[k][o][found].subport);
                decision[o].cls = CLASS_W'($urandom());
                uc_lane[k][o].delete(found);
                forced = 1;
              end
            end else begin
              decision[o] = $urandom();
              decision[o].valid = 1;
              decision[o].cell_type = CELL_UNICAST;
              decision[o].row = query_now.row;
              forced = 1;
            end
          end
          if (forced || (k == group && lane_hold[o])) begin
            // The lane is taken or held
          end else if (uc_lane[k][o].size() > 0 && $urandom_range(0, 99) < 70) begin
            cell_t entry;
            uc_record_t r;
            entry = uc_lane[k][o].pop_front();
            r = '0;
            r.valid = 1;
            r.row = INPUT_W'(local_input_row(entry.local_index));
            r.subport = SUBPORT_W'(entry.subport);
            if (k == group) begin
              decision[o].valid = 1;
              decision[o].cell_type = CELL_UNICAST;
              decision[o].row = r.row;
              decision[o].subport = r.subport;
              decision[o].cls = CLASS_W'($urandom());
            end else begin
              peer_records[k].uc[o] = r;
            end
          end else if (k == group && $urandom_range(0, 3) == 0) begin
            // A multicast departure or a cell of a row owned elsewhere: no local credit
            decision[o] = $urandom();
            decision[o].valid = 1;
            if (decision[o].cell_type == CELL_UNICAST) begin
              decision[o].row = INPUT_W'(((group + 1) % NUM_GROUPS) * NO + $urandom_range(0, NO - 1));
            end
          end
          if (k == group) begin
            own_flags(o);
            mc_release[o] = planned_mc[o];
          end else if (mc_lane[k].size() > 0 && $urandom_range(0, 99) < 50) begin
            mc_record_t m;
            m.valid = 1;
            m.row = INPUT_W'(local_input_row(mc_lane[k].pop_front()));
            peer_records[k].mc[o] = m;
          end
        end
      end
    end
    #0.2;
    expected.ctrl = records_out.ctrl;
    // A lend at a sharing crosspoint makes a record of two, a take-back none
    for (int unsigned o = 0; o < NO; o++) begin
      bit departs;
      bit lends;
      bit takes;
      departs = decision[o].valid && decision[o].cell_type == CELL_UNICAST;
      lends = own_shares(o) && decision[o].lend;
      takes = own_shares(o) && decision[o].take;
      expected.uc[o].valid = departs && !takes;
      expected.uc[o].loan = lends;
      expected.uc[o].row = decision[o].row;
      expected.uc[o].subport = subport_mode[o] ? decision[o].subport : '0;
      if (aligned && departs && lends) cover_loan_records++;
      if (loan[o] !== (aligned && departs && lends) || take[o] !== (aligned && departs && takes)) begin
        fail($sformatf("slot %0d output %0d: loan %b take %b, expected %b %b", slot_index, o,
                       loan[o], take[o], aligned && departs && lends, aligned && departs && takes));
      end
      if (loan[o] === 1'b1) loan_events++;
      if (take[o] === 1'b1) take_events++;
    end
    expected.mc = mc_release;
    expected.immediate = immediate_aligned ? immediate_sent : '0;
    if (aligned && records_out !== expected) begin
      fail($sformatf("slot %0d: source records %h, expected %h", slot_index, records_out, expected));
    end
    own_records = records_out;
    if (aligned) begin
      check_own_ctrl(records_out.ctrl);
      walker_slot_end();
    end

    // Outside their phase the inputs carry noise. The granted flags of this slot's grant are
    // in place for the header check of phase 6.
    wait_phase(PH_DECISION + 1);
    for (int unsigned i = 0; i < NI; i++) begin
      for (int unsigned d = 0; d <= NO * NUM_SUBPORTS; d++) begin
        if (granted[i][d] !== own_granted[i][d]) begin
          fail($sformatf("slot %0d: granted flag of row %0d index %0d is %b", slot_index, i, d,
                         granted[i][d]));
        end
      end
    end
    decision = {NO{$urandom()}};
    mc_release = {NO{$urandom()}};
    #0.2;
    if (loan !== '0 || take !== '0) fail($sformatf("slot %0d: loan %b take %b outside phase 4", slot_index, loan, take));

    // Phase 7: every record of the slot lands
    wait_phase(PH_RECORD);
    if (aligned && init_done && any_regrant() && !grant_busy) begin
      fail($sformatf("slot %0d: grant_busy low with a grant set waiting", slot_index));
    end
    if (flow_on && aligned && init_done && !any_regrant() && !any_fresh() && !grant_now.valid &&
        int'(slot_index) > last_event_slot + int'(drain_time) + 1 && grant_busy) begin
      fail($sformatf("slot %0d: grant_busy high with nothing to grant", slot_index));
    end
    if (align_next) begin
      aligned = 1'b1;
      align_next = 0;
    end
    // The period changes where the model picks, ahead of phase 0
    if (period_next >= 0) begin
      refresh_period = REFRESH_PERIOD_W'(period_next);
      period_next = -1;
    end
    immediate_next = '0;
    if (random_mode) begin
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        if (k == group) continue;
        for (int unsigned o = 0; o < NO; o++) begin
          peer_records[k].uc[o] = $urandom();
          peer_records[k].uc[o].valid = ($urandom_range(0, 2) == 0);
          peer_records[k].uc[o].row = random_row();
          peer_records[k].mc[o] = $urandom();
          peer_records[k].mc[o].valid = ($urandom_range(0, 3) == 0);
          peer_records[k].mc[o].row = random_row();
        end
        peer_records[k].immediate = random_rows(10);
        peer_records[k].ctrl = random_ctrl();
        if ($urandom_range(0, 49) == 0) peer_records[k].ctrl.amount = 8'd255;
      end
      immediate_next = random_rows(10);
      if (directed_now.valid) begin
        uc_record_t r;
        ctrl_record_t c;
        r = '0;
        r.valid = directed_now.record;
        r.loan = directed_now.loan;
        r.row = INPUT_W'(local_input_row(directed_now.l));
        r.subport = SUBPORT_W'(directed_now.s);
        c = '0;
        c.kind = directed_now.kind;
        c.scope = SCOPE_DOMAIN;
        c.row = INPUT_W'(local_input_row(directed_now.l));
        c.output_index = OUTPUT_W'(directed_now.o);
        c.subport = SUBPORT_W'(directed_now.s);
        c.amount = LIMIT_W'(directed_now.amount);
        peer_records[directed_now.k].uc[directed_now.o] = r;
        peer_records[directed_now.k].ctrl = c;
        directed_now.valid = 0;
      end
    end else if (flow_on) begin
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        // Immediate releases: one bit per row
        logic [NI-1:0] bits;
        int unsigned kept [$];
        bits = '0;
        while (mc_lane[k].size() > 0) begin
          int unsigned l;
          l = mc_lane[k].pop_front();
          if (!bits[local_input_row(l)] && $urandom_range(0, 99) < 30) bits[local_input_row(l)] = 1;
          else kept.push_back(l);
        end
        mc_lane[k] = kept;
        if (k == group) immediate_next = bits;
        else peer_records[k].immediate = bits;
      end
      // Peer control records: queued grants and revokes, then regrants
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        if (k == group) continue;
        if (peer_queue[k].size() > 0 && int'(slot_index) >= last_event_slot + int'(drain_time)) begin
          peer_records[k].ctrl = peer_queue[k].pop_front();
        end else begin
          foreach (regrants[n]) begin
            if (regrants[n].k == k && regrants[n].ready_slot <= slot_index) begin
              ctrl_record_t c;
              int unsigned d;
              int unsigned amount;
              d = regrants[n].d;
              // The limit minus the occupancy after this slot's departures
              amount = limit_of[regrants[n].l][d] - queued[regrants[n].l][d] +
                  peer_departures(k, regrants[n].l, d);
              c = '0;
              c.kind = CTRL_GRANT;
              c.scope = SCOPE_DOMAIN;
              c.row = INPUT_W'(local_input_row(regrants[n].l));
              c.mc = d >= MC_DOMAIN_BASE;
              c.output_index = c.mc ? '0 : OUTPUT_W'((d / NUM_SUBPORTS) % NO);
              c.subport = c.mc ? '0 : SUBPORT_W'(d % NUM_SUBPORTS);
              c.amount = LIMIT_W'(amount);
              regrants.delete(n);
              peer_records[k].ctrl = c;
              break;
            end
          end
        end
      end
    end
    immediate = immediate_next;
    records_in[0] = own_records;
    for (int unsigned j = 0; j < XCH_PEERS; j++) records_in[j+1] = peer_records[(group+1+j)%NUM_GROUPS];
    for (int unsigned k = 0; k < NUM_GROUPS; k++) by_instance[k] = (k == group) ? own_records : peer_records[k];
    if (aligned) begin
      model_land(by_instance);
      model_pick();
    end
    immediate_sent = immediate_next;
    immediate_aligned = aligned;
    slot_index++;

    // Noise outside phase 7. In waiting clocks nothing is sent, looked up or updated.
    update_held = credit_update;
    @(negedge clk);
    while (phase == '0) begin
      if (records_out.ctrl.kind != CTRL_NONE) begin
        fail($sformatf("slot %0d: control record %p in a waiting clock", slot_index,
                       records_out.ctrl));
      end
      if (occ_query.valid !== 1'b0) fail($sformatf("slot %0d: lookup valid in a waiting clock", slot_index));
      if (loan !== '0 || take !== '0) fail($sformatf("slot %0d: loan or take in a waiting clock", slot_index));
      if (credit_update !== update_held) fail($sformatf("slot %0d: credit update changed in a waiting clock", slot_index));
      immediate = random_rows(50);
      for (int unsigned g = 0; g < NUM_GROUPS; g++) records_in[g] = {($bits(xch_records_t) / 32 + 1){$urandom()}};
      @(negedge clk);
    end
    if (!phase[0]) fail($sformatf("slot %0d: phase %b after phase 7", slot_index, phase));
    immediate = random_rows(50);

    // Phase 0: the drain's records, a setting it applies, and the lookup of this slot
    if (random_mode && $urandom_range(0, 14) == 0) begin
      revoke_drive = '0;
      revoke_drive.valid = 1;
      revoke_drive.scope = $urandom_range(0, 1) ? SCOPE_INPUT : SCOPE_OUTPUT;
      if (share_on && $urandom_range(0, 2) == 0) revoke_drive.scope = SCOPE_DOMAIN;
      revoke_drive.row = random_row();
      revoke_drive.output_index = OUTPUT_W'($urandom_range(0, NO - 1));
      if (revoke_drive.scope == SCOPE_DOMAIN) revoke_drive.subport = SUBPORT_W'($urandom_range(0, NUM_SUBPORTS - 1));
    end
    if (flip_drive >= 0) begin
      apply_flip(flip_drive);
      flip_drive = -1;
    end
    revoke_req = revoke_drive;
    grant_req = grant_drive;
    revoke_now = aligned ? revoke_drive : '0;
    grant_now = aligned ? grant_drive : '0;
    revoke_drive = '0;
    grant_drive = '0;
    query_now = occ_query;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) records_in[g] = {($bits(xch_records_t) / 32 + 1){$urandom()}};
  endtask

  // One directed slot on the domain of a plan, with an amount that reaches the wrap now and then
  task automatic directed_slot(directed_t plan, bit record, bit loan, ctrl_kind_e kind);
    directed_now = plan;
    directed_now.valid = 1;
    directed_now.record = record;
    directed_now.loan = loan;
    directed_now.kind = kind;
    directed_now.amount = ($urandom_range(0, 4) == 0) ? $urandom_range(250, 255) : $urandom_range(0, 255);
    run_slot();
  endtask

  // ---------------------------------------------------------------------------------------
  // Drains of this instance's domains

  // A mode change applied at phase 0 of the apply slot, with the new limits of the local inputs
  task automatic apply_flip(int unsigned o);
    subport_mode[o] = !subport_mode[o];
    if (share_on) share_cfg[o] = random_share();
    for (int unsigned l = 0; l < NO; l++) begin
      for (int unsigned sp = 0; sp < NUM_SUBPORTS; sp++) begin
        int unsigned dom;
        int unsigned d;
        dom = uc_domain_of(group, o, sp);
        d = o * NUM_SUBPORTS + sp;
        if (own_live(local_input_row(l), d)) begin
          limit_of[l][dom] = own_limit(local_input_row(l), d);
        end else begin
          limit_of[l][dom] = 0;
          settled[l][dom] = 0;
        end
      end
    end
  endtask

  // Slots until the grant set of row pick has gone out, then every live domain of the row
  // must have been granted
  task automatic finish_grant_set(int pick, string after);
    int unsigned slots;
    slots = 0;
    while ((any_regrant() || slots < 3) && slots < 2000) begin
      run_slot();
      slots++;
    end
    for (int unsigned d = 0; d < RowDomains; d++) begin
      if (own_live(pick, d) && !own_granted[pick][d]) begin
        fail($sformatf("row %0d index %0d not granted after %s", pick, d, after));
      end
    end
  endtask

  // Every repeat of the revokes leaves within the slots that the drain-time rule allows:
  // n * REVOKE_REPEATS slots for the repeats, plus the refresh turns among them.
  task automatic wait_repeats();
    int unsigned bound;
    int unsigned slots;
    bit left;
    bound = 0;
    for (int unsigned l = 0; l < NO; l++) begin
      int unsigned total;
      int unsigned turns;
      total = 0;
      for (int unsigned d = 0; d < ND; d++) if (m_frozen[l][d]) total += m_repeats[l][d];
      turns = (refresh_period > 1) ? (total + refresh_period - 2) / (refresh_period - 1) : total;
      if (total + turns > bound) bound = total + turns;
    end
    slots = 0;
    do begin
      left = 0;
      for (int unsigned l = 0; l < NO; l++) begin
        for (int unsigned d = 0; d < ND; d++) if (m_frozen[l][d] && m_repeats[l][d] != 0) left = 1;
      end
      if (!left) break;
      run_slot();
      slots++;
    end while (slots <= bound + 1);
    if (left) fail($sformatf("revoke repeats still left after %0d slots, bound %0d", slots, bound));
  endtask

  // A drain under traffic: the revokes (row first, then output), the wait for every repeat,
  // the setting, and the grant sets in the same order. Hold picks what the lane of output o
  // does with its queued cells: 0 nothing special, 1 they wait and one departs in the slot of
  // its grant, 2 they wait through the grants (the time-out case, whose grant is the limit
  // minus a full occupancy), 3 they go from the slot of the grant set on, one slot before
  // the first grant.
  task automatic own_drain(bit row_scope, int unsigned l, bit output_scope, int unsigned o,
                           bit flip, int unsigned hold);
    drain_scope_t row_set;
    drain_scope_t output_set;
    int unsigned  slots;
    row_set = '0;
    row_set.valid = 1;
    row_set.scope = SCOPE_INPUT;
    row_set.row = INPUT_W'(local_input_row(l));
    output_set = '0;
    output_set.valid = 1;
    output_set.scope = SCOPE_OUTPUT;
    output_set.output_index = OUTPUT_W'(o);
    if (hold != 0) lane_hold[o] = 1;
    if (row_scope) begin
      revoke_drive = row_set;
      run_slot();
    end
    if (output_scope) begin
      revoke_drive = output_set;
      run_slot();
    end
    run_slot();
    wait_repeats();
    repeat (3) run_slot();

    // Empty check of a mode change: the lanes of the output drain first
    if (flip) begin
      slots = 0;
      while (uc_lane[group][o].size() > 0 && slots < 1000) begin
        run_slot();
        slots++;
      end
      if (uc_lane[group][o].size() > 0) fail("the lane of a mode change never emptied");
      flip_drive = o;
    end

    if (hold == 1) force_percent = 100;
    if (hold == 2) force_percent = 0;
    if (row_scope) begin
      grant_drive = row_set;
      run_slot();
    end
    if (output_scope) begin
      grant_drive = output_set;
      run_slot();
    end
    if (hold == 3) lane_hold[o] = 0;
    run_slot();
    slots = 0;
    while (any_regrant() && slots < 20000) begin
      run_slot();
      slots++;
    end
    if (any_regrant()) fail("grant set never finished");
    for (int unsigned i = 0; i < NI; i++) begin
      for (int unsigned d = 0; d < RowDomains; d++) begin
        if ((row_scope && in_scope(row_set, i, d) || output_scope && in_scope(output_set, i, d)) &&
            own_live(i, d) && own_frozen[i][d]) begin
          fail($sformatf("row %0d index %0d still frozen after its drain", i, d));
        end
      end
    end
    force_percent = 30;
    repeat (5) run_slot();
    lane_hold[o] = 0;
    repeat (20) run_slot();
  endtask

  // A recall: the revoke of one unicast domain, the wait for its repeats and the grant set of
  // that one domain. With hold 1 the cells of the output wait, and one departs in the slot of
  // the grant.
  task automatic own_recall(int unsigned hold);
    drain_scope_t one;
    int unsigned  slots;
    int unsigned  row;
    int unsigned  o;
    int unsigned  sp;
    int unsigned  d;
    int           found_o;
    found_o = -1;
    for (int unsigned n = 0; n < NO; n++) begin
      if (found_o < 0 && output_enable[n] && own_shares(n) && uc_lane[group][n].size() > 0) found_o = n;
    end
    if (found_o >= 0) begin
      cell_t entry;
      o = found_o;
      entry = uc_lane[group][o][$urandom_range(0, uc_lane[group][o].size() - 1)];
      row = local_input_row(entry.local_index);
      sp = entry.subport;
    end else begin
      o = 0;
      for (int unsigned n = 0; n < NO; n++) if (output_enable[n] && own_shares(n)) o = n;
      row = local_input_row($urandom_range(0, NO - 1));
      sp = subport_mode[o] ? $urandom_range(0, NUM_SUBPORTS - 1) : 0;
    end
    d = o * NUM_SUBPORTS + sp;
    one = '0;
    one.valid = 1;
    one.scope = SCOPE_DOMAIN;
    one.row = INPUT_W'(row);
    one.output_index = OUTPUT_W'(o);
    one.subport = SUBPORT_W'(sp);
    if (hold != 0) lane_hold[o] = 1;
    revoke_drive = one;
    run_slot();
    run_slot();
    wait_repeats();
    repeat (3) run_slot();
    if (own_live(row, d) && !own_frozen[row][d]) fail($sformatf("recalled row %0d index %0d not frozen", row, d));
    if (hold == 1) force_percent = 100;
    grant_drive = one;
    run_slot();
    run_slot();
    slots = 0;
    while (any_regrant() && slots < 2000) begin
      run_slot();
      slots++;
    end
    if (any_regrant()) fail("the grant of a recall never went out");
    if (own_live(row, d) && own_frozen[row][d]) fail($sformatf("row %0d index %0d still frozen after its recall", row, d));
    force_percent = 30;
    lane_hold[o] = 0;
    repeat (10) run_slot();
  endtask

  // ---------------------------------------------------------------------------------------
  // Walk model
  // The walker registers its settings on entry, so a setting driven in phase k arrives in
  // phase k + 1. We keep what those registers hold in each clock, the grants since each domain
  // became live and the enable wait, and make the choice of phase 5 by the rule: the first
  // fresh domain in domain order among those live at phase 5, when the wait is over and no
  // enable arrives in that clock. The domain is looked up at phase 0 of the next slot and
  // granted there when the walk is open at phase 3 and it still waits for its grant.

  localparam int unsigned WalkKinds = 4;
  localparam int unsigned McIndex = NO * NUM_SUBPORTS;

  logic [NI-1:0] walk_input;
  logic [NO-1:0] walk_output;
  logic [NO-1:0] walk_mode;
  logic [NI-1:0] walk_mc;
  bit            walk_granted [NI][RowDomains];
  int unsigned   walk_wait;
  int unsigned   walk_rounds;
  int unsigned   walk_grants;
  int unsigned   walk_lookups;
  int unsigned   walk_prop_checks;
  // Choices that the live sets of phase 6 would have changed, by kind and DRAIN_TIME (2 or more
  // counted as 2), and the rounds that must reach one
  int unsigned   walk_reached [WalkKinds][3];
  int unsigned   walk_floor [WalkKinds][3];

  function automatic bit walk_live(int unsigned row, int unsigned d);
    if (!walk_input[row]) return 0;
    if (d == McIndex) return walk_mc[row];
    return walk_output[d / NUM_SUBPORTS] && (d % NUM_SUBPORTS == 0 || walk_mode[d / NUM_SUBPORTS]);
  endfunction

  function automatic bit walk_fresh(int unsigned row, int unsigned d);
    return walk_live(row, d) && !walk_granted[row][d];
  endfunction

  // First fresh domain in domain order from row start on, or inside that row alone
  function automatic bit walk_first(int unsigned start, bit one_row, output int row, output int d);
    row = -1;
    d = -1;
    for (int unsigned i = start; i < NI; i++) begin
      if (walk_input[i]) begin
        for (int unsigned n = 0; n < RowDomains; n++) begin
          if (walk_fresh(i, n)) begin
            row = i;
            d = n;
            return 1;
          end
        end
      end
      if (one_row) return 0;
    end
    return 0;
  endfunction

  function automatic string walk_name(int unsigned row, int unsigned d);
    if (d == McIndex) return $sformatf("(%0d, multicast)", row);
    return $sformatf("(%0d, %0d, %0d)", row, d / NUM_SUBPORTS, d % NUM_SUBPORTS);
  endfunction

  function automatic ctrl_record_t walk_record(int unsigned row, int unsigned d);
    ctrl_record_t c;
    c = '0;
    c.kind = CTRL_GRANT;
    c.scope = SCOPE_DOMAIN;
    c.mc = d == McIndex;
    c.row = INPUT_W'(row);
    c.output_index = c.mc ? '0 : OUTPUT_W'(d / NUM_SUBPORTS);
    c.subport = c.mc ? '0 : SUBPORT_W'(d % NUM_SUBPORTS);
    c.amount = LIMIT_W'(own_limit(row, d));
    return c;
  endfunction

  // One round after a reset with the upper half of the group's ports enabled (ports 8 to 15 in
  // group 0 at full size). The setting of the kind is driven so that it arrives in the given
  // phase of the slot whose phase 5 choice is domain number target of the first walked row:
  //   0 the enable of the group's first port (its input and its output)
  //   1 a disable of the walked row's input
  //   2 sub-port mode on the first walked output
  //   3 a multicast area of 0 on the walked row
  // In the chip only an enable can arrive there, since a disable, a mode change and a resize of
  // a live port apply under the hold of a drain. Kinds 1 to 3 check at the unit that the
  // candidates are exactly the fresh domains of phase 5.
  task automatic walk_round(int unsigned kind, int unsigned drain, int unsigned arrival,
                            int unsigned target);
    int unsigned   half;
    int unsigned   base;
    int unsigned   walked_row;
    int unsigned   index;
    int unsigned   slot;
    int unsigned   quiet;
    int unsigned   limit;
    int unsigned   errors_before;
    int            change_slot;
    bit            applied;
    bit            finished;
    bit            arrives;
    bit            open;
    bit            grant_due;
    int            pick_row;
    int            pick_index;
    int            due_row;
    int            due_index;
    ctrl_record_t  want;
    logic [NI-1:0] next_input;
    logic [NO-1:0] next_output;
    logic [NO-1:0] next_mode;
    logic [NI-1:0] next_mc;
    logic [NI-1:0] last_input;
    logic [NO-1:0] last_output;
    logic [NO-1:0] last_mode;
    logic [NI-1:0] last_mc;

    half = NO / 2;
    base = group * NO;
    walked_row = base + half;

    // Reset, aligned from the first clock, no traffic and no drain
    @(negedge clk);
    rst_n = 1'b0;
    aligned = 1'b1;
    init_done = 1'b1;
    strobe_permille = 0;
    phase_strobe = 1'b0;
    input_enable = '0;
    output_enable = '0;
    for (int unsigned k = half; k < NO; k++) begin
      input_enable[base + k] = 1'b1;
      output_enable[k] = 1'b1;
    end
    subport_mode = '0;
    share_cfg = '0;
    for (int unsigned i = 0; i < NI; i++) begin
      mc_area[i] = COUNT_W'(2);
      mc_limit[i] = LIMIT_W'(2);
    end
    for (int unsigned o = 0; o < NO; o++) uc_limit[o] = LIMIT_W'(3);
    drain_time = DRAIN_TIME_W'(drain);
    revoke_req = '0;
    grant_req = '0;
    decision = '0;
    mc_release = '0;
    immediate = '0;
    records_in = '0;
    uc_occupancy = '0;
    mc_occupancy = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    walk_input = '0;
    walk_output = '0;
    walk_mode = '0;
    walk_mc = '0;
    foreach (walk_granted[i, d]) walk_granted[i][d] = 0;
    walk_wait = 0;
    last_input = '0;
    last_output = '0;
    last_mode = '0;
    last_mc = '0;
    next_input = input_enable;
    next_output = output_enable;
    next_mode = subport_mode;
    for (int unsigned i = 0; i < NI; i++) next_mc[i] = mc_area[i] != '0;
    case (kind)
      0: index = (target < half) ? (half + target) * NUM_SUBPORTS : McIndex;
      3: index = McIndex;
      default: index = (half + target) * NUM_SUBPORTS;
    endcase
    slot = 0;
    quiet = 0;
    change_slot = -1;
    applied = 0;
    finished = 0;
    grant_due = 0;
    pick_row = -1;
    pick_index = -1;
    due_row = -1;
    due_index = -1;
    limit = SLOT_CYCLES * (2 * NI * RowDomains / NO + drain + 40);
    errors_before = rdg_unit_check_pkg::errors;

    // A round ends with the slot of its first mismatch, after which the model and the walker
    // hold different grants.
    for (int unsigned cycle = 0; cycle < limit && !finished; cycle++) begin
      int unsigned phase_index;
      @(negedge clk);
      walk_input = next_input;
      walk_output = next_output;
      walk_mode = next_mode;
      walk_mc = next_mc;
      if (!$onehot(phase)) begin
        fail($sformatf("walk part: phase %b in an aligned slot without strobes", phase));
        break;
      end
      phase_index = $clog2(phase);
      if (phase_index == 0) slot++;
      arrives = |(walk_input & ~last_input) || |(walk_output & ~last_output);
      open = walk_wait == 0 && !arrives;

      case (phase_index)
        0: begin
          due_row = pick_row;
          due_index = pick_index;
          pick_row = -1;
          pick_index = -1;
          if (due_row >= 0) begin
            walk_lookups++;
            if (occ_query.valid !== 1'b1 || occ_query.row != INPUT_W'(due_row) ||
                occ_query.output_index != ((due_index == McIndex) ? '0 : OUTPUT_W'(due_index / NUM_SUBPORTS))) begin
              fail($sformatf("walk part, kind %0d, DRAIN_TIME %0d, arrival in phase %0d: slot %0d looks up %p, expected the crosspoint of %s",
                             kind, drain, arrival, slot, occ_query, walk_name(due_row, due_index)));
            end
          end else if (occ_query.valid !== 1'b0) begin
            fail($sformatf("walk part, kind %0d, DRAIN_TIME %0d, arrival in phase %0d: slot %0d looks up %p with no choice",
                           kind, drain, arrival, slot, occ_query));
          end
        end
        3: grant_due = due_row >= 0 && open && walk_fresh(due_row, due_index);
        PH_DECISION: begin
          want = grant_due ? walk_record(due_row, due_index) : '0;
          if (records_out.ctrl !== want) begin
            fail($sformatf("walk part, kind %0d, DRAIN_TIME %0d, arrival in phase %0d: slot %0d sends %p, expected %p",
                           kind, drain, arrival, slot, records_out.ctrl, want));
          end
          if (grant_due) begin
            walk_granted[due_row][due_index] = 1;
            walk_grants++;
          end
          grant_due = 0;
        end
        5: if (open) void'(walk_first(0, 0, pick_row, pick_index));
        6: begin
          int alt_row;
          int alt_index;
          if (pick_row >= 0) begin
            void'(walk_first(pick_row, 1, alt_row, alt_index));
            if (alt_index != pick_index) walk_reached[kind][(drain > 2) ? 2 : drain]++;
          end
        end
        default: ;
      endcase

      // End of the clock: grants of domains that stopped being live go, an enable restarts the
      // wait, and phase 0 counts it down
      if (walk_input != last_input || walk_output != last_output || walk_mode != last_mode ||
          walk_mc != last_mc) begin
        foreach (walk_granted[i, d]) if (!walk_live(i, d)) walk_granted[i][d] = 0;
      end
      if (arrives) walk_wait = drain;
      else if (phase_index == 0 && walk_wait > 0) walk_wait--;
      last_input = walk_input;
      last_output = walk_output;
      last_mode = walk_mode;
      last_mc = walk_mc;

      // The slot of the change is the one whose phase 5 picks the target
      if (phase_index == PH_DECISION) begin
        int next_row;
        int next_index;
        bit any;
        any = walk_first(0, 0, next_row, next_index);
        if (change_slot < 0 && walk_wait == 0 && any && next_row == walked_row &&
            next_index == index) begin
          change_slot = slot;
        end
        if (applied && !any && slot > change_slot + drain + 2) quiet++;
        else quiet = 0;
        finished = quiet >= 3;
      end
      if (!applied && change_slot == slot && phase_index == arrival - 1) begin
        case (kind)
          0: begin
            input_enable[base] = 1'b1;
            output_enable[0] = 1'b1;
          end
          1: input_enable[walked_row] = 1'b0;
          2: subport_mode[half] = 1'b1;
          default: mc_area[walked_row] = '0;
        endcase
        applied = 1;
      end
      next_input = init_done ? input_enable : '0;
      next_output = init_done ? output_enable : '0;
      next_mode = subport_mode;
      for (int unsigned i = 0; i < NI; i++) next_mc[i] = mc_area[i] != '0;
      if (phase_index == SLOT_CYCLES - 1 && rdg_unit_check_pkg::errors != errors_before) break;
    end

    if (rdg_unit_check_pkg::errors == errors_before) begin
      if (!applied) begin
        fail($sformatf("walk part, kind %0d, DRAIN_TIME %0d: the walk never chose %s", kind, drain,
                       walk_name(walked_row, index)));
      end else if (!finished) begin
        fail($sformatf("walk part, kind %0d, DRAIN_TIME %0d, arrival in phase %0d: the walk did not finish",
                       kind, drain, arrival));
      end
    end
    if (arrival == 6) walk_floor[kind][(drain > 2) ? 2 : drain]++;
    walk_prop_checks += dut.u_grant.u_walk_props.checks;
    walk_rounds++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Configuration helpers

  function automatic share_cfg_t random_share();
    share_cfg_t cfg;
    cfg.enable = $urandom_range(0, 3) != 0;
    cfg.guarantee = GUARANTEE_W'($urandom_range(0, GUARANTEE_MAX));
    cfg.shift = SHARE_SHIFT_W'($urandom());
    return cfg;
  endfunction

  task automatic set_own_config(bit randomize_all);
    for (int unsigned i = 0; i < NI; i++) begin
      mc_area[i] = COUNT_W'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, MC_AREA_MAX));
      mc_limit[i] = LIMIT_W'($urandom_range(1, 80));
    end
    for (int unsigned o = 0; o < NO; o++) begin
      uc_limit[o] = LIMIT_W'($urandom_range(1, 255));
      subport_mode[o] = $urandom_range(0, 1);
      if (share_on) begin
        // Small limits too, so that UC_LIMIT clamps G
        if ($urandom_range(0, 2) == 0) uc_limit[o] = LIMIT_W'($urandom_range(1, 12));
        subport_mode[o] = $urandom_range(0, 3) != 0;
        share_cfg[o] = random_share();
      end
    end
    // Output 0 clamps G to a quarter of the unicast range and output 1 to its UC_LIMIT
    if (share_on && NO > 1) begin
      subport_mode[0] = 1'b1;
      share_cfg[0] = '{enable: 1'b1, guarantee: GUARANTEE_W'(GUARANTEE_MAX), shift: SHARE_SHIFT_W'($urandom())};
      subport_mode[1] = 1'b1;
      share_cfg[1] = '{enable: 1'b1, guarantee: GUARANTEE_W'(GUARANTEE_MAX), shift: SHARE_SHIFT_W'($urandom())};
      uc_limit[1] = LIMIT_W'($urandom_range(1, 3));
    end
  endtask

  task automatic note_event();
    last_event_slot = slot_index;
  endtask

  // ---------------------------------------------------------------------------------------

  initial begin
    int unsigned slots;
    int unsigned group_arg;

    if (!$value$plusargs("group=%d", group_arg)) group_arg = 1;
    group = GROUP_W'(group_arg);
    share_on = $test$plusargs("share");
    share_cfg = '0;
    cover_loan_landed = 0;
    cover_loan_records = 0;
    cover_take_departures = 0;
    cover_share_grant = 0;
    cover_share_departed = 0;
    cover_share_zero = 0;
    cover_share_over = 0;
    cover_g_field = 0;
    cover_g_quarter = 0;
    cover_g_limit = 0;
    cover_domain_revoke = 0;
    cover_domain_grant = 0;
    loan_events = 0;
    take_events = 0;
    hold_domain_valid = 0;
    domain_set_valid = 0;
    rst_n = 1'b0;
    aligned = 1'b0;
    align_next = 0;
    period_next = -1;
    init_done = 1'b0;
    input_enable = '0;
    output_enable = '0;
    subport_mode = '0;
    mc_area = '0;
    uc_limit = '1;
    mc_limit = '1;
    drain_time = DRAIN_TIME_W'(20);
    if (share_on) begin
      for (int unsigned o = 0; o < NO; o++) begin
        subport_mode[o] = $urandom_range(0, 3) != 0;
        share_cfg[o] = random_share();
      end
    end
    refresh_period = REFRESH_PERIOD_W'(5);
    decision = '0;
    mc_release = '0;
    immediate = '0;
    records_in = '0;
    flow_on = 0;
    sending = 0;
    random_mode = 1;
    slot_index = 0;
    last_event_slot = 0;
    own_grants = 0;
    first_grant_slot = -1;
    immediate_sent = '0;
    immediate_aligned = 0;
    foreach (own_granted[i, d]) begin
      own_granted[i][d] = 0;
      own_regrant[i][d] = 0;
      own_frozen[i][d] = 1;
    end
    hold_row_valid = 0;
    hold_output_valid = 0;
    hold_domain_valid = 0;
    domain_set_valid = 0;
    revoke_drive = '0;
    grant_drive = '0;
    revoke_now = '0;
    grant_now = '0;
    query_now = '0;
    flip_drive = -1;
    expect_set_grant = 0;
    revoke_req = '0;
    grant_req = '0;
    uc_occupancy = '0;
    mc_occupancy = '0;
    force_percent = 30;
    own_revokes = 0;
    set_grants = 0;
    cover_correction = 0;
    cover_zero_grant = 0;
    cover_clamp = 0;
    cover_held_skip = 0;
    cover_revoke_over_grant = 0;
    last_set_grant_slot = -1;
    foreach (lane_hold[o]) lane_hold[o] = 0;
    foreach (other_occ[i, o, sp]) other_occ[i][o][sp] = $urandom_range(1, XP_DEPTH / 4 + 2);
    foreach (other_mc_occ[i]) other_mc_occ[i] = $urandom_range(0, MC_AREA_MAX / 8 + 2);
    foreach (queued[l, d]) begin
      queued[l][d] = 0;
      if_credit[l][d] = 0;
      if_last[l][d] = 0;
      limit_of[l][d] = 0;
      settled[l][d] = 0;
    end
    model_reset();
    cover_turn_over_revoke = 0;
    cover_revoke_over_changed = 0;
    cover_wrap = 0;
    cover_four_sources = 0;
    cover_absorbed = 0;
    cover_grant_after_revoke = 0;
    cover_refresh_of_frozen = 0;
    cover_grant_beside_loan = 0;
    cover_grant_beside_plain = 0;
    cover_grant_absorbing_loan = 0;
    directed_now.valid = 0;
    directed_check = 0;
    directed_total_checks = 0;
    invariant_checks = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Unaligned slots: nothing lands and nothing is picked
    strobe_permille = 4;
    repeat (3) run_slot();
    align_next = 1;

    // Part 1: random records from all four sources, at several refresh periods
    begin
      automatic int unsigned periods [5] = '{5, 1, 3, 2, 7};
      foreach (periods[p]) begin
        period_next = periods[p];
        slots = (NUM_DOMAINS > 100) ? 400 : 250;
        repeat (slots) run_slot();
      end
    end
    period_next = 0;
    repeat (50) run_slot();
    $display("random part: turn over revoke %0d, revoke over changed %0d, wraps %0d, four sources %0d, absorbed %0d, grant after revoke %0d, refresh of frozen %0d",
             cover_turn_over_revoke, cover_revoke_over_changed, cover_wrap, cover_four_sources,
             cover_absorbed, cover_grant_after_revoke, cover_refresh_of_frozen);
    if (cover_turn_over_revoke == 0 || cover_revoke_over_changed == 0 || cover_wrap == 0 ||
        cover_four_sources == 0 || cover_absorbed == 0 || cover_grant_after_revoke == 0 ||
        cover_refresh_of_frozen == 0) begin
      fail("the random part missed a case");
    end

    // Part 2: reset in mid-traffic, then the credit flow
    @(negedge clk);
    rst_n = 1'b0;
    aligned = 1'b0;
    random_mode = 0;
    model_reset();
    foreach (own_granted[i, d]) begin
      own_granted[i][d] = 0;
      own_regrant[i][d] = 0;
      own_frozen[i][d] = 1;
    end
    hold_row_valid = 0;
    hold_output_valid = 0;
    hold_domain_valid = 0;
    domain_set_valid = 0;
    expect_set_grant = 0;
    revoke_drive = '0;
    grant_drive = '0;
    immediate_sent = '0;
    immediate_aligned = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    refresh_period = REFRESH_PERIOD_W'(9);
    drain_time = DRAIN_TIME_W'(12);
    flow_on = 1;
    sending = 1;
    set_own_config(1);
    for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
      peer_mc_area[k] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 20);
      for (int unsigned o = 0; o < NO; o++) begin
        peer_port_enable[k][o] = $urandom_range(0, 3) != 0;
        peer_subport_mode[k][o] = $urandom_range(0, 1);
      end
    end
    // Every local input, some other rows and about three quarters of the outputs
    input_enable = random_rows(share_on ? 40 : 60);
    for (int unsigned l = 0; l < NO; l++) input_enable[local_input_row(l)] = 1'b1;
    for (int unsigned o = 0; o < NO; o++) output_enable[o] = $urandom_range(0, 3) != 0;
    if (share_on) output_enable[0] = 1'b1;
    // The sweep outlasts the drain time here, so that a domain taken as live before the
    // sweep ends would be granted inside it.
    repeat (2) run_slot();
    align_next = 1;
    repeat (drain_time + 6) run_slot();
    if (own_grants != 0) fail("grant before the init sweep ended");
    init_done = 1'b1;
    note_event();
    for (int unsigned l = 0; l < NO; l++) begin
      for (int unsigned d = 0; d <= NO * NUM_SUBPORTS; d++) begin
        int unsigned dom;
        dom = (d == NO * NUM_SUBPORTS) ? mc_domain_of(group) : uc_domain_of(group, d / NUM_SUBPORTS, d % NUM_SUBPORTS);
        if (own_live(local_input_row(l), d)) limit_of[l][dom] = own_limit(local_input_row(l), d);
      end
    end
    queue_peer_grants();
    run_slot();
    if (!grant_busy) fail("grant_busy low during the wait");
    repeat (drain_time + 2) run_slot();
    if (first_grant_slot != last_event_slot + int'(drain_time) + 1) begin
      fail($sformatf("first grant in slot %0d after an enable in slot %0d", first_grant_slot,
                     last_event_slot));
    end

    // Traffic while the grants go out
    slots = 0;
    while ((grant_busy || slots < 200) && slots < 20000) begin
      run_slot();
      slots++;
    end
    if (grant_busy) fail("grant walker never finished");
    for (int unsigned i = 0; i < NI; i++) begin
      for (int unsigned d = 0; d <= NO * NUM_SUBPORTS; d++) begin
        if (own_live(i, d) && !own_granted[i][d]) fail($sformatf("row %0d index %0d never granted", i, d));
      end
    end

    // A new output port makes more domains live
    begin
      int unsigned pick;
      pick = NO;
      for (int unsigned o = 0; o < NO; o++) if (!output_enable[o] && pick == NO) pick = o;
      if (pick < NO) begin
        for (int unsigned l = 0; l < NO; l++) begin
          for (int unsigned s = 0; s < NUM_SUBPORTS; s++) begin
            int unsigned dom;
            dom = uc_domain_of(group, pick, s);
            if (limit_of[l][dom] == 0 && (s == 0 || subport_mode[pick])) begin
              limit_of[l][dom] = own_limit(local_input_row(l), pick * NUM_SUBPORTS + s);
            end
          end
        end
        output_enable[pick] = 1'b1;
        note_event();
        repeat (drain_time + 3) run_slot();
        slots = 0;
        while ((grant_busy || slots < 100) && slots < 20000) begin
          run_slot();
          slots++;
        end
        if (grant_busy) fail("grant walker never finished after the new port");
        for (int unsigned i = 0; i < NI; i++) begin
          for (int unsigned d = 0; d <= NO * NUM_SUBPORTS; d++) begin
            if (own_live(i, d) && !own_granted[i][d]) fail($sformatf("row %0d index %0d not granted after the change", i, d));
          end
        end
      end
    end

    // Peer resyncs under traffic: one domain, one output and one input
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned k;
      int unsigned l;
      int unsigned o;
      ctrl_scope_e scope;
      k = (group + 1 + round % 3) % NUM_GROUPS;
      l = $urandom_range(0, NO - 1);
      o = $urandom_range(0, NO - 1);
      scope = ctrl_scope_e'(round % 3);
      peer_revoke(k, scope, l, o, 0, round == 3);
      schedule_regrants(k, scope, l, o, 0, round == 3);
      slots = 0;
      while ((regrants.size() > 0 || slots < 30) && slots < 20000) begin
        run_slot();
        slots++;
      end
      if (regrants.size() > 0) fail("regrants left over");
    end

    // Drains of this instance under traffic: mode changes both ways, resyncs with a departure
    // in the slot of the grant and one slot before it, a resync of a row and an output, and a
    // time-out
    begin
      int unsigned o;
      o = 0;
      for (int unsigned n = 0; n < NO; n++) if (output_enable[n]) o = n;
      own_drain(0, 0, 1, o, 1, 0);
      own_drain(0, 0, 1, o, 0, 1);
      own_drain(0, 0, 1, o, 0, 3);
      own_drain(1, $urandom_range(0, NO - 1), 1, o, 0, 0);
      own_drain(0, 0, 1, o, 0, 2);
      own_drain(1, $urandom_range(0, NO - 1), 0, o, 0, 1);
      own_drain(0, 0, 1, o, 1, 0);
    end

    // Recalls of single domains, with and without a departure in the slot of the grant
    if (share_on) begin
      for (int unsigned round = 0; round < 8; round++) own_recall(round % 2);
    end

    // An enable wait that runs out while a drain holds the new domains: none is granted until
    // the grant set of the drain
    begin
      int pick;
      drain_scope_t row_set;
      drain_scope_t output_set;
      pick = -1;
      for (int unsigned i = 0; i < NI; i++) if (!is_local_row(i) && !input_enable[i] && pick < 0) pick = i;
      if (pick >= 0) begin
        input_enable[pick] = 1'b1;
        note_event();
        run_slot();
        row_set = '0;
        row_set.valid = 1;
        row_set.scope = SCOPE_INPUT;
        row_set.row = INPUT_W'(pick);
        revoke_drive = row_set;
        run_slot();
        run_slot();
        repeat (drain_time + 4) run_slot();
        for (int unsigned d = 0; d < RowDomains; d++) begin
          if (own_live(pick, d) && own_granted[pick][d]) fail($sformatf("held row %0d index %0d granted", pick, d));
        end
        if (grant_busy) fail("grant_busy high with only held domains");
        grant_drive = row_set;
        run_slot();
        // A revoke of an output takes a slot in the middle of the grant set
        run_slot();
        output_set = '0;
        output_set.valid = 1;
        output_set.scope = SCOPE_OUTPUT;
        output_set.output_index = OUTPUT_W'($urandom_range(0, NO - 1));
        revoke_drive = output_set;
        run_slot();
        run_slot();
        wait_repeats();
        grant_drive = output_set;
        run_slot();
        finish_grant_set(pick, "its hold");
      end
    end

    // A drain that revokes a disabled port, and the port is enabled with a shorter wait
    // before the drain's grant set: the walk leaves the row's domains to the grant set, and
    // each is granted once
    begin
      int pick;
      int unsigned saved_time;
      drain_scope_t row_set;
      pick = -1;
      for (int unsigned i = 0; i < NI; i++) if (!is_local_row(i) && !input_enable[i] && pick < 0) pick = i;
      if (pick < 0) fail("no disabled row left for the enable in a drain");
      else begin
        saved_time = drain_time;
        drain_time = DRAIN_TIME_W'(400);
        run_slot();
        row_set = '0;
        row_set.valid = 1;
        row_set.scope = SCOPE_INPUT;
        row_set.row = INPUT_W'(pick);
        revoke_drive = row_set;
        run_slot();
        repeat (4) run_slot();
        drain_time = DRAIN_TIME_W'(6);
        input_enable[pick] = 1'b1;
        note_event();
        repeat (drain_time + 10) run_slot();
        for (int unsigned d = 0; d < RowDomains; d++) begin
          if (own_live(pick, d) && own_granted[pick][d]) begin
            fail($sformatf("row %0d index %0d granted by the walk during its drain", pick, d));
          end
        end
        grant_drive = row_set;
        run_slot();
        finish_grant_set(pick, "its drain");
        drain_time = DRAIN_TIME_W'(saved_time);
      end
    end

    // Drain: no new cells, every cell departs and every settled domain is back at its limit
    sending = 0;
    repeat (ND + 200) run_slot();
    for (int unsigned l = 0; l < NO; l++) begin
      for (int unsigned d = 0; d < ND; d++) begin
        if (settled[l][d] && (queued[l][d] != 0 || if_credit[l][d] != limit_of[l][d])) begin
          fail($sformatf("input %0d domain %0d ends with %0d credits and %0d queued, limit %0d", l,
                         d, if_credit[l][d], queued[l][d], limit_of[l][d]));
        end
        if (limit_of[l][d] != 0 && !settled[l][d]) fail($sformatf("input %0d domain %0d never settled", l, d));
      end
    end

    $display("flow part: %0d own grants, %0d invariant checks, first grant in slot %0d",
             own_grants, invariant_checks, first_grant_slot);
    $display("drains: %0d own revokes, %0d set grants, %0d corrected, %0d zero, %0d clamped, %0d held, %0d revokes in a set",
             own_revokes, set_grants, cover_correction, cover_zero_grant, cover_clamp,
             cover_held_skip, cover_revoke_over_grant);
    if (invariant_checks == 0) fail("no invariant was checked");
    if (own_revokes == 0 || set_grants == 0 || cover_correction + cover_share_departed == 0 ||
        cover_zero_grant + cover_share_zero == 0 || cover_clamp + cover_share_over == 0 ||
        cover_held_skip == 0 || cover_revoke_over_grant == 0) begin
      fail("the drain part missed a case");
    end
    if (share_on) begin
      $display("sharing: %0d loan records, %0d landed, %0d take-backs, %0d loan and %0d take events, %0d sharing grants, %0d with a departure, %0d of zero, %0d over G, G from field %0d, quarter %0d, limit %0d, %0d domain revokes, %0d domain grants",
               cover_loan_records, cover_loan_landed, cover_take_departures, loan_events,
               take_events, cover_share_grant, cover_share_departed, cover_share_zero,
               cover_share_over, cover_g_field, cover_g_quarter, cover_g_limit,
               cover_domain_revoke, cover_domain_grant);
      if (cover_loan_records == 0 || cover_loan_landed == 0 || cover_take_departures == 0 ||
          loan_events == 0 || take_events == 0 || cover_share_grant == 0 ||
          cover_share_departed == 0 || cover_share_zero == 0 || cover_g_field == 0 ||
          cover_g_quarter == 0 || cover_g_limit == 0 || cover_domain_revoke == 0 ||
          cover_domain_grant == 0) begin
        fail("the sharing part missed a case");
      end
    end
    strobe_permille = 0;
    phase_strobe = 1'b0;
    $display("strobes out of phase: %0d edges, %0d waiting clocks, %0d waits moved", strobe_edges,
             waiting_clocks, moved_waits);
    if (waiting_clocks == 0 || moved_waits == 0) fail("no stretched slot, or no wait moved by a second strobe");

    // Part 3: aligned from the first clock after a reset, with nothing enabled. The first
    // phase 3 comes before any phase 7, so no walker register may still ask for a grant.
    @(negedge clk);
    rst_n = 1'b0;
    flow_on = 0;
    sending = 0;
    random_mode = 0;
    input_enable = '0;
    output_enable = '0;
    revoke_drive = '0;
    grant_drive = '0;
    // The noise of a decision never carries both flags at a sharing crosspoint
    if (share_on) decision = '0;
    repeat (3) @(negedge clk);
    aligned = 1'b1;
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < 3 * SLOT_CYCLES; cycle++) begin
      @(negedge clk);
      if (records_out.ctrl.kind != CTRL_NONE) begin
        fail($sformatf("control record %p in clock %0d after a reset with nothing enabled",
                       records_out.ctrl, cycle));
      end
    end

    // Part 4: aligned from the first clock after a reset, with input 0 and output 0 enabled, a
    // drain time of 0 and the init sweep ending in phase 1 of the first slot. Its phase 3 comes
    // before any phase 7, so the walker has chosen nothing and the slot carries no grant. Slot
    // strobes every six clocks from its phase 6 on then hold the counter in waiting clocks,
    // in which nothing is sent or looked up. The choice of phase 7 waits through them, the
    // first slot after the wait looks up row 0 and output 0 in phase 0, and the one live
    // domain gets exactly one grant of its limit, in that slot.
    begin
      int unsigned grants;
      int unsigned slot_count;
      int unsigned strobes;
      int unsigned since_edge;
      int unsigned waits;
      int unsigned clocks;
      int grant_slot;
      bit looked_up;
      @(negedge clk);
      rst_n = 1'b0;
      strobe_permille = 0;
      phase_strobe = 1'b0;
      init_done = 1'b0;
      aligned = 1'b0;
      input_enable = '0;
      input_enable[0] = 1'b1;
      output_enable = '0;
      output_enable[0] = 1'b1;
      subport_mode = '0;
      mc_area = '0;
      uc_limit = '1;
      uc_limit[0] = LIMIT_W'(5);
      drain_time = '0;
      revoke_req = '0;
      grant_req = '0;
      uc_occupancy = '0;
      mc_occupancy = '0;
      decision = '0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      aligned = 1'b1;
      grants = 0;
      slot_count = 0;
      strobes = $urandom_range(3, 8);
      since_edge = 0;
      waits = 0;
      grant_slot = -1;
      looked_up = 0;
      // The bound is taken before the loop, which counts the strobes down.
      clocks = 6 * SLOT_CYCLES + 6 * strobes;
      for (int unsigned cycle = 0; cycle < clocks; cycle++) begin
        @(negedge clk);
        if (phase[0] && cycle > 0) slot_count++;
        if (phase[1] && slot_count == 0) init_done = 1'b1;
        if (phase[6] && slot_count == 0) begin
          phase_strobe = 1'b1;
          since_edge = 0;
        end else if (strobes > 1 && since_edge == 5 && phase == '0) begin
          phase_strobe = 1'b1;
          since_edge = 0;
          strobes--;
        end else begin
          phase_strobe = 1'b0;
          since_edge++;
        end
        if (phase == '0) begin
          waits++;
          if (occ_query.valid !== 1'b0) fail("part 4: lookup valid in a waiting clock");
        end
        if (phase[0] && slot_count == 1) begin
          looked_up = occ_query.valid === 1'b1 && occ_query.row == '0 && occ_query.output_index == '0;
        end
        if (records_out.ctrl.kind == CTRL_GRANT) begin
          grants++;
          if (grant_slot < 0) grant_slot = slot_count;
          if (!phase[PH_DECISION]) fail("part 4: grant outside phase 4");
          if (records_out.ctrl.scope != SCOPE_DOMAIN || records_out.ctrl.mc ||
              records_out.ctrl.row != '0 || records_out.ctrl.output_index != '0 ||
              records_out.ctrl.subport != '0 || records_out.ctrl.amount != LIMIT_W'(5)) begin
            fail($sformatf("part 4: grant %p, expected row 0, output 0, sub-port 0, amount 5",
                           records_out.ctrl));
          end
        end else if (records_out.ctrl.kind != CTRL_NONE) begin
          fail($sformatf("part 4: control record %p", records_out.ctrl));
        end
      end
      phase_strobe = 1'b0;
      $display("part 4: %0d waiting clocks, %0d slots, grant in slot %0d", waits, slot_count,
               grant_slot);
      if (!init_done) fail("the init sweep never ended in part 4");
      if (waits < 2 * SLOT_CYCLES) fail("part 4: the strobes did not hold the counter");
      if (grant_slot == 0) fail("part 4: grant in the slot in which the enable took effect");
      if (grants != 1 || grant_slot != 1) begin
        fail($sformatf("part 4: %0d grants of the one live domain, the first in slot %0d, expected one in slot 1",
                       grants, grant_slot));
      end
      if (!looked_up) fail("part 4: no lookup of row 0 and output 0 in phase 0 after the wait");
    end

    // Part 5: random records again after a reset, with directed landings of grants on unfrozen
    // peer domains beside a record of the same domain, and loans in the landing before and
    // after a grant. Every total of the coalescer is compared in every slot. The part comes
    // after parts 1 to 4, so that the slots it adds leave their random choices as they were.
    begin
      int unsigned beside_loan_before;
      int unsigned beside_plain_before;
      int unsigned absorbing_before;
      beside_loan_before = cover_grant_beside_loan;
      beside_plain_before = cover_grant_beside_plain;
      absorbing_before = cover_grant_absorbing_loan;
      @(negedge clk);
      rst_n = 1'b0;
      aligned = 1'b0;
      init_done = 1'b0;
      input_enable = '0;
      output_enable = '0;
      flow_on = 0;
      sending = 0;
      random_mode = 1;
      model_reset();
      foreach (own_granted[i, d]) begin
        own_granted[i][d] = 0;
        own_regrant[i][d] = 0;
        own_frozen[i][d] = 1;
      end
      hold_row_valid = 0;
      hold_output_valid = 0;
      hold_domain_valid = 0;
      domain_set_valid = 0;
      expect_set_grant = 0;
      revoke_drive = '0;
      grant_drive = '0;
      immediate_sent = '0;
      immediate_aligned = 0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      strobe_permille = 4;
      repeat (2) run_slot();
      align_next = 1;
      period_next = 4;
      run_slot();
      directed_check = 1;
      repeat (100) run_slot();
      for (int unsigned round = 0; round < DirectedRounds; round++) begin
        directed_t plan;
        plan.valid = 0;
        plan.record = 0;
        plan.loan = 0;
        plan.kind = CTRL_NONE;
        plan.amount = 0;
        plan.k = (group + 1 + round % (NUM_GROUPS - 1)) % NUM_GROUPS;
        plan.l = $urandom_range(0, NO - 1);
        plan.o = $urandom_range(0, NO - 1);
        plan.s = $urandom_range(0, NUM_SUBPORTS - 1);

        // Unfreeze, then a loan in the landing before a grant
        directed_slot(plan, 0, 0, CTRL_GRANT);
        directed_slot(plan, 1, 1, CTRL_NONE);
        directed_slot(plan, 0, 0, CTRL_GRANT);

        // A loan and a plain record in the landing of a grant
        directed_slot(plan, 1, 1, CTRL_GRANT);
        directed_slot(plan, 1, 0, CTRL_GRANT);
        directed_slot(plan, 1, 1, CTRL_GRANT);

        // A loan in the landing after a grant
        directed_slot(plan, 0, 0, CTRL_GRANT);
        directed_slot(plan, 1, 1, CTRL_NONE);

        // Revoked: the loan in the landing of the grant is absorbed
        directed_slot(plan, 0, 0, CTRL_REVOKE);
        directed_slot(plan, 1, 1, CTRL_GRANT);
        directed_slot(plan, 1, 1, CTRL_GRANT);
      end
      repeat (20) run_slot();
      directed_check = 0;
      strobe_permille = 0;
      phase_strobe = 1'b0;
      $display("directed part: %0d grants beside a loan, %0d beside a plain record, %0d absorbing a loan, %0d totals compared",
               cover_grant_beside_loan - beside_loan_before,
               cover_grant_beside_plain - beside_plain_before,
               cover_grant_absorbing_loan - absorbing_before, directed_total_checks);
      if (cover_grant_beside_loan - beside_loan_before < 3 * DirectedRounds ||
          cover_grant_beside_plain - beside_plain_before < DirectedRounds ||
          cover_grant_absorbing_loan - absorbing_before < DirectedRounds ||
          directed_total_checks == 0) begin
        fail("the directed part missed a case");
      end
    end

    // Part 6: the enable walk's choice around a setting that arrives in phase 5, 6 or 7 of the
    // slot whose phase 5 picks a domain of the first walked row. The enable rounds run at
    // DRAIN_TIME 0, 1 and 2, first with the domain of the row's next to last output as the
    // target and then with a random one. The part comes last for the reason of part 5.
    begin
      automatic int unsigned arrivals [3] = '{5, 6, 7};
      int unsigned half;
      half = NO / 2;
      walk_rounds = 0;
      walk_grants = 0;
      walk_lookups = 0;
      walk_prop_checks = 0;
      foreach (walk_reached[k, t]) begin
        walk_reached[k][t] = 0;
        walk_floor[k][t] = 0;
      end
      for (int unsigned drain = 0; drain <= 2; drain++) begin
        foreach (arrivals[a]) begin
          walk_round(0, drain, arrivals[a], half - 2);
          walk_round(0, drain, arrivals[a], $urandom_range(0, half));
        end
      end
      for (int unsigned drain = 0; drain <= 1; drain++) begin
        foreach (arrivals[a]) begin
          walk_round(1, drain, arrivals[a], $urandom_range(0, half - 1));
          walk_round(2, drain, arrivals[a], $urandom_range(1, half - 1));
          walk_round(3, drain, arrivals[a], half);
        end
      end
      $display("walk part: %0d rounds, %0d grants, %0d lookups, %0d walk choices checked against phase 5",
               walk_rounds, walk_grants, walk_lookups, walk_prop_checks);
      $display("walk part: choices that phase 6 would change, enable at DRAIN_TIME 0, 1, 2: %0d, %0d, %0d of %0d, %0d, %0d; disable %0d of %0d, sub-port mode %0d of %0d, multicast area %0d of %0d",
               walk_reached[0][0], walk_reached[0][1], walk_reached[0][2], walk_floor[0][0],
               walk_floor[0][1], walk_floor[0][2], walk_reached[1][0] + walk_reached[1][1],
               walk_floor[1][0] + walk_floor[1][1], walk_reached[2][0] + walk_reached[2][1],
               walk_floor[2][0] + walk_floor[2][1], walk_reached[3][0] + walk_reached[3][1],
               walk_floor[3][0] + walk_floor[3][1]);
      foreach (walk_reached[k, t]) begin
        if (walk_floor[k][t] == 0 && !(k > 0 && t == 2)) fail($sformatf("walk part: no round of kind %0d at DRAIN_TIME %0d", k, t));
        if (walk_reached[k][t] < walk_floor[k][t]) fail("the walk part missed a case");
      end
      if (walk_prop_checks == 0) fail("walk part: no walk choice reached the phase 5 assertion");
    end

    report_result();
    $finish;
  end

  // Coalescer totals for the directed part
  for (genvar l = 0; l < NO; l++) begin : g_total_input
    for (genvar d = 0; d < ND; d++) begin : g_total_domain
      assign dut_total[l][d] = dut.g_local[l].u_input.g_domain[d].total_q;
    end
  end

  // Walk choices against the fresh matrix of phase 5, in every part
  bind rdg_icrd_grant rdg_icrd_grant_props u_walk_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase_i),
      .fresh_i     (fresh),
      .choose_set_i(choose_set_q),
      .row_found_i (row_found),
      .row_first_i (row_first),
      .candidates_i(candidates_q)
  );

  // Proof property as a concurrent assertion: the credit invariant of every domain of the
  // first and the last local input, against the coalescer's own totals, in the flow part
  for (genvar l = 0; l < NO; l += (NO > 1 ? NO - 1 : 1)) begin : g_props_input
    for (genvar d = 0; d < ND; d++) begin : g_props_domain
      rdg_icrd_credit_props #(
          .COUNT_BITS(16)
      ) u_props (
          .clk_i     (clk),
          .rst_ni    (rst_n),
          .check_i   (phase[3] && flow_on && aligned),
          .settled_i (settled[l][d]),
          .credits_i (16'(if_credit[l][d])),
          .occupied_i(16'(queued[l][d])),
          .total_i   (dut.g_local[l].u_input.g_domain[d].total_q),
          .last_i    (TOTAL_W'(if_last[l][d])),
          .limit_i   (16'(limit_of[l][d]))
      );
    end
  end

endmodule
