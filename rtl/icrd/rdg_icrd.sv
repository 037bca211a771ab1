// Ingress credit manager
//
// On the source side we turn this slot's unicast decisions, multicast releases, immediate
// releases and the control record (a drain's revoke or a grant) into the records of the
// exchange. On the
// coalescer side the records of all four instances land on the domain totals of our local
// inputs, and every slot each local input gets one credit update for the egress header of
// the output with its port number. At a sharing crosspoint a decision with the lend flag
// makes a record that counts two, and one with the take flag makes no record, though it still
// frees its location for the grant walker.

`include "rdg_assert.svh"

module rdg_icrd
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic           [GROUP_W-1:0]                  group_id_i,
  input  logic           [SLOT_CYCLES-1:0]              phase_i,
  input  logic                                          aligned_i,
  input  logic                                          init_done_i,
  input  logic           [ NUM_INPUTS-1:0]              input_enable_i,
  input  logic           [NUM_OUTPUTS-1:0]              output_enable_i,
  input  logic           [NUM_OUTPUTS-1:0]              subport_mode_i,
  input  logic           [ NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_i,
  input  logic           [NUM_OUTPUTS-1:0][LIMIT_W-1:0] uc_limit_i,
  input  logic           [ NUM_INPUTS-1:0][LIMIT_W-1:0] mc_limit_i,
  input  share_cfg_t     [NUM_OUTPUTS-1:0]              share_cfg_i,
  input  logic           [DRAIN_TIME_W-1:0]             drain_time_i,
  input  logic           [REFRESH_PERIOD_W-1:0]         refresh_period_i,
  input  decision_t      [NUM_OUTPUTS-1:0]              decision_i,
  input  mc_record_t     [NUM_OUTPUTS-1:0]              mc_release_i,
  input  logic           [ NUM_INPUTS-1:0]              immediate_i,
  input  drain_scope_t                                  revoke_i,
  input  drain_scope_t                                  grant_i,
  output occ_query_t                                    occ_query_o,
  input  logic           [NUM_SUBPORTS-1:0][COUNT_W-1:0] uc_occupancy_i,
  input  logic           [COUNT_W-1:0]                  mc_occupancy_i,
  output xch_records_t                                  records_o,
  input  xch_records_t   [ NUM_GROUPS-1:0]              records_i,
  output credit_update_t [NUM_OUTPUTS-1:0]              credit_update_o,
  output logic           [ NUM_INPUTS-1:0][NUM_OUTPUTS*NUM_SUBPORTS:0] granted_o,
  output logic                                          grant_busy_o,
  output logic           [NUM_OUTPUTS-1:0]              loan_o,
  output logic           [NUM_OUTPUTS-1:0]              take_o
);

  // Source side
  logic [NUM_INPUTS-1:0] immediate_q;
  ctrl_record_t          ctrl;
  uc_record_t [NUM_OUTPUTS-1:0] uc_departure;
  uc_record_t [NUM_OUTPUTS-1:0] uc_record;
  logic       [NUM_OUTPUTS-1:0] sharing;
  logic       [NUM_OUTPUTS-1:0] lend;
  logic       [NUM_OUTPUTS-1:0] take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      immediate_q <= '0;
    end else if (phase_i[PH_ARRIVAL]) begin
      immediate_q <= aligned_i ? immediate_i : '0;
    end
  end

  // A cell discarded by a flush frees its location as any departure does. The departures
  // feed the grant's correction, which comes back in ctrl, so they are kept apart from the
  // record assembly. The lend and take flags count only at a sharing crosspoint, since the
  // arbiter sets them nowhere else.
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_departure
    assign sharing[o] = shares(port_mode_e'(subport_mode_i[o]), share_cfg_i[o]);
    assign lend[o] = sharing[o] && decision_i[o].lend;
    assign take[o] = sharing[o] && decision_i[o].take && !decision_i[o].lend;

    assign uc_departure[o].valid = decision_i[o].valid && decision_i[o].cell_type == CELL_UNICAST;
    assign uc_departure[o].loan = lend[o];
    assign uc_departure[o].row = decision_i[o].row;
    assign uc_departure[o].subport = subport_mode_i[o] ? decision_i[o].subport : '0;

    assign uc_record[o].valid = uc_departure[o].valid && !take[o];
    assign uc_record[o].loan = lend[o];
    assign uc_record[o].row = uc_departure[o].row;
    assign uc_record[o].subport = uc_departure[o].subport;

    // Loans and take-backs count also at a frozen domain
    assign loan_o[o] = aligned_i && phase_i[PH_DECISION] && uc_departure[o].valid && lend[o];
    assign take_o[o] = aligned_i && phase_i[PH_DECISION] && uc_departure[o].valid && take[o];
  end

  assign records_o.uc = uc_record;
  assign records_o.mc = mc_release_i;
  assign records_o.immediate = immediate_q;
  assign records_o.ctrl = ctrl;

  rdg_icrd_grant u_grant (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_i        (phase_i),
    .aligned_i      (aligned_i),
    .init_done_i    (init_done_i),
    .input_enable_i (input_enable_i),
    .output_enable_i(output_enable_i),
    .subport_mode_i (subport_mode_i),
    .mc_area_i      (mc_area_i),
    .uc_limit_i     (uc_limit_i),
    .mc_limit_i     (mc_limit_i),
    .share_cfg_i    (share_cfg_i),
    .drain_time_i   (drain_time_i),
    .revoke_i       (revoke_i),
    .grant_i        (grant_i),
    .occ_query_o    (occ_query_o),
    .uc_occupancy_i (uc_occupancy_i),
    .mc_occupancy_i (mc_occupancy_i),
    .uc_departure_i (uc_departure),
    .ctrl_o         (ctrl),
    .granted_o      (granted_o),
    .grant_busy_o   (grant_busy_o)
  );

  // Records in instance order
  // Source 0 is our own bus and source j + 1 is instance (group + 1 + j) mod 4.
  xch_records_t [NUM_GROUPS-1:0] by_instance;

  always_comb begin
    for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
      logic [GROUP_W-1:0] distance;
      distance = GROUP_W'(k) - group_id_i;
      by_instance[k] = (distance == '0) ? records_i[0] : records_i[32'(distance)];
    end
  end

  // Slot control
  logic                        land;
  logic                        land_q;
  logic                        add;
  logic                        pick;
  logic                        read;
  logic                        refresh_turn;
  logic [REFRESH_PERIOD_W-1:0] refresh_count_q;
  logic [REFRESH_PERIOD_W-1:0] refresh_last;

  assign land = aligned_i && phase_i[PH_RECORD];
  assign pick = aligned_i && phase_i[0];
  assign read = aligned_i && phase_i[1];

  // The first slot after reset is a refresh turn. A period of 0 acts as 1, and a count
  // left above a shortened period wraps at once.
  assign refresh_last = (refresh_period_i == '0) ? '0 : refresh_period_i - 1'b1;
  assign refresh_turn = pick && refresh_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_count_q <= '0;
    end else if (pick) begin
      refresh_count_q <= (refresh_count_q >= refresh_last) ? '0 : refresh_count_q + 1'b1;
    end
  end

  // The totals add the records in the phase 0 after they land. The flag holds through the
  // waiting clocks, so the add is never lost to a stretched slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q <= 1'b0;
    end else if (|phase_i) begin
      land_q <= land;
    end
  end

  assign add = land_q && phase_i[0];

  // Coalescers of the local inputs
  // The control records are held for the totals, which add their grants at the next phase 0.
  logic [NUM_GROUPS-1:0][NUM_OUTPUTS-1:0][SUBPORT_W-1:0] uc_subport;
  logic [NUM_GROUPS-1:0][NUM_OUTPUTS-1:0]                uc_loan;
  ctrl_record_t [NUM_GROUPS-1:0]                         ctrl_by_instance;
  ctrl_record_t [NUM_GROUPS-1:0]                         ctrl_by_instance_q;

  for (genvar k = 0; k < NUM_GROUPS; k++) begin : g_instance
    assign ctrl_by_instance[k] = by_instance[k].ctrl;
    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_lane
      assign uc_subport[k][o] = by_instance[k].uc[o].subport;
      assign uc_loan[k][o] = by_instance[k].uc[o].loan;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_by_instance_q <= '0;
    end else if (land) begin
      ctrl_by_instance_q <= ctrl_by_instance;
    end
  end

  for (genvar l = 0; l < NUM_OUTPUTS; l++) begin : g_local
    logic [ ROW_CMP_W-1:0]                  row;
    logic                                   row_exists;
    logic [NUM_GROUPS-1:0][NUM_OUTPUTS-1:0] uc_hit;
    logic [NUM_GROUPS-1:0][MC_COUNT_W-1:0]  mc_count;
    logic [NUM_GROUPS-1:0]                  ctrl_row_hit;
    logic [NUM_GROUPS-1:0]                  ctrl_row_hit_q;

    assign row = local_row(group_id_i, OUTPUT_W'(l));
    assign row_exists = 32'(row) < NUM_INPUTS;

    always_comb begin
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        mc_count[k] = (row_exists && by_instance[k].immediate[INPUT_W'(row)]) ? 1 : 0;
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          uc_hit[k][o] = by_instance[k].uc[o].valid &&
              ROW_CMP_W'(by_instance[k].uc[o].row) == row;
          if (by_instance[k].mc[o].valid && ROW_CMP_W'(by_instance[k].mc[o].row) == row) begin
            mc_count[k] = mc_count[k] + 1'b1;
          end
        end
        ctrl_row_hit[k] = ROW_CMP_W'(by_instance[k].ctrl.row) == row;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_row_hit_q <= '0;
      end else if (land) begin
        ctrl_row_hit_q <= ctrl_row_hit;
      end
    end

    rdg_icrd_input u_input (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .land_i             (land),
      .add_i              (add),
      .pick_i             (pick),
      .read_i             (read),
      .refresh_turn_i     (refresh_turn),
      .uc_hit_i           (uc_hit),
      .uc_subport_i       (uc_subport),
      .uc_loan_i          (uc_loan),
      .mc_count_i         (mc_count),
      .ctrl_i             (ctrl_by_instance),
      .ctrl_row_hit_i     (ctrl_row_hit),
      .ctrl_held_i        (ctrl_by_instance_q),
      .ctrl_row_hit_held_i(ctrl_row_hit_q),
      .credit_update_o    (credit_update_o[l])
    );
  end

  // Assertions
  `RDG_ASSERT_KNOWN(a_group_known, group_id_i, clk_i, rst_ni)
  `RDG_ASSERT(a_group_static, $stable(group_id_i), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_decision_known, decision_i, aligned_i && phase_i[PH_DECISION],
                       clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_records_known, records_i, land, clk_i, rst_ni)
  `RDG_ASSERT(a_phase_onehot, $onehot0(phase_i), clk_i, rst_ni)
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_flag_check
    `RDG_ASSERT(a_flags_not_both,
                aligned_i && phase_i[PH_DECISION] && decision_i[o].valid && sharing[o] |->
                    !(decision_i[o].lend && decision_i[o].take), clk_i, rst_ni)
  end
  `RDG_ASSERT(a_landed_held, land_q |-> phase_i[0] || phase_i == '0, clk_i, rst_ni)

endmodule
