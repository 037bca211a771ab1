// Egress credit tracker
//
// For every output and egress area we keep the running total of cells sent and the freed total
// last reported by the egress interface, both modulo 256. An area has credit while their
// difference is below its limit. After reset, and while an output is disabled, its areas have no
// credit; once enabled it waits until every area has reported empty and takes the reported
// totals as its base. A reload from the drain makes only the unicast areas wait again, and
// the multicast area keeps running. A counted cell whose dequeue is refused (a double error
// in the pointer memory) never reaches the egress buffer, so its count is taken back at phase 7.

`include "rdg_assert.svh"

module rdg_ecrd
  import rdg_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic           [SLOT_CYCLES-1:0]                             phase_i,
    input  logic                                                         aligned_i,
    input  logic           [NUM_OUTPUTS-1:0]                             output_enable_i,
    input  port_mode_e     [NUM_OUTPUTS-1:0]                             subport_mode_i,
    input  logic           [NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0] limit_i,
    input  egress_report_t [NUM_OUTPUTS-1:0]                             report_i,
    input  decision_t      [NUM_OUTPUTS-1:0]                             decision_i,
    input  dequeue_t       [NUM_OUTPUTS-1:0]                             dequeue_i,
    input  logic           [NUM_OUTPUTS-1:0]                             reload_i,
    output logic           [NUM_OUTPUTS-1:0][NUM_AREAS-1:0]              area_credit_o,
    output logic           [NUM_OUTPUTS-1:0]                             uc_idle_o,
    output logic           [NUM_OUTPUTS-1:0]                             overflow_o
);

  localparam int unsigned UcAreas = NUM_SUBPORTS;

  for (genvar out = 0; out < NUM_OUTPUTS; out++) begin : g_output
    logic                                        count_valid;
    logic           [   AREA_W-1:0]              count_area;
    logic                                        counted_q;
    logic           [   AREA_W-1:0]              counted_area_q;
    logic                                        refund;
    logic                                        report_valid;
    egress_report_t                              report;
    logic                                        reload;
    logic                                        uc_active;
    logic                                        mc_active_q;
    logic                                        mc_active_d;
    logic           [NUM_AREAS-1:0]              area_active;
    logic           [NUM_AREAS-1:0]              based_q;
    logic           [NUM_AREAS-1:0]              based_d;
    logic           [NUM_AREAS-1:0][TOTAL_W-1:0] sent_q;
    logic           [NUM_AREAS-1:0][TOTAL_W-1:0] sent_d;
    logic           [NUM_AREAS-1:0][TOTAL_W-1:0] reported_q;
    logic           [NUM_AREAS-1:0][TOTAL_W-1:0] reported_d;
    logic           [NUM_AREAS-1:0][TOTAL_W-1:0] outstanding_q;
    logic           [NUM_AREAS-1:0][TOTAL_W-1:0] outstanding_d;
    logic           [NUM_AREAS-1:0]              credit_q;
    logic           [NUM_AREAS-1:0]              credit_d;
    logic                                        overflow_q;
    logic                                        overflow_d;
    logic                                        uc_idle_q;
    logic                                        uc_idle_d;

    // Events of the slot
    // In port mode every unicast cell uses area 0. A discarded cell leaves no egress credit.
    assign count_valid = aligned_i & phase_i[PH_DECISION] & decision_i[out].valid &
        ~decision_i[out].discard;
    assign count_area = (decision_i[out].cell_type == CELL_MULTICAST) ? AREA_W'(MC_AREA_INDEX) :
        (subport_mode_i[out] == MODE_SUBPORT) ? AREA_W'(decision_i[out].subport) : '0;
    assign refund = aligned_i & phase_i[PH_DEQUEUE] & counted_q & ~dequeue_i[out].valid &
        area_active[counted_area_q];
    assign report = report_i[out];
    assign report_valid = aligned_i & phase_i[PH_ARRIVAL] & report.valid & output_enable_i[out];
    assign reload = aligned_i & phase_i[0] & reload_i[out];

    // The unicast areas need every area based. The multicast area, once based, stays so
    // through a reload of the unicast areas.
    assign uc_active = &based_q;
    for (genvar area = 0; area < NUM_AREAS; area++) begin : g_active
      assign area_active[area] = (area == MC_AREA_INDEX) ? mc_active_q : uc_active;
    end

    always_comb begin
      for (int unsigned area = 0; area < NUM_AREAS; area++) begin
        outstanding_q[area] = sent_q[area] - reported_q[area];
      end
    end

    // Next state of each area
    always_comb begin
      logic [TOTAL_W-1:0] moved;
      based_d = based_q;
      sent_d = sent_q;
      reported_d = reported_q;
      overflow_d = 1'b0;
      for (int unsigned area = 0; area < NUM_AREAS; area++) begin
        moved = report.total - reported_q[area];

        // Cell sent, or taken back
        if (count_valid && count_area == AREA_W'(area)) begin
          sent_d[area] = sent_q[area] + TOTAL_W'(1);
        end
        if (refund && counted_area_q == AREA_W'(area)) begin
          sent_d[area] = sent_q[area] - TOTAL_W'(1);
        end

        // Report
        // Before the base is complete every report restarts its area at the reported total,
        // and only an empty one counts towards the base. Later a total that moved past the cells
        // sent is an overflow, and the area restarts at the reported total with its full limit.
        if (report_valid && report.area == AREA_W'(area)) begin
          reported_d[area] = report.total;
          if (!area_active[area]) begin
            based_d[area] = report.empty;
            sent_d[area]  = report.total;
          end else if (moved > TOTAL_W'(sent_d[area] - reported_q[area])) begin
            overflow_d   = 1'b1;
            sent_d[area] = report.total;
          end
        end
      end

      // Reload and disabled output
      if (reload) begin
        based_d[UcAreas-1:0] = '0;
      end
      if (!output_enable_i[out]) begin
        based_d = '0;
      end
    end

    assign mc_active_d = output_enable_i[out] && (mc_active_q || &based_d);

    // Credit from the next state, so that it is in place at the next phase 0
    always_comb begin
      for (int unsigned area = 0; area < NUM_AREAS; area++) begin
        outstanding_d[area] = sent_d[area] - reported_d[area];
        credit_d[area] = ((area == MC_AREA_INDEX) ? mc_active_d : &based_d) &&
            (outstanding_d[area] < limit_i[out][area]);
      end
    end

    // Unicast areas in use with every sent cell reported freed
    always_comb begin
      uc_idle_d = 1'b1;
      for (int unsigned area = 0; area < UcAreas; area++) begin
        if ((area == 0 || subport_mode_i[out] == MODE_SUBPORT) && outstanding_d[area] != '0) begin
          uc_idle_d = 1'b0;
        end
      end
    end

    // Cell counted in this slot, until its dequeue result at phase 7
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counted_q      <= 1'b0;
        counted_area_q <= '0;
      end else if (count_valid) begin
        counted_q      <= 1'b1;
        counted_area_q <= count_area;
      end else if (!aligned_i || phase_i[PH_DEQUEUE]) begin
        counted_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        based_q     <= '0;
        sent_q      <= '0;
        reported_q  <= '0;
        credit_q    <= '0;
        overflow_q  <= 1'b0;
        mc_active_q <= 1'b0;
        uc_idle_q   <= 1'b1;
      end else begin
        based_q     <= based_d;
        sent_q      <= sent_d;
        reported_q  <= reported_d;
        credit_q    <= credit_d;
        overflow_q  <= overflow_d;
        mc_active_q <= mc_active_d;
        uc_idle_q   <= uc_idle_d;
      end
    end

    assign area_credit_o[out] = credit_q;
    assign overflow_o[out] = overflow_q;
    assign uc_idle_o[out] = uc_idle_q;

    `RDG_ASSERT(a_report_area, report_valid |-> report.area < AREA_W'(NUM_AREAS), clk_i, rst_ni)
    `RDG_ASSERT(a_count_no_wrap,
                count_valid && area_active[count_area] |-> outstanding_q[count_area] != '1, clk_i,
                rst_ni)
    `RDG_ASSERT(a_reload_in_phase, reload_i[out] |-> phase_i[0] || !aligned_i, clk_i, rst_ni)
    `RDG_ASSERT(a_count_apart, !(count_valid && report_valid), clk_i, rst_ni)
    `RDG_ASSERT(a_refund_counted, refund |-> outstanding_q[counted_area_q] != '0, clk_i, rst_ni)
    `RDG_ASSERT_KNOWN(a_credit_known, credit_q, clk_i, rst_ni)
  end

  `RDG_ASSERT_INIT(a_phases_apart, PH_DECISION != PH_ARRIVAL)
  `RDG_ASSERT_INIT(a_multicast_area_last, MC_AREA_INDEX == UcAreas && NUM_AREAS == UcAreas + 1)

endmodule
