// Configuration and status registers
//
// An APB4 slave with zero wait states. The read value and the error flag are registered in
// the setup phase and driven in the access phase, so the wide read mux has a clock of its
// own; writes act at the end of the access phase. The registers live in six parts:
// configuration (with the sharing settings), events (interrupts, captures, counters), drain
// requests, the shadowed scheduling tables, the shaping settings and the marking settings
// with their counters.
// Each decodes its own words and answers a read with a hit and a word.

`include "rdg_assert.svh"

module rdg_csr
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_csr_pkg::*;
(
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic       [         GROUP_W-1:0]                                group_id_i,
    input  logic       [     SLOT_CYCLES-1:0]                                phase_i,
    input  logic                                                             aligned_i,
    // APB4
    input  logic       [                15:0]                                paddr_i,
    input  logic                                                             psel_i,
    input  logic                                                             penable_i,
    input  logic                                                             pwrite_i,
    input  logic       [                31:0]                                pwdata_i,
    input  logic       [                 3:0]                                pstrb_i,
    // Protection is not checked.
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [                 2:0]                                pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [                31:0]                                prdata_o,
    output logic                                                             pready_o,
    output logic                                                             pslverr_o,
    output logic                                                             irq_o,
    // Events
    input  logic       [      NUM_INPUTS-1:0]                                crc_error_i,
    input  logic       [      NUM_INPUTS-1:0]                                disabled_input_i,
    input  logic       [      NUM_INPUTS-1:0]                                disabled_output_i,
    input  logic       [      NUM_INPUTS-1:0]                                malformed_i,
    input  logic       [      NUM_INPUTS-1:0]                                mc_empty_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                ecf_error_i,
    input  violation_t [      NUM_INPUTS-1:0]                                violation_i,
    input  logic       [      NUM_INPUTS-1:0]                                fence_drop_i,
    input  logic       [      NUM_INPUTS-1:0]                                accepted_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                departure_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                egress_overflow_i,
    input  logic       [       NUM_BANKS-1:0]                                ram_single_i,
    input  ram_error_t [       NUM_BANKS-1:0]                                ram_double_i,
    input  logic       [     XCH_ERROR_W-1:0]                                xch_single_i,
    input  logic       [     XCH_ERROR_W-1:0]                                xch_double_i,
    input  logic                                                             slot_phase_error_i,
    input  logic       [       NUM_BANKS-1:0][    COUNT_W+1:0]               cells_lost_i,
    input  logic                                                             drain_done_i,
    input  logic                                                             drain_abort_i,
    input  logic                                                             err_inject_done_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                context_parity_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                shaped_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                marked_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                loan_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                take_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                recall_i,
    input  logic       [      NUM_INPUTS-1:0]                                plane_left_i,
    input  logic       [     NUM_OUTPUTS-1:0]                                drained_i,
    // Drain sequencer
    output drain_req_t                                                       drain_req_o,
    input  drain_req_t                                                       drain_apply_i,
    input  logic                                                             drain_busy_i,
    input  logic                                                             drain_aborted_i,
    input  logic       [   DRAIN_COUNT_W-1:0]                                drain_queued_i,
    input  logic                                                             drain_resync_pending_i,
    input  logic                                                             drain_queue_full_i,
    // Status
    input  logic                                                             init_done_i,
    input  logic                                                             grant_busy_i,
    input  logic       [     NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0]               fence_i,
    // Configuration
    output logic       [      NUM_INPUTS-1:0]                                input_enable_o,
    output logic       [     NUM_OUTPUTS-1:0]                                output_enable_o,
    output logic       [     NUM_OUTPUTS-1:0]                                subport_mode_o,
    output logic       [REFRESH_PERIOD_W-1:0]                                refresh_period_o,
    output logic       [    DRAIN_TIME_W-1:0]                                drain_time_o,
    output logic       [                23:0]                                drain_timeout_o,
    output logic                                                             scrub_enable_o,
    output inject_t                                                          err_inject_o,
    output logic       [      NUM_INPUTS-1:0][    COUNT_W-1:0]               mc_area_o,
    output logic       [      NUM_INPUTS-1:0][    LIMIT_W-1:0]               mc_limit_o,
    output logic       [     NUM_OUTPUTS-1:0][    LIMIT_W-1:0]               uc_limit_o,
    output logic       [     NUM_OUTPUTS-1:0][  NUM_AREAS-1:0][ LIMIT_W-1:0] eg_limit_o,
    output logic       [     NUM_OUTPUTS-1:0][NUM_CLASSES-1:0]               class_mode_o,
    output logic       [     NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][WEIGHT_W-1:0] class_min_bw_o,
    output logic       [     NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0][WEIGHT_W-1:0] wrr_weight_o,
    output shape_cfg_t [     NUM_OUTPUTS-1:0][NUM_BUCKETS-1:0]               shape_cfg_o,
    output mark_cfg_t  [     NUM_OUTPUTS-1:0]                                mark_cfg_o,
    output share_cfg_t [     NUM_OUTPUTS-1:0]                                share_cfg_o,
    output logic       [     NUM_OUTPUTS-1:0]                                share_pending_o,
    output logic       [   RECALL_IDLE_W-1:0]                                recall_idle_o,
    output logic                                                             recall_idle_write_o
);

  // APB phases
  logic        setup;
  logic        access;
  logic        write;
  logic [15:2] read_addr;
  logic [15:2] write_addr_q;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign write = access && pwrite_i;
  assign pready_o = 1'b1;

  // The address is stable from the setup phase, so writes decode a registered copy and
  // the read mux decodes the port in the setup phase.
  assign read_addr = paddr_i[15:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else if (setup) begin
      write_addr_q <= read_addr;
    end
  end

  // Configuration registers
  // The shadows move at the end of an aligned phase 7 clock, so the units use them from
  // the next phase 0, after any waiting clocks.
  logic        commit;
  logic        config_hit;
  logic [31:0] config_rdata;

  rdg_csr_config u_config (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .group_id_i       (group_id_i),
      .phase_i          (phase_i),
      .aligned_i        (aligned_i),
      .init_done_i      (init_done_i),
      .write_i          (write),
      .write_addr_i     (write_addr_q),
      .wdata_i          (pwdata_i),
      .strb_i           (pstrb_i),
      .read_addr_i      (read_addr),
      .read_hit_o       (config_hit),
      .read_data_o      (config_rdata),
      .err_inject_done_i(err_inject_done_i),
      .drain_apply_i    (drain_apply_i),
      .commit_o         (commit),
      .input_enable_o   (input_enable_o),
      .output_enable_o  (output_enable_o),
      .subport_mode_o   (subport_mode_o),
      .refresh_period_o (refresh_period_o),
      .drain_time_o     (drain_time_o),
      .drain_timeout_o  (drain_timeout_o),
      .scrub_enable_o   (scrub_enable_o),
      .err_inject_o     (err_inject_o),
      .mc_area_o        (mc_area_o),
      .mc_limit_o       (mc_limit_o),
      .uc_limit_o       (uc_limit_o),
      .eg_limit_o       (eg_limit_o),
      .share_cfg_o      (share_cfg_o),
      .share_pending_o  (share_pending_o),
      .recall_idle_o    (recall_idle_o),
      .recall_idle_write_o(recall_idle_write_o)
  );

  // Events, interrupts and counters
  logic        events_hit;
  logic [31:0] events_rdata;

  rdg_csr_events u_events (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (write),
      .write_addr_i      (write_addr_q),
      .wdata_i           (pwdata_i),
      .strb_i            (pstrb_i),
      .read_addr_i       (read_addr),
      .read_hit_o        (events_hit),
      .read_data_o       (events_rdata),
      .irq_o             (irq_o),
      .crc_error_i       (crc_error_i),
      .disabled_input_i  (disabled_input_i),
      .disabled_output_i (disabled_output_i),
      .malformed_i       (malformed_i),
      .mc_empty_i        (mc_empty_i),
      .ecf_error_i       (ecf_error_i),
      .violation_i       (violation_i),
      .fence_drop_i      (fence_drop_i),
      .accepted_i        (accepted_i),
      .departure_i       (departure_i),
      .egress_overflow_i (egress_overflow_i),
      .ram_single_i      (ram_single_i),
      .ram_double_i      (ram_double_i),
      .xch_single_i      (xch_single_i),
      .xch_double_i      (xch_double_i),
      .slot_phase_error_i(slot_phase_error_i),
      .cells_lost_i      (cells_lost_i),
      .drain_done_i      (drain_done_i),
      .drain_abort_i     (drain_abort_i),
      .context_parity_i  (context_parity_i),
      .loan_i            (loan_i),
      .take_i            (take_i),
      .recall_i          (recall_i),
      .drained_i         (drained_i)
  );

  // Drain requests and status
  logic        drain_hit;
  logic [31:0] drain_rdata;
  logic        drain_refuse;

  rdg_csr_drain u_drain (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .setup_i               (setup),
      .setup_write_i         (pwrite_i),
      .setup_addr_i          (read_addr),
      .wdata_i               (pwdata_i),
      .strb_i                (pstrb_i),
      .access_write_i        (write),
      .read_addr_i           (read_addr),
      .read_hit_o            (drain_hit),
      .read_data_o           (drain_rdata),
      .refuse_o              (drain_refuse),
      .drain_req_o           (drain_req_o),
      .drain_busy_i          (drain_busy_i),
      .drain_aborted_i       (drain_aborted_i),
      .drain_queued_i        (drain_queued_i),
      .drain_resync_pending_i(drain_resync_pending_i),
      .drain_queue_full_i    (drain_queue_full_i)
  );

  // Shadowed tables
  logic        shadow_hit;
  logic [31:0] shadow_rdata;

  rdg_csr_shadow u_shadow (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (write),
      .write_addr_i  (write_addr_q),
      .read_addr_i   (read_addr),
      .wdata_i       (pwdata_i),
      .strb_i        (pstrb_i),
      .commit_i      (commit),
      .hit_o         (shadow_hit),
      .rdata_o       (shadow_rdata),
      .class_mode_o  (class_mode_o),
      .class_min_bw_o(class_min_bw_o),
      .wrr_weight_o  (wrr_weight_o)
  );

  // Shaping settings and counters
  logic        shape_hit;
  logic [31:0] shape_rdata;

  rdg_csr_shape u_shape (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write),
      .write_addr_i(write_addr_q),
      .read_addr_i (read_addr),
      .wdata_i     (pwdata_i),
      .strb_i      (pstrb_i),
      .commit_i    (commit),
      .shaped_i    (shaped_i),
      .hit_o       (shape_hit),
      .rdata_o     (shape_rdata),
      .shape_cfg_o (shape_cfg_o)
  );

  // Marking settings and counters
  logic        mark_hit;
  logic [31:0] mark_rdata;

  rdg_csr_mark u_mark (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write),
      .write_addr_i(write_addr_q),
      .read_addr_i (read_addr),
      .wdata_i     (pwdata_i),
      .strb_i      (pstrb_i),
      .commit_i    (commit),
      .marked_i    (marked_i),
      .hit_o       (mark_hit),
      .rdata_o     (mark_rdata),
      .mark_cfg_o  (mark_cfg_o)
  );

  // Identification, status and fences
  logic        status_hit;
  logic [31:0] status_rdata;
  logic [63:0] fence_row;
  logic [63:0] left_row;

  assign fence_row = 64'(fence_i[pair_output(read_addr)]);
  assign left_row = 64'(plane_left_i);

  always_comb begin
    status_hit   = 1'b0;
    status_rdata = '0;
    if (read_addr == REG_ID[15:2]) begin
      status_hit   = 1'b1;
      status_rdata = status_rdata | ID_VALUE;
    end
    if (read_addr == REG_CONFIG[15:2]) begin
      status_hit          = 1'b1;
      status_rdata[7:0]   = 8'(NUM_INPUTS);
      status_rdata[15:8]  = 8'(NUM_OUTPUTS);
      status_rdata[23:16] = 8'(XP_DEPTH - 1);
      status_rdata[25:24] = group_id_i;
    end
    if (read_addr == REG_STATUS[15:2]) begin
      status_hit      = 1'b1;
      status_rdata[0] = init_done_i;
      status_rdata[1] = aligned_i;
      status_rdata[2] = drain_busy_i;
      status_rdata[3] = grant_busy_i;
    end
    if (read_addr == REG_PLANE_LEFT_LO[15:2]) begin
      status_hit   = 1'b1;
      status_rdata = status_rdata | left_row[31:0];
    end
    if (read_addr == REG_PLANE_LEFT_HI[15:2]) begin
      status_hit   = 1'b1;
      status_rdata = status_rdata | left_row[63:32];
    end
    if (read_addr == REG_PLANE_DRAINED[15:2]) begin
      status_hit   = 1'b1;
      status_rdata = status_rdata | 32'(drained_i);
    end
    if (pair_hit(read_addr, REG_FENCE)) begin
      status_hit   = 1'b1;
      status_rdata = status_rdata | (paddr_i[2] ? fence_row[63:32] : fence_row[31:0]);
    end
  end

  // Read data; the parts decode disjoint words, so their words are ORed.
  logic [31:0] rdata_q;
  logic        error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (setup) begin
      rdata_q <= status_rdata | config_rdata | events_rdata | drain_rdata | shadow_rdata
          | mark_rdata
          | shape_rdata;
      error_q <= !(status_hit || config_hit || events_hit || drain_hit || shadow_hit || shape_hit
          || mark_hit);
    end
  end

  assign prdata_o  = rdata_q;
  assign pslverr_o = access && (error_q || drain_refuse);

  // Assertions
`ifndef SYNTHESIS
  // A commit is followed by waiting clocks or phase 0, and the first phase after it is 0
  logic commit_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_seen_q <= 1'b0;
    end else if (commit) begin
      commit_seen_q <= 1'b1;
    end else if (phase_i != '0) begin
      commit_seen_q <= 1'b0;
    end
  end
`endif

  `RDG_ASSERT(a_access_follows_setup, access |-> $past(psel_i), clk_i, rst_ni)
  `RDG_ASSERT(a_address_stable, access |-> $stable(paddr_i), clk_i, rst_ni)
  `RDG_ASSERT(a_write_data_stable, write |-> $stable(pwdata_i) && $stable(pstrb_i), clk_i, rst_ni)
  `RDG_ASSERT(a_one_part_hits, $onehot0({status_hit, config_hit, events_hit, drain_hit, shadow_hit,
                                         shape_hit, mark_hit}), clk_i, rst_ni)
  `RDG_ASSERT(a_commit_into_phase_0, commit_seen_q && phase_i != '0 |-> aligned_i && phase_i[0],
              clk_i, rst_ni)
  `RDG_COVER(c_commit_before_wait, commit_seen_q && phase_i == '0, clk_i, rst_ni)
  `RDG_ASSERT(a_apply_in_phase_0, drain_apply_i.valid |-> phase_i[0] && aligned_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_prdata_known, prdata_o, access, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_pslverr_known, pslverr_o, access, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_port_bits,
                   NUM_PORTS <= 64 && NUM_INPUTS <= NUM_PORTS && NUM_OUTPUTS == (1 << OUTPUT_W))

endmodule
