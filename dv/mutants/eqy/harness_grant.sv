// Slot timer and grant walker, held in reset in the first clock
module eq_harness
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   slot_sync_i,
  input  logic                                   init_done_i,
  input  logic         [ NUM_INPUTS-1:0]         input_enable_i,
  input  logic         [NUM_OUTPUTS-1:0]         output_enable_i,
  input  logic         [NUM_OUTPUTS-1:0]         subport_mode_i,
  input  logic         [ NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_i,
  input  logic         [NUM_OUTPUTS-1:0][LIMIT_W-1:0] uc_limit_i,
  input  logic         [ NUM_INPUTS-1:0][LIMIT_W-1:0] mc_limit_i,
  input  logic         [DRAIN_TIME_W-1:0]        drain_time_i,
  input  drain_scope_t                           revoke_i,
  input  drain_scope_t                           grant_i,
  output occ_query_t                             occ_query_o,
  input  logic         [NUM_SUBPORTS-1:0][COUNT_W-1:0] uc_occupancy_i,
  input  logic         [COUNT_W-1:0]             mc_occupancy_i,
  input  uc_record_t   [NUM_OUTPUTS-1:0]         uc_departure_i,
  output ctrl_record_t                           ctrl_o,
  output logic         [ NUM_INPUTS-1:0][NUM_OUTPUTS*NUM_SUBPORTS:0] granted_o,
  output logic                                   grant_busy_o
);
  logic started_q = 1'b0;
  logic rst_n;
  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = rst_ni && started_q;

  // The init sweep holds init_done low for XP_DEPTH + 8 clocks after a reset, so it stays
  // low here for 16 clocks. The drain sequencer sends no revoke or grant set before it has
  // counted an aligned slot end, so those stay low until a phase 7 has passed as well.
  logic [4:0] since_reset_q;
  logic       slot_end_seen_q;
  logic       settled;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q   <= '0;
      slot_end_seen_q <= 1'b0;
    end else begin
      if (!since_reset_q[4]) since_reset_q <= since_reset_q + 5'd1;
      if (aligned && phase[SLOT_CYCLES-1]) slot_end_seen_q <= 1'b1;
    end
  end

  assign settled = since_reset_q[4] && slot_end_seen_q;

  rdg_slot_timer u_timer (
    .clk_i(clk_i), .rst_ni(rst_n), .slot_sync_i(slot_sync_i),
    .phase_o(phase), .aligned_o(aligned), .phase_error_o()
  );

  rdg_icrd_grant u_unit (
    .clk_i(clk_i), .rst_ni(rst_n), .phase_i(phase), .aligned_i(aligned),
    .init_done_i(init_done_i && since_reset_q[4]), .input_enable_i(input_enable_i),
    .output_enable_i(output_enable_i), .subport_mode_i(subport_mode_i), .mc_area_i(mc_area_i),
    .uc_limit_i(uc_limit_i), .mc_limit_i(mc_limit_i), .drain_time_i(drain_time_i),
    .revoke_i(settled ? revoke_i : '0), .grant_i(settled ? grant_i : '0), .occ_query_o(occ_query_o),
    .uc_occupancy_i(uc_occupancy_i), .mc_occupancy_i(mc_occupancy_i),
    .uc_departure_i(uc_departure_i), .ctrl_o(ctrl_o), .granted_o(granted_o), .grant_busy_o(grant_busy_o)
  );
endmodule
