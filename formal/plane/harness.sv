// Proof harness of the plane switch-over: the header receiver's left bits and all_left feed the
// drained bit of every output, with headers, enables, queue flags and fences all free.

module formal_plane
  import rdg_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   wait_i,
    input logic                                                   align_i,
    input logic                                                   init_done_i,
    input logic         [ NUM_INPUTS-1:0]                         hdr_valid_i,
    input cell_header_t [ NUM_INPUTS-1:0]                         hdr_i,
    input logic         [ NUM_INPUTS-1:0]                         input_enable_i,
    input logic         [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input logic         [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]         fence_i
);

  // Reset in the first clock only, then slots from phase 0, each followed by waiting clocks
  // that the environment chooses. The instance aligns at a phase 0 of its choice and stays so.
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = !first_q;

  logic [PHASE_W-1:0] phase_count_q;
  logic waiting_q;
  logic aligned_q;
  logic [SLOT_CYCLES-1:0] phase;
  logic [GROUP_W-1:0] group_id;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      phase_count_q <= '0;
      waiting_q <= 1'b0;
      aligned_q <= 1'b0;
    end else begin
      if (waiting_q || phase_count_q == PHASE_W'(SLOT_CYCLES - 1)) begin
        phase_count_q <= '0;
        waiting_q <= wait_i;
        if (!wait_i && align_i) aligned_q <= 1'b1;
      end else begin
        phase_count_q <= phase_count_q + PHASE_W'(1);
      end
    end
  end

  assign phase = waiting_q ? '0 : SLOT_CYCLES'(1) << phase_count_q;

  always_ff @(posedge clk_i) group_id <= group_id;

  // Header receiver
  logic [NUM_INPUTS-1:0] left;
  logic all_left;

  // verilator lint_off PINCONNECTEMPTY
  rdg_hdr_rx u_hdr_rx (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .group_id_i       (group_id),
      .phase_i          (phase),
      .aligned_i        (aligned_q),
      .init_done_i      (init_done_i),
      .hdr_valid_i      (hdr_valid_i),
      .hdr_i            (hdr_i),
      .egress_field_i   ('0),
      .input_enable_i   (input_enable_i),
      .output_enable_i  ('1),
      .subport_mode_i   ('0),
      .granted_i        ('1),
      .arrival_o        (),
      .immediate_o      (),
      .egress_report_o  (),
      .crc_error_o      (),
      .disabled_input_o (),
      .disabled_output_o(),
      .malformed_o      (),
      .mc_empty_o       (),
      .ecf_error_o      (),
      .left_o           (left),
      .all_left_o       (all_left)
  );

  // Drained bit of every output
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    logic drained;

    rdg_oarb_drained u_drained (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .phase_i      (phase),
        .aligned_i    (aligned_q),
        .nonempty_i   (nonempty_i[o]),
        .fence_i      (fence_i[o]),
        .all_left_i   (all_left),
        .column_busy_o(),
        .drained_o    (drained)
    );

    rdg_oarb_drained_props u_props (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .phase_i       (phase),
        .aligned_i     (aligned_q),
        .nonempty_i    (nonempty_i[o]),
        .fence_i       (fence_i[o]),
        .input_enable_i(input_enable_i),
        .left_i        (left),
        .drained_i     (drained)
    );
  end
  // verilator lint_on PINCONNECTEMPTY

endmodule
