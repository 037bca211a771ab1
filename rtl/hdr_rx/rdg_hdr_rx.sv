// Header receiver of all input channels
//
// Every channel's header and the egress credit fields of our own outputs are captured at
// the end of phase 5. During phase 6 each header is checked and filtered against the group,
// the enables and the sub-port modes, and each field is checked. The results are registered
// at the end of phase 6, so every output is valid during phase 7 and zero in other clocks.
// The left bits of the plane switch-over also move at the end of phase 6, but they are state:
// a plane marker sets its input's bit, and an idle slot or any other good header clears it.

`include "rdg_assert.svh"

module rdg_hdr_rx
  import rdg_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic           [    GROUP_W-1:0] group_id_i,
    input  logic           [SLOT_CYCLES-1:0] phase_i,
    input  logic                             aligned_i,
    input  logic                             init_done_i,
    input  logic           [ NUM_INPUTS-1:0] hdr_valid_i,
    input  cell_header_t   [ NUM_INPUTS-1:0] hdr_i,
    input  egress_field_t  [ NUM_INPUTS-1:0] egress_field_i,
    input  logic           [ NUM_INPUTS-1:0] input_enable_i,
    input  logic           [NUM_OUTPUTS-1:0] output_enable_i,
    input  logic           [NUM_OUTPUTS-1:0] subport_mode_i,
    input  logic [NUM_INPUTS-1:0][NUM_OUTPUTS*NUM_SUBPORTS:0] granted_i,
    output arrival_t       [ NUM_INPUTS-1:0] arrival_o,
    output logic           [ NUM_INPUTS-1:0] immediate_o,
    output egress_report_t [NUM_OUTPUTS-1:0] egress_report_o,
    output logic           [ NUM_INPUTS-1:0] crc_error_o,
    output logic           [ NUM_INPUTS-1:0] disabled_input_o,
    output logic           [ NUM_INPUTS-1:0] disabled_output_o,
    output logic           [ NUM_INPUTS-1:0] malformed_o,
    output logic           [ NUM_INPUTS-1:0] mc_empty_o,
    output logic           [NUM_OUTPUTS-1:0] ecf_error_o,
    output logic           [ NUM_INPUTS-1:0] left_o,
    output logic                             all_left_o
);

  logic                             capture;
  logic                             evaluate;
  logic                             live;

  logic                             live_q;
  logic           [ NUM_INPUTS-1:0] hdr_valid_q;
  cell_header_t   [ NUM_INPUTS-1:0] hdr_q;
  egress_field_t  [NUM_OUTPUTS-1:0] field_select;
  logic           [NUM_OUTPUTS-1:0] field_present;
  logic           [NUM_OUTPUTS-1:0] field_valid_q;
  egress_field_t  [NUM_OUTPUTS-1:0] field_q;

  arrival_t       [ NUM_INPUTS-1:0] arrival_d;
  logic           [ NUM_INPUTS-1:0] immediate_d;
  logic           [ NUM_INPUTS-1:0] crc_error_d;
  logic           [ NUM_INPUTS-1:0] disabled_input_d;
  logic           [ NUM_INPUTS-1:0] disabled_output_d;
  logic           [ NUM_INPUTS-1:0] malformed_d;
  logic           [ NUM_INPUTS-1:0] mc_empty_d;
  logic           [ NUM_INPUTS-1:0] marker_d;
  logic           [ NUM_INPUTS-1:0] crc_bad_d;
  logic           [ NUM_INPUTS-1:0] left_d;
  egress_report_t [NUM_OUTPUTS-1:0] report_d;
  logic           [NUM_OUTPUTS-1:0] ecf_error_d;

  arrival_t       [ NUM_INPUTS-1:0] arrival_q;
  logic           [ NUM_INPUTS-1:0] immediate_q;
  logic           [ NUM_INPUTS-1:0] crc_error_q;
  logic           [ NUM_INPUTS-1:0] disabled_input_q;
  logic           [ NUM_INPUTS-1:0] disabled_output_q;
  logic           [ NUM_INPUTS-1:0] malformed_q;
  logic           [ NUM_INPUTS-1:0] mc_empty_q;
  egress_report_t [NUM_OUTPUTS-1:0] report_q;
  logic           [NUM_OUTPUTS-1:0] ecf_error_q;
  logic           [ NUM_INPUTS-1:0] left_q;
  logic                             all_left_q;

  // Headers are ignored until the slot is aligned and the init sweep has ended, so those
  // two gate the capture and nothing later needs to look at them again.
  assign capture = phase_i[PH_HEADER];
  assign evaluate = phase_i[PH_ARRIVAL-1];
  assign live = aligned_i && init_done_i;

  // Field of each local output
  // Channel g * NUM_OUTPUTS + o carries output o's field. At the layout size the channels
  // of groups above 0 do not exist, so their fields read as absent.
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_field
    egress_field_t [NUM_GROUPS-1:0] candidate;
    logic          [NUM_GROUPS-1:0] present;

    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      if (g * NUM_OUTPUTS + o < NUM_INPUTS) begin : g_present
        assign candidate[g] = egress_field_i[g*NUM_OUTPUTS+o];
        assign present[g]   = 1'b1;
      end else begin : g_absent
        assign candidate[g] = '0;
        assign present[g]   = 1'b0;
      end
    end

    assign field_select[o]  = candidate[group_id_i];
    assign field_present[o] = present[group_id_i];
  end

  // Capture in phase 5
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      hdr_valid_q   <= '0;
      hdr_q         <= '0;
      field_valid_q <= '0;
      field_q       <= '0;
    end else if (capture) begin
      live_q        <= live;
      hdr_valid_q   <= live ? hdr_valid_i : '0;
      hdr_q         <= hdr_i;
      field_valid_q <= live ? field_present : '0;
      field_q       <= field_select;
    end
  end

  // Check in phase 6
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_channel
    rdg_hdr_check u_check (
        .valid_i          (hdr_valid_q[i]),
        .hdr_i            (hdr_q[i]),
        .group_id_i       (group_id_i),
        .input_enable_i   (input_enable_i[i]),
        .output_enable_i  (output_enable_i),
        .subport_mode_i   (subport_mode_i),
        .granted_i        (granted_i[i]),
        .arrival_o        (arrival_d[i]),
        .immediate_o      (immediate_d[i]),
        .crc_error_o      (crc_error_d[i]),
        .disabled_input_o (disabled_input_d[i]),
        .disabled_output_o(disabled_output_d[i]),
        .malformed_o      (malformed_d[i]),
        .mc_empty_o       (mc_empty_d[i]),
        .marker_o         (marker_d[i]),
        .crc_bad_o        (crc_bad_d[i])
    );
  end

  // A disabled port's field is ignored, so it raises no error either.
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_report
    rdg_ecf_check u_check (
        .valid_i (field_valid_q[o] && output_enable_i[o]),
        .field_i (field_q[o]),
        .report_o(report_d[o]),
        .error_o (ecf_error_d[o])
    );
  end

  // Results for phase 7
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_q         <= '0;
      immediate_q       <= '0;
      crc_error_q       <= '0;
      disabled_input_q  <= '0;
      disabled_output_q <= '0;
      malformed_q       <= '0;
      mc_empty_q        <= '0;
      report_q          <= '0;
      ecf_error_q       <= '0;
    end else begin
      arrival_q         <= evaluate ? arrival_d : '0;
      immediate_q       <= evaluate ? immediate_d : '0;
      crc_error_q       <= evaluate ? crc_error_d : '0;
      disabled_input_q  <= evaluate ? disabled_input_d : '0;
      disabled_output_q <= evaluate ? disabled_output_d : '0;
      malformed_q       <= evaluate ? malformed_d : '0;
      mc_empty_q        <= evaluate ? mc_empty_d : '0;
      report_q          <= evaluate ? report_d : '0;
      ecf_error_q       <= evaluate ? ecf_error_d : '0;
    end
  end

  // Left bits
  // Only a header with a CRC error keeps the bit; in an ignored slot live_q is low and
  // every bit holds.
  assign left_d = marker_d | (left_q & crc_bad_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q     <= '0;
      all_left_q <= 1'b0;
    end else if (evaluate) begin
      if (live_q) begin
        left_q <= left_d;
      end
      if (aligned_i) begin
        all_left_q <= &((live_q ? left_d : left_q) | ~input_enable_i);
      end
    end
  end

  assign left_o = left_q;
  assign all_left_o = all_left_q;

  assign arrival_o = arrival_q;
  assign immediate_o = immediate_q;
  assign egress_report_o = report_q;
  assign crc_error_o = crc_error_q;
  assign disabled_input_o = disabled_input_q;
  assign disabled_output_o = disabled_output_q;
  assign malformed_o = malformed_q;
  assign mc_empty_o = mc_empty_q;
  assign ecf_error_o = ecf_error_q;

  // Assertions
  logic [NUM_INPUTS-1:0] arrival_valid;
  logic [NUM_OUTPUTS-1:0] report_valid;
  logic any_output;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_valid
    assign arrival_valid[i] = arrival_q[i].valid;

    `RDG_ASSERT(
        a_one_outcome, $onehot0(
        {arrival_valid[i], immediate_q[i], crc_error_q[i], disabled_input_q[i], malformed_q[i]}),
        clk_i, rst_ni)
    `RDG_ASSERT(a_fanout_set, arrival_valid[i] |-> arrival_q[i].fanout != '0, clk_i, rst_ni)
    `RDG_ASSERT(
        a_unicast_single,
        arrival_valid[i] && arrival_q[i].cell_type == CELL_UNICAST |-> $onehot(arrival_q[i].fanout),
        clk_i, rst_ni)
    `RDG_ASSERT(a_mc_empty_releases, mc_empty_q[i] == immediate_q[i], clk_i, rst_ni)
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_report_valid
    assign report_valid[o] = report_q[o].valid;
  end

  assign any_output = |{arrival_valid, immediate_q, crc_error_q, disabled_input_q,
                        disabled_output_q, malformed_q, mc_empty_q, report_valid, ecf_error_q};

  `RDG_ASSERT(a_outputs_after_phase6, any_output |-> $past(evaluate), clk_i, rst_ni)
  `RDG_ASSERT(a_outputs_aligned, any_output |-> aligned_i, clk_i, rst_ni)
  `RDG_ASSERT(a_left_in_phase7, !$stable(left_q) |-> $past(evaluate && live_q), clk_i, rst_ni)
  `RDG_ASSERT(a_report_not_error, (report_valid & ecf_error_q) == '0, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_phase_known, phase_i, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_two_stages, PH_HEADER + 2 == PH_ARRIVAL)
  `RDG_ASSERT_KNOWN(a_outputs_known, {arrival_q, immediate_q, report_q}, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_left_known, {left_q, all_left_q}, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_events_known, {crc_error_q, disabled_input_q, disabled_output_q, malformed_q,
                                     mc_empty_q, ecf_error_q}, clk_i, rst_ni)

endmodule
