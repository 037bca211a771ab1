// Grant walker
//
// We send the control record of every slot for this instance's domains. A revoke from the
// drain sequencer takes the slot it comes in. Grants go out one per slot: first the domains
// of a drain's grant set, then, once the DRAIN_TIME wait after a port enable has run out,
// every live domain that has had no grant since it became live. The next grant is chosen in
// phases 5 to 7 of the slot before, its crosspoint is looked up at phase 0, and the record
// carries the limit minus the occupancy, plus one for a departure of the same slot from the
// same unicast domain. A unicast domain of a sharing crosspoint takes the guarantee G in place
// of the limit, so that its grant is max(G, n) - n for the occupancy n after the departures.
// A recall revokes and grants one unicast domain, with scope domain.

`include "rdg_assert.svh"

module rdg_icrd_grant
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  logic         [SLOT_CYCLES-1:0]                         phase_i,
  input  logic                                                   aligned_i,
  input  logic                                                   init_done_i,
  input  logic         [ NUM_INPUTS-1:0]                         input_enable_i,
  input  logic         [NUM_OUTPUTS-1:0]                         output_enable_i,
  input  logic         [NUM_OUTPUTS-1:0]                         subport_mode_i,
  input  logic         [ NUM_INPUTS-1:0][COUNT_W-1:0]            mc_area_i,
  input  logic         [NUM_OUTPUTS-1:0][LIMIT_W-1:0]            uc_limit_i,
  input  logic         [ NUM_INPUTS-1:0][LIMIT_W-1:0]            mc_limit_i,
  input  share_cfg_t   [NUM_OUTPUTS-1:0]                         share_cfg_i,
  input  logic         [DRAIN_TIME_W-1:0]                        drain_time_i,
  input  drain_scope_t                                           revoke_i,
  input  drain_scope_t                                           grant_i,
  output occ_query_t                                             occ_query_o,
  input  logic         [NUM_SUBPORTS-1:0][COUNT_W-1:0]           uc_occupancy_i,
  input  logic         [COUNT_W-1:0]                             mc_occupancy_i,
  input  uc_record_t   [NUM_OUTPUTS-1:0]                         uc_departure_i,
  output ctrl_record_t                                           ctrl_o,
  output logic         [ NUM_INPUTS-1:0][NUM_OUTPUTS*NUM_SUBPORTS:0] granted_o,
  output logic                                                   grant_busy_o
);

  // Outputs of the common search and decode blocks that we do not need stay open.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned RowDomains = NUM_OUTPUTS * NUM_SUBPORTS + 1;
  localparam int unsigned RowDomainW = $clog2(RowDomains);
  localparam int unsigned RowDomainPad = 1 << RowDomainW;
  localparam int unsigned McBit = NUM_OUTPUTS * NUM_SUBPORTS;
  localparam int unsigned CompareW = (COUNT_W > LIMIT_W) ? COUNT_W : LIMIT_W;
  localparam int unsigned AmountW = CompareW + 2;

  // Live domains
  // The settings are registered on entry, and rising port enables restart the wait.
  logic [ NUM_INPUTS-1:0] input_live_q;
  logic [NUM_OUTPUTS-1:0] output_live_q;
  logic [NUM_OUTPUTS-1:0] subport_mode_q;
  logic [ NUM_INPUTS-1:0] mc_nonzero_q;
  logic [ NUM_INPUTS-1:0] input_live_seen_q;
  logic [NUM_OUTPUTS-1:0] output_live_seen_q;
  logic [NUM_OUTPUTS-1:0] subport_mode_seen_q;
  logic [ NUM_INPUTS-1:0] mc_nonzero_seen_q;
  logic [ NUM_INPUTS-1:0] mc_nonzero;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_mc_nonzero
    assign mc_nonzero[i] = mc_area_i[i] != '0;
  end

  // Drain state
  // A revoke holds the domains of its scope away from the enable walk until the grant set
  // of that scope comes, so that a running enable wait never grants a domain in the middle
  // of a drain. The hold stays also when the port was disabled at the revoke, because an
  // enable during the drain would otherwise let the walk grant what the grant set grants
  // again. Every drain hands over a grant set for each scope it revoked.
  logic                    slot_start;
  logic                    mark;
  drain_scope_t            revoke_q;
  drain_scope_t            grant_set_q;
  logic                    hold_row_valid_q;
  logic [   INPUT_W-1:0]   hold_row_q;
  logic                    hold_output_valid_q;
  logic [  OUTPUT_W-1:0]   hold_output_q;
  logic                    hold_domain_valid_q;
  logic [   INPUT_W-1:0]   hold_domain_row_q;
  logic [  OUTPUT_W-1:0]   hold_domain_output_q;
  logic [ SUBPORT_W-1:0]   hold_domain_subport_q;
  logic [ NUM_INPUTS-1:0]  hold_row;
  logic [NUM_OUTPUTS-1:0]  hold_output;
  logic [ NUM_INPUTS-1:0]  revoke_row;
  logic [NUM_OUTPUTS-1:0]  revoke_output;
  logic [ NUM_INPUTS-1:0]  mark_row;
  logic [NUM_OUTPUTS-1:0]  mark_output;

  assign slot_start = aligned_i && phase_i[0];
  assign mark = aligned_i && phase_i[3] && grant_set_q.valid;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_row_decode
    assign hold_row[i] = hold_row_valid_q && hold_row_q == INPUT_W'(i);
    assign revoke_row[i] = revoke_q.valid && revoke_q.scope == SCOPE_INPUT &&
        revoke_q.row == INPUT_W'(i);
    assign mark_row[i] = grant_set_q.scope == SCOPE_INPUT && grant_set_q.row == INPUT_W'(i);
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output_decode
    assign hold_output[o] = hold_output_valid_q && hold_output_q == OUTPUT_W'(o);
    assign revoke_output[o] = revoke_q.valid && revoke_q.scope == SCOPE_OUTPUT &&
        revoke_q.output_index == OUTPUT_W'(o);
    assign mark_output[o] = grant_set_q.scope == SCOPE_OUTPUT &&
        grant_set_q.output_index == OUTPUT_W'(o);
  end

  // Domain matrices
  // A recall's hold, revoke and grant set name one unicast domain, so their domain-scope
  // matrices have no multicast column. The multicast domain follows its row alone.
  logic [NUM_INPUTS-1:0][McBit-1:0]      hold_domain;
  logic [NUM_INPUTS-1:0][McBit-1:0]      revoke_domain;
  logic [NUM_INPUTS-1:0][McBit-1:0]      mark_domain;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] live;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] held;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] revoked;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] marked;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] granted_q;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] regrant_q;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] fresh;
  logic [NUM_INPUTS-1:0]                 row_regrant;
  logic [NUM_INPUTS-1:0]                 row_fresh;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_row
    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
      for (genvar s = 0; s < NUM_SUBPORTS; s++) begin : g_subport
        localparam int unsigned D = o * NUM_SUBPORTS + s;
        assign live[i][D] = input_live_q[i] && output_live_q[o] && (s == 0 || subport_mode_q[o]);
        assign hold_domain[i][D] = hold_domain_valid_q && hold_domain_row_q == INPUT_W'(i) &&
            hold_domain_output_q == OUTPUT_W'(o) && hold_domain_subport_q == SUBPORT_W'(s);
        assign revoke_domain[i][D] = revoke_q.valid && revoke_q.scope == SCOPE_DOMAIN &&
            revoke_q.row == INPUT_W'(i) && revoke_q.output_index == OUTPUT_W'(o) &&
            revoke_q.subport == SUBPORT_W'(s);
        assign mark_domain[i][D] = grant_set_q.scope == SCOPE_DOMAIN &&
            grant_set_q.row == INPUT_W'(i) && grant_set_q.output_index == OUTPUT_W'(o) &&
            grant_set_q.subport == SUBPORT_W'(s);
        assign held[i][D] = hold_row[i] || hold_output[o] || hold_domain[i][D];
        assign revoked[i][D] = revoke_row[i] || revoke_output[o] || revoke_domain[i][D];
        assign marked[i][D] = mark_row[i] || mark_output[o] || mark_domain[i][D];
      end
    end
    assign live[i][McBit] = input_live_q[i] && mc_nonzero_q[i];
    assign held[i][McBit] = hold_row[i];
    assign revoked[i][McBit] = revoke_row[i];
    assign marked[i][McBit] = mark_row[i];
    assign fresh[i] = live[i] & ~granted_q[i] & ~held[i] & ~regrant_q[i];
    assign row_regrant[i] = |regrant_q[i];
    assign row_fresh[i] = |fresh[i];
  end

  // Enable wait
  // The wait counts slot boundaries from the first slot after the enable. The tick is phase 7
  // registered, so the phase port never reaches the decrement, and an enable in the clock of a
  // tick wins over it. These registers hold through waiting clocks, so a tick or an enable
  // that comes there is taken in the phase 0 after them, as in a slot without a wait.
  logic                    enable_event;
  logic [DRAIN_TIME_W-1:0] wait_q;
  logic [DRAIN_TIME_W-1:0] wait_less;
  logic                    tick_q;
  logic                    walk;

  assign wait_less = wait_q - 1'b1;
  assign enable_event = |(input_live_q & ~input_live_seen_q) ||
      |(output_live_q & ~output_live_seen_q);
  assign walk = aligned_i && wait_q == '0 && !enable_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_live_q        <= '0;
      output_live_q       <= '0;
      subport_mode_q      <= '0;
      mc_nonzero_q        <= '0;
      input_live_seen_q   <= '0;
      output_live_seen_q  <= '0;
      subport_mode_seen_q <= '0;
      mc_nonzero_seen_q   <= '0;
      wait_q              <= '0;
      tick_q              <= 1'b0;
    end else if (|phase_i) begin
      tick_q              <= aligned_i && phase_i[SLOT_CYCLES-1];
      input_live_q        <= init_done_i ? input_enable_i : '0;
      output_live_q       <= init_done_i ? output_enable_i : '0;
      subport_mode_q      <= subport_mode_i;
      mc_nonzero_q        <= mc_nonzero;
      input_live_seen_q   <= input_live_q;
      output_live_seen_q  <= output_live_q;
      subport_mode_seen_q <= subport_mode_q;
      mc_nonzero_seen_q   <= mc_nonzero_q;
      if (enable_event) begin
        wait_q <= drain_time_i;
      end else if (tick_q && wait_q != '0) begin
        wait_q <= wait_less;
      end
    end
  end

  // Drain records
  // The revoke and the grant set are taken at phase 0. The grant set is marked at phase 3, when
  // the settings applied at phase 0 have reached the live matrix.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revoke_q            <= '0;
      grant_set_q         <= '0;
      hold_row_valid_q    <= 1'b0;
      hold_row_q          <= '0;
      hold_output_valid_q <= 1'b0;
      hold_output_q       <= '0;
      hold_domain_valid_q   <= 1'b0;
      hold_domain_row_q     <= '0;
      hold_domain_output_q  <= '0;
      hold_domain_subport_q <= '0;
    end else begin
      if (slot_start) begin
        revoke_q    <= revoke_i;
        grant_set_q <= grant_i;
      end else if (mark) begin
        grant_set_q <= '0;
      end
      if (!aligned_i) begin
        revoke_q    <= '0;
        grant_set_q <= '0;
      end

      if (revoke_q.valid && phase_i[3] && revoke_q.scope == SCOPE_INPUT) begin
        hold_row_valid_q <= 1'b1;
        hold_row_q       <= revoke_q.row;
      end else if (mark && grant_set_q.scope == SCOPE_INPUT && grant_set_q.row == hold_row_q) begin
        hold_row_valid_q <= 1'b0;
      end
      if (revoke_q.valid && phase_i[3] && revoke_q.scope == SCOPE_OUTPUT) begin
        hold_output_valid_q <= 1'b1;
        hold_output_q       <= revoke_q.output_index;
      end else if (mark && grant_set_q.scope == SCOPE_OUTPUT &&
                   grant_set_q.output_index == hold_output_q) begin
        hold_output_valid_q <= 1'b0;
      end
      if (revoke_q.valid && phase_i[3] && revoke_q.scope == SCOPE_DOMAIN) begin
        hold_domain_valid_q   <= 1'b1;
        hold_domain_row_q     <= revoke_q.row;
        hold_domain_output_q  <= revoke_q.output_index;
        hold_domain_subport_q <= revoke_q.subport;
      end else if (mark && grant_set_q.scope == SCOPE_DOMAIN &&
                   grant_set_q.row == hold_domain_row_q &&
                   grant_set_q.output_index == hold_domain_output_q &&
                   grant_set_q.subport == hold_domain_subport_q) begin
        hold_domain_valid_q <= 1'b0;
      end
    end
  end

  // Phase 5: rows with a domain to grant, the grant set first
  logic                  from_set;
  logic                  choose_set_q;
  logic [NUM_INPUTS-1:0] row_pending_q;

  assign from_set = |row_regrant;

  // Phase 6: first row and its domains
  // The row was chosen from the live matrix of phase 5, and an enable can reach the live
  // registers in this clock. So the row's domains are taken from the copies of phase 5 (the
  // seen registers), and the grant, hold and regrant bits, which change only in phases 3 and
  // 4 or with a live bit that falls, give with them the fresh domains of phase 5.
  logic                  row_found;
  logic [   INPUT_W-1:0] row_first;
  logic                  row_valid_q;
  logic [   INPUT_W-1:0] row_q;
  logic [RowDomains-1:0] candidates_q;
  logic [RowDomains-1:0] row_live_seen;
  logic [RowDomains-1:0] row_taken;
  logic [RowDomains-1:0] row_fresh_seen;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_row_live_seen
    for (genvar s = 0; s < NUM_SUBPORTS; s++) begin : g_subport
      assign row_live_seen[o * NUM_SUBPORTS + s] = input_live_seen_q[row_first] &&
          output_live_seen_q[o] && (s == 0 || subport_mode_seen_q[o]);
    end
  end
  assign row_live_seen[McBit] = input_live_seen_q[row_first] && mc_nonzero_seen_q[row_first];
  assign row_taken = granted_q[row_first] | held[row_first] | regrant_q[row_first];
  assign row_fresh_seen = row_live_seen & ~row_taken;

  rdg_find_first #(
    .N(NUM_INPUTS)
  ) u_row (
    .in_i    (row_pending_q),
    .valid_o (row_found),
    .onehot_o(),
    .index_o (row_first)
  );

  // Phase 7: first domain of the row and its lookup, valid during phase 0
  logic                  domain_found;
  logic [RowDomainW-1:0] domain_first;
  logic                  domain_valid_q;
  logic [RowDomainW-1:0] domain_q;

  rdg_find_first #(
    .N(RowDomains)
  ) u_domain (
    .in_i    (candidates_q),
    .valid_o (domain_found),
    .onehot_o(),
    .index_o (domain_first)
  );

  logic                 domain_mc;
  logic [ OUTPUT_W-1:0] domain_output;
  logic [SUBPORT_W-1:0] domain_subport;
  occ_query_t           occ_query_q;

  assign domain_mc = 32'(domain_q) == McBit;
  assign domain_output = OUTPUT_W'(domain_q >> SUBPORT_W);
  assign domain_subport = domain_q[SUBPORT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pending_q  <= '0;
      choose_set_q   <= 1'b0;
      row_valid_q    <= 1'b0;
      row_q          <= '0;
      candidates_q   <= '0;
      domain_valid_q <= 1'b0;
      domain_q       <= '0;
      occ_query_q    <= '0;
    end else begin
      if (phase_i[5]) begin
        choose_set_q  <= from_set;
        row_pending_q <= !aligned_i ? '0 : from_set ? row_regrant : walk ? row_fresh : '0;
      end
      if (phase_i[6]) begin
        row_valid_q  <= row_found;
        row_q        <= row_first;
        candidates_q <= !row_found ? '0 : choose_set_q ? regrant_q[row_first] : row_fresh_seen;
      end
      if (phase_i[SLOT_CYCLES-1]) begin
        domain_valid_q <= row_valid_q && domain_found;
        domain_q       <= domain_first;
      end
      if (phase_i[SLOT_CYCLES-1] && aligned_i && row_valid_q && domain_found) begin
        occ_query_q.valid        <= 1'b1;
        occ_query_q.row          <= row_q;
        occ_query_q.output_index <= (32'(domain_first) == McBit) ? '0 :
            OUTPUT_W'(domain_first >> SUBPORT_W);
      end else if (|phase_i) begin
        occ_query_q <= '0;
      end
    end
  end

  // The query of phase 7 waits through the waiting clocks for the phase 0 sample of the
  // occupancy lookups, and shows as valid in phase 0 only.
  always_comb begin
    occ_query_o = occ_query_q;
    occ_query_o.valid = occ_query_q.valid && phase_i[0];
  end

  // Phase 2: limit of the chosen domain, or the guarantee at a sharing crosspoint
  logic [CompareW-1:0] area;
  logic [CompareW-1:0] limit_cap;
  logic [CompareW-1:0] limit_cfg;
  logic                domain_shares;
  logic [ ALLOC_W-1:0] guarantee;
  logic [ LIMIT_W-1:0] limit_q;

  assign domain_shares = !domain_mc &&
      shares(port_mode_e'(subport_mode_q[domain_output]), share_cfg_i[domain_output]);
  assign guarantee = share_guarantee(share_cfg_i[domain_output], mc_area_i[row_q],
                                     uc_limit_i[domain_output]);

  assign area = CompareW'(area_size(port_mode_e'(subport_mode_q[domain_output]),
                                    mc_area_i[row_q]));

  always_comb begin
    if (domain_mc) begin
      limit_cap = CompareW'(mc_area_i[row_q]);
      limit_cfg = CompareW'(mc_limit_i[row_q]);
    end else begin
      limit_cap = area;
      limit_cfg = CompareW'(uc_limit_i[domain_output]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else if (phase_i[2]) begin
      limit_q <= domain_shares ? LIMIT_W'(guarantee) :
          LIMIT_W'((limit_cfg < limit_cap) ? limit_cfg : limit_cap);
    end
  end

  // Phase 3: the record
  // The domain must still be waiting for its grant, since a setting can change under it.
  logic [RowDomainPad-1:0] regrant_bits;
  logic [RowDomainPad-1:0] fresh_bits;
  logic                    issue;
  logic                    send_revoke;
  logic [     COUNT_W-1:0] occupancy;
  logic signed [AmountW-1:0] amount_left;
  logic [     LIMIT_W-1:0] amount;
  logic [     LIMIT_W-1:0] amount_more;
  ctrl_record_t            ctrl_q;
  logic [     LIMIT_W-1:0] amount_more_q;
  logic                    occupied_q;
  logic [ NUM_OUTPUTS-1:0] grant_lane_q;

  // The row is padded to the index range, so that no read passes its end.
  assign regrant_bits = RowDomainPad'(regrant_q[row_q]);
  assign fresh_bits = RowDomainPad'(fresh[row_q]);
  assign send_revoke = aligned_i && phase_i[3] && revoke_q.valid;
  assign issue = aligned_i && phase_i[3] && !revoke_q.valid && domain_valid_q &&
      (choose_set_q ? regrant_bits[domain_q] : walk && fresh_bits[domain_q]);

  assign occupancy = domain_mc ? mc_occupancy_i : uc_occupancy_i[domain_subport];
  assign amount_left = AmountW'(limit_q) - AmountW'(occupancy);

  // An occupancy above the limit (after a limit write) grants nothing.
  always_comb begin
    if (amount_left < 0) begin
      amount      = '0;
      amount_more = '0;
    end else begin
      amount      = LIMIT_W'(amount_left);
      amount_more = (amount_left >= AmountW'((1 << LIMIT_W) - 1)) ? '1 :
          LIMIT_W'(amount_left + 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q        <= '0;
      amount_more_q <= '0;
      occupied_q    <= 1'b0;
      grant_lane_q  <= '0;
    end else if (send_revoke) begin
      ctrl_q              <= '0;
      ctrl_q.kind         <= CTRL_REVOKE;
      ctrl_q.scope        <= revoke_q.scope;
      ctrl_q.row          <= revoke_q.row;
      ctrl_q.output_index <= revoke_q.output_index;
      ctrl_q.subport      <= (revoke_q.scope == SCOPE_DOMAIN) ? revoke_q.subport : '0;
      grant_lane_q        <= '0;
    end else if (issue) begin
      ctrl_q.kind         <= CTRL_GRANT;
      ctrl_q.scope        <= SCOPE_DOMAIN;
      ctrl_q.mc           <= domain_mc;
      ctrl_q.row          <= row_q;
      ctrl_q.output_index <= domain_mc ? '0 : domain_output;
      ctrl_q.subport      <= domain_mc ? '0 : domain_subport;
      ctrl_q.amount       <= amount;
      amount_more_q       <= amount_more;
      occupied_q          <= occupancy != '0;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        grant_lane_q[o] <= !domain_mc && domain_output == OUTPUT_W'(o);
      end
    end else if (phase_i[PH_DECISION]) begin
      ctrl_q       <= '0;
      grant_lane_q <= '0;
    end
  end

  // Phase 4: a departure from the granted domain in this slot is absorbed by the still
  // frozen domain, so the grant gives its location back. This sits on the path into the
  // exchange encoder, so only a lane match and a select are added here.
  logic [NUM_OUTPUTS-1:0] lane_match;
  logic                   departed;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_lane
    assign lane_match[o] = grant_lane_q[o] && uc_departure_i[o].valid &&
        uc_departure_i[o].row == ctrl_q.row && uc_departure_i[o].subport == ctrl_q.subport;
  end

  assign departed = |lane_match;

  always_comb begin
    ctrl_o = ctrl_q;
    if (departed) begin
      ctrl_o.amount = amount_more_q;
    end
  end

  // Grant matrices
  // The grant is taken off the matrices at the end of phase 4, from registers, so that the
  // long check of phase 3 does not reach every matrix bit. The next choice starts at phase 5.
  // A domain that stops being live loses its grant, so the next enable grants it again.
  logic                                  issue_q;
  logic [NUM_INPUTS-1:0]                 issue_row_q;
  logic [RowDomains-1:0]                 issue_domain_q;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] issued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q        <= 1'b0;
      issue_row_q    <= '0;
      issue_domain_q <= '0;
    end else begin
      issue_q <= issue;
      if (phase_i[3]) begin
        for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
          issue_row_q[i] <= row_q == INPUT_W'(i);
        end
        for (int unsigned d = 0; d < RowDomains; d++) begin
          issue_domain_q[d] <= domain_q == RowDomainW'(d);
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_issued
    for (genvar d = 0; d < RowDomains; d++) begin : g_domain
      assign issued[i][d] = issue_q && issue_row_q[i] && issue_domain_q[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      regrant_q <= '0;
    end else begin
      granted_q <= live & (granted_q | issued);
      regrant_q <= live & ~issued & ~(send_revoke ? revoked : '0) &
          (regrant_q | (mark ? marked : '0));
    end
  end

  assign granted_o = granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_busy_o <= 1'b0;
    end else begin
      grant_busy_o <= wait_q != '0 || |row_fresh || |row_regrant || grant_set_q.valid;
    end
  end

  // Assertions
  `RDG_ASSERT(a_domain_revoke_unicast,
              ctrl_o.kind == CTRL_REVOKE && ctrl_o.scope == SCOPE_DOMAIN |-> !ctrl_o.mc,
              clk_i, rst_ni)
  `RDG_ASSERT(a_ctrl_only_in_phase, ctrl_o.kind != CTRL_NONE |-> phase_i[PH_DECISION],
              clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_ctrl_known, ctrl_o, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_query_known, occ_query_o, clk_i, rst_ni)
  `RDG_ASSERT(a_query_held, occ_query_q.valid |-> phase_i[0] || phase_i == '0, clk_i, rst_ni)
  `RDG_ASSERT(a_domain_in_range, domain_valid_q |-> 32'(domain_q) < RowDomains, clk_i, rst_ni)
  `RDG_ASSERT(a_issue_taken_off, issue_q |-> phase_i[PH_DECISION] && $onehot(issue_row_q) &&
              $onehot(issue_domain_q), clk_i, rst_ni)
  `RDG_ASSERT(a_revoke_scope, aligned_i && phase_i[0] && revoke_i.valid |->
              revoke_i.scope inside {SCOPE_INPUT, SCOPE_OUTPUT, SCOPE_DOMAIN}, clk_i, rst_ni)
  `RDG_ASSERT(a_grant_set_scope, aligned_i && phase_i[0] && grant_i.valid |->
              grant_i.scope inside {SCOPE_INPUT, SCOPE_OUTPUT, SCOPE_DOMAIN}, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_drain_known, {revoke_i, grant_i}, aligned_i && phase_i[0], clk_i,
                       rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_occupancy_known, {uc_occupancy_i, mc_occupancy_i}, issue, clk_i,
                       rst_ni)
  // A departure counts in its area's occupancy until the end of the slot, so the grant that
  // gives it back never passes the limit.
  `RDG_ASSERT(a_departure_was_counted, departed |-> occupied_q, clk_i, rst_ni)
  `RDG_ASSERT(a_more_within_limit, departed |-> amount_more_q <= LIMIT_W'(limit_q), clk_i,
              rst_ni)
  `RDG_ASSERT_INIT(a_four_subports, NUM_SUBPORTS == 1 << SUBPORT_W)

  // verilator lint_on PINCONNECTEMPTY

endmodule
