// Egress header builder
//
// The departure of slot u is held from the end of phase 7, together with its congestion
// mark, which the class mask of that slot gates. At the end of phase 2 of slot u + 1 it is
// joined with that slot's ingress credit update and the CRC-8 is added, so the header is
// valid during phase 3. An output with no departure, or whose cell was discarded by a flush,
// sends an idle header, which still carries its credit update, and the type bit of an idle
// header carries the output's drained bit of the slot before. Outside phase 3, and before
// alignment, the port is zero.

`include "rdg_assert.svh"

module rdg_ehb
  import rdg_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic           [SLOT_CYCLES-1:0] phase_i,
    input  logic                             aligned_i,
    // Row and address of a departure go to the data slices, not into the header, and the
    // thresholds of MARK are applied where the measures are taken.
    // verilator lint_off UNUSEDSIGNAL
    input  dequeue_t       [NUM_OUTPUTS-1:0] dequeue_i,
    input  mark_cfg_t      [NUM_OUTPUTS-1:0] mark_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [NUM_OUTPUTS-1:0] mc_backlog_i,
    input  credit_update_t [NUM_OUTPUTS-1:0] credit_update_i,
    input  logic           [NUM_OUTPUTS-1:0] drained_i,
    output logic           [NUM_OUTPUTS-1:0] egress_valid_o,
    output egress_header_t [NUM_OUTPUTS-1:0] egress_hdr_o,
    output logic           [NUM_OUTPUTS-1:0] marked_o
);

  localparam int unsigned CoveredWidth = $bits(egress_header_t) - 8;

  typedef struct packed {
    logic                 valid;
    logic                 mark;
    cell_type_e           cell_type;
    logic [CLASS_W-1:0]   cls;
    logic [SUBPORT_W-1:0] subport;
  } departure_t;

  logic                             departure_load;
  logic                             header_load;
  logic           [NUM_OUTPUTS-1:0] departing;
  logic           [NUM_OUTPUTS-1:0] class_marked;
  logic           [NUM_OUTPUTS-1:0] contention_hit;
  logic           [NUM_OUTPUTS-1:0] backlog_hit;
  departure_t     [NUM_OUTPUTS-1:0] departure_d;
  departure_t     [NUM_OUTPUTS-1:0] departure_q;
  egress_header_t [NUM_OUTPUTS-1:0] header_d;
  egress_header_t [NUM_OUTPUTS-1:0] header_q;
  logic           [NUM_OUTPUTS-1:0] valid_q;
  logic           [NUM_OUTPUTS-1:0] marked_q;

  assign departure_load = aligned_i && phase_i[PH_DEQUEUE];
  assign header_load = aligned_i && phase_i[PH_CREDIT_UPDATE];

  // Departures and their marks
  // A multicast cell leaves with sub-port 0 whatever its queue record says.
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_departure
    logic backlog;

    assign departing[o] = dequeue_i[o].valid && !dequeue_i[o].discard;
    assign class_marked[o] = mark_cfg_i[o].class_mask[dequeue_i[o].cls];
    assign backlog = (dequeue_i[o].cell_type == CELL_UNICAST) ? dequeue_i[o].uc_backlog
                                                              : mc_backlog_i[o];
    assign contention_hit[o] = dequeue_i[o].contended;
    assign backlog_hit[o] = !dequeue_i[o].last && backlog;

    always_comb begin
      departure_d[o] = '0;
      if (departing[o]) begin
        departure_d[o].valid     = 1'b1;
        departure_d[o].mark      = class_marked[o] && (contention_hit[o] || backlog_hit[o]);
        departure_d[o].cell_type = dequeue_i[o].cell_type;
        departure_d[o].cls       = dequeue_i[o].cls;
        if (dequeue_i[o].cell_type == CELL_UNICAST) begin
          departure_d[o].subport = dequeue_i[o].subport;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departure_q <= '0;
    end else if (departure_load) begin
      departure_q <= departure_d;
    end
  end

  // Header and CRC
  // The CRC starts at CRC8_EGRESS_INIT, which a clear mark bit steps to CRC8_INIT, so an
  // unmarked header keeps the CRC of the 32-bit header.
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_header
    logic [7:0] header_crc;
    cell_type_e header_type;

    assign header_type = departure_q[o].valid ? departure_q[o].cell_type
                                              : cell_type_e'(drained_i[o]);

    assign header_d[o].mark      = departure_q[o].mark;
    assign header_d[o].cell_type = header_type;
    assign header_d[o].update    = credit_update_i[o];
    assign header_d[o].cls       = departure_q[o].cls;
    assign header_d[o].subport   = departure_q[o].subport;
    assign header_d[o].crc       = header_crc;

    rdg_crc #(
        .DATA_WIDTH(CoveredWidth),
        .CRC_WIDTH (8),
        .POLY      (CRC8_POLY),
        .INIT      (CRC8_EGRESS_INIT)
    ) u_crc (
        .data_i({
          departure_q[o].mark,
          header_type,
          credit_update_i[o],
          departure_q[o].cls,
          departure_q[o].subport
        }),
        .crc_o(header_crc)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
      valid_q  <= '0;
      marked_q <= '0;
    end else if (header_load) begin
      header_q <= header_d;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        valid_q[o]  <= departure_q[o].valid;
        marked_q[o] <= departure_q[o].valid && departure_q[o].mark;
      end
    end else begin
      header_q <= '0;
      valid_q  <= '0;
      marked_q <= '0;
    end
  end

  assign egress_valid_o = valid_q;
  assign egress_hdr_o   = header_q;
  assign marked_o       = marked_q;

  // Assertions
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_check
    `RDG_ASSERT(a_idle_header_clear, !departure_q[o].valid |-> departure_q[o] == '0, clk_i, rst_ni)
    `RDG_ASSERT(a_marked_is_cell, marked_q[o] |-> valid_q[o] && header_q[o].mark, clk_i, rst_ni)
    `RDG_ASSERT(a_mark_sent_counted, header_q[o].mark |-> marked_q[o], clk_i, rst_ni)

    // Marks by condition
    `RDG_COVER(
        c_mark_contention_only,
        departure_load && departing[o] && class_marked[o] && contention_hit[o] && !backlog_hit[o],
        clk_i, rst_ni)
    `RDG_COVER(
        c_mark_backlog_only,
        departure_load && departing[o] && class_marked[o] && !contention_hit[o] && backlog_hit[o],
        clk_i, rst_ni)
    `RDG_COVER(
        c_mark_both,
        departure_load && departing[o] && class_marked[o] && contention_hit[o] && backlog_hit[o],
        clk_i, rst_ni)
    `RDG_COVER(c_mark_multicast,
               departure_load && departure_d[o].mark && dequeue_i[o].cell_type == CELL_MULTICAST,
               clk_i, rst_ni)
    `RDG_COVER(
        c_mark_masked,
        departure_load && departing[o] && !class_marked[o] && (contention_hit[o] || backlog_hit[o]),
        clk_i, rst_ni)
  end

  `RDG_ASSERT(a_valid_after_phase2, valid_q != '0 |-> $past(header_load), clk_i, rst_ni)
  `RDG_ASSERT(a_header_after_phase2, header_q != '0 |-> $past(header_load), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_outputs_known, {valid_q, marked_q, header_q}, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_update_known, {credit_update_i, drained_i}, header_load, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_dequeue_known, dequeue_i, departure_load, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_mark_inputs_known, {mark_cfg_i, mc_backlog_i}, departure_load, clk_i,
                       rst_ni)
  `RDG_ASSERT_INIT(a_header_covers_crc, CoveredWidth == 25)
  `RDG_ASSERT_INIT(a_update_before_egress, PH_CREDIT_UPDATE + 1 == PH_EGRESS)

endmodule
