// Proof harness of the ingress credit manager: one instance (group 0) with its exchange
// bus looped back as the exchange would deliver it, an interface model of local input 0
// and the occupancy of its crosspoint with output 0. The drain sequencer is abstracted to
// one revoke and its grant set at a time, and the grant set of a revoke that covers the
// tracked domain comes only after the interface has taken a revoke update of it, which the
// specification's rule on DRAIN_TIME guarantees.

module formal_icrd
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   wait_i,
    input logic                                   init_done_i,
    input decision_t    [NUM_OUTPUTS-1:0]         decision_i,
    input logic                                   send_i,
    input logic                                   revoke_go_i,
    input drain_scope_t                           revoke_scope_i,
    input logic                                   grant_go_i,
    input logic         [NUM_SUBPORTS-1:0][COUNT_W-1:0] other_occupancy_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Reset in the first clock only, then aligned slots from phase 0, each followed by waiting
  // clocks with the phase at zero. With FORMAL_FREE_WAIT the environment chooses them freely.
  // Otherwise the slots wait 0, 2, 0 and 7 clocks in turn, which keeps the phase of each clock
  // a constant and the bounded proofs fast.
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = !first_q;

  logic [PHASE_W-1:0] phase_count_q;
  logic [1:0] slot_count_q;
  logic waiting_q;
  logic [PHASE_W-1:0] wait_left_q;
  logic [PHASE_W-1:0] wait_length;
  logic [SLOT_CYCLES-1:0] phase;

  assign wait_length = (slot_count_q == 2'd1) ? PHASE_W'(2) :
                       (slot_count_q == 2'd3) ? PHASE_W'(7) : '0;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      phase_count_q <= '0;
      slot_count_q <= '0;
      waiting_q <= 1'b0;
      wait_left_q <= '0;
    end else if (waiting_q || phase_count_q == PHASE_W'(SLOT_CYCLES - 1)) begin
      phase_count_q <= '0;
      if (!waiting_q) slot_count_q <= slot_count_q + 2'd1;
`ifdef FORMAL_FREE_WAIT
      waiting_q <= wait_i;
`else
      waiting_q <= waiting_q ? wait_left_q > PHASE_W'(1) : wait_length != '0;
      wait_left_q <= waiting_q ? wait_left_q - PHASE_W'(1) : wait_length;
`endif
    end else begin
      phase_count_q <= phase_count_q + PHASE_W'(1);
    end
  end

  assign phase = waiting_q ? '0 : SLOT_CYCLES'(1) << phase_count_q;

  // Settings held for the whole run
  logic [NUM_INPUTS-1:0] input_enable;
  logic [NUM_OUTPUTS-1:0] output_enable;
  logic [NUM_OUTPUTS-1:0] subport_mode;
  logic [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area;
  logic [NUM_OUTPUTS-1:0][LIMIT_W-1:0] uc_limit;
  logic [NUM_INPUTS-1:0][LIMIT_W-1:0] mc_limit;
  logic [DRAIN_TIME_W-1:0] drain_time;
  logic [REFRESH_PERIOD_W-1:0] refresh_period;

  always_ff @(posedge clk_i) begin
    input_enable <= input_enable;
    output_enable <= output_enable;
    subport_mode <= subport_mode;
    mc_area <= mc_area;
    uc_limit <= uc_limit;
    mc_limit <= mc_limit;
    drain_time <= drain_time;
    refresh_period <= refresh_period;
  end

  // The init sweep ends once
  logic init_done_q;

  always_ff @(posedge clk_i) init_done_q <= first_q ? 1'b0 : init_done_q || init_done_i;

  // Instance with its own bus looped back: taken at phase 4, landing during phase 7
  xch_records_t records_out;
  xch_records_t own_q;
  xch_records_t own_in_q;
  xch_records_t [NUM_GROUPS-1:0] records_in;
  drain_scope_t revoke;
  drain_scope_t grant_set;
  occ_query_t occ_query;
  logic [NUM_SUBPORTS-1:0][COUNT_W-1:0] uc_occupancy;
  credit_update_t [NUM_OUTPUTS-1:0] credit_update;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      own_q <= '0;
      own_in_q <= '0;
    end else begin
      if (phase[PH_XCH_OUT - 1]) own_q <= records_out;
      if (phase[PH_XCH_IN]) own_in_q <= own_q;
    end
  end

  assign records_in = {{(NUM_GROUPS - 1) * $bits(xch_records_t){1'b0}}, own_in_q};

  rdg_icrd u_icrd (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .group_id_i      (GROUP_W'(0)),
      .phase_i         (phase),
      .aligned_i       (1'b1),
      .init_done_i     (init_done_q),
      .input_enable_i  (input_enable),
      .output_enable_i (output_enable),
      .subport_mode_i  (subport_mode),
      .mc_area_i       (mc_area),
      .uc_limit_i      (uc_limit),
      .mc_limit_i      (mc_limit),
      .share_cfg_i     ('0),
      .drain_time_i    (drain_time),
      .refresh_period_i(refresh_period),
      .decision_i      (decision_i),
      .mc_release_i    ('0),
      .immediate_i     ('0),
      .revoke_i        (revoke),
      .grant_i         (grant_set),
      .occ_query_o     (occ_query),
      .uc_occupancy_i  (uc_occupancy),
      .mc_occupancy_i  ('0),
      .records_o       (records_out),
      .records_i       (records_in),
      .credit_update_o (credit_update),
      .granted_o       (),
      .grant_busy_o    (),
      .loan_o          (),
      .take_o          ()
  );

  // Tracked domain: local input 0 (row 0), output port 0, sub-port 0
  localparam int unsigned TrackedDomain = 0;

  logic live;
  logic [LIMIT_W-1:0] limit;
  logic [COUNT_W-1:0] area;

  assign live = init_done_q && input_enable[0] && output_enable[0];
  assign area = area_size(port_mode_e'(subport_mode[0]), mc_area[0]);
  assign limit = (uc_limit[0] < LIMIT_W'(area)) ? uc_limit[0] : LIMIT_W'(area);

  // Departures of the tracked domain and its occupied locations, which change at the end
  // of phase 7 by the cells sent in phase 5 and the departure decided in phase 4
  logic departs;
  logic sends;
  logic departed_q;
  logic sent_q;
  logic [COUNT_W-1:0] occupied_q;

  assign departs = phase[PH_DECISION] && decision_i[0].valid
                && decision_i[0].cell_type == CELL_UNICAST && decision_i[0].row == '0
                && (!subport_mode[0] || decision_i[0].subport == '0);

  // Interface model: updates at the end of phase 2, cells sent in phase 5 while C > 0
  logic [TOTAL_W-1:0] credits_q;
  logic [TOTAL_W-1:0] last_q;
  logic update_here;
  logic revoke_taken;

  assign update_here = phase[PH_CREDIT_UPDATE]
                    && credit_update[0].domain == DOMAIN_FIELD_W'(TrackedDomain);
  assign sends = phase[PH_HEADER] && send_i && credits_q != '0;
  assign revoke_taken = update_here && credit_update[0].revoke;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      credits_q <= '0;
      last_q <= '0;
      departed_q <= 1'b0;
      sent_q <= 1'b0;
      occupied_q <= '0;
    end else begin
      if (update_here) begin
        credits_q <= credit_update[0].revoke ? '0 : credits_q + (credit_update[0].total - last_q);
        last_q <= credit_update[0].total;
      end
      if (sends) credits_q <= credits_q - 1'b1;
      if (phase[PH_DECISION]) departed_q <= departs;
      if (phase[PH_HEADER]) sent_q <= sends;
      if (phase[LastPhase]) begin
        occupied_q <= occupied_q + COUNT_W'(sent_q) - COUNT_W'(departed_q);
      end
    end
  end

  // Occupancy lookup: registered at phase 0, answered during phase 3. The tracked
  // crosspoint answers its area counts, every other one any counts.
  occ_query_t query_q;

  always_ff @(posedge clk_i) begin
    if (first_q) query_q <= '0;
    else if (phase[0]) query_q <= occ_query;
  end

  always_comb begin
    uc_occupancy = other_occupancy_i;
    if (query_q.valid && query_q.row == '0 && query_q.output_index == '0) begin
      uc_occupancy[0] = occupied_q;
      if (!subport_mode[0]) uc_occupancy[NUM_SUBPORTS-1:1] = '0;
    end
  end

  // Window from a revoke of the tracked domain to its grant, from the records as they land
  ctrl_record_t landing;
  logic revoke_lands;
  logic grant_lands;
  logic frozen_q;
  logic revoke_seen_q;

  assign landing = own_in_q.ctrl;
  assign revoke_lands = phase[PH_RECORD] && landing.kind == CTRL_REVOKE
                     && ((landing.scope == SCOPE_INPUT && landing.row == '0)
                         || (landing.scope == SCOPE_OUTPUT && !landing.mc
                             && landing.output_index == '0)
                         || (landing.scope == SCOPE_DOMAIN && !landing.mc && landing.row == '0
                             && landing.output_index == '0 && landing.subport == '0));
  assign grant_lands = phase[PH_RECORD] && landing.kind == CTRL_GRANT
                    && landing.scope == SCOPE_DOMAIN && !landing.mc && landing.row == '0
                    && landing.output_index == '0 && landing.subport == '0;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      frozen_q <= 1'b1;
      revoke_seen_q <= 1'b1;
    end else begin
      if (revoke_lands) begin
        frozen_q <= 1'b1;
        revoke_seen_q <= 1'b0;
      end else if (grant_lands) begin
        frozen_q <= 1'b0;
      end
      if (revoke_taken && frozen_q) revoke_seen_q <= 1'b1;
    end
  end

  // Drain abstraction: a revoke at phase 0, later its grant set at phase 0
  logic draining_q;
  drain_scope_t scope_q;
  logic covers;

  assign covers = (scope_q.scope == SCOPE_INPUT && scope_q.row == '0)
               || (scope_q.scope == SCOPE_OUTPUT && scope_q.output_index == '0);

  always_comb begin
    revoke = '0;
    grant_set = '0;
    if (phase[0] && !draining_q && revoke_go_i) begin
      revoke = revoke_scope_i;
      revoke.valid = 1'b1;
    end
    if (phase[0] && draining_q && grant_go_i && (!covers || revoke_seen_q)) begin
      grant_set = scope_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      draining_q <= 1'b0;
      scope_q <= '0;
    end else if (revoke.valid) begin
      draining_q <= 1'b1;
      scope_q <= revoke;
    end else if (grant_set.valid) begin
      draining_q <= 1'b0;
    end
  end

  rdg_icrd_credit_props #(
      .COUNT_BITS(TOTAL_W)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .check_i   (phase[3] && live),
      .settled_i (!frozen_q),
      .credits_i (credits_q),
      .occupied_i(TOTAL_W'(occupied_q)),
      .total_i   (u_icrd.g_local[0].u_input.g_domain[TrackedDomain].total_q),
      .last_i    (last_q),
      .limit_i   (TOTAL_W'(limit))
  );

  // Environment
  // The default tasks revoke live ports only. The task without that rule also lets a drain
  // revoke a disabled port and the enable walk run ahead of its grant set.
  logic revoke_live;

  assign revoke_live = init_done_q
      && ((revoke_scope_i.scope == SCOPE_INPUT && input_enable[revoke_scope_i.row])
          || (revoke_scope_i.scope == SCOPE_OUTPUT && output_enable[revoke_scope_i.output_index]));

  always_comb begin
    assume (input_enable[0] && output_enable[0]);
    assume (revoke_scope_i.scope inside {SCOPE_INPUT, SCOPE_OUTPUT});
`ifndef FORMAL_ANY_REVOKE
    assume (!(phase[0] && !draining_q && revoke_go_i) || revoke_live);
`endif
    assume (!(departs && occupied_q == '0));
    assume (drain_time <= DRAIN_TIME_W'(2));
    assume (refresh_period != '0);
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      assume (mc_area[row] <= COUNT_W'(MC_AREA_MAX));
      assume (mc_limit[row] != '0);
    end
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) assume (uc_limit[o] != '0);
  end

  // Reachability: credits spent and cells queued while settled, and a grant after a revoke
  // that the interface has taken
  c_settled_credit : cover property (@(posedge clk_i) rst_n && phase[3] && !frozen_q
                                                      && occupied_q != '0 && credits_q != '0);
  c_regrant : cover property (@(posedge clk_i) rst_n && grant_lands && occupied_q != '0
                                               && last_q != '0);

endmodule
