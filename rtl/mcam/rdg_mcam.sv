// Multicast address manager
//
// Row i owns the addresses [0, M_i) of each of its crosspoints, and a multicast cell takes
// the same address in every crosspoint of its fan-out. We keep one bit per row, address
// and output in flops. In phase 7 each row's arrival takes the lowest free address found
// in phases 5 and 6. The departures of the slot are registered and clear their bits one
// clock later, at the end of phase 0 of the next slot. An address whose last bit cleared
// is released through the lane of its lowest departing output in phase 4 of that slot, and
// it can be allocated again from that slot on. A reinit of crosspoint (i, o) at phase 7
// refuses that phase's copy to it, as a fence does, and clears bit o of every address of
// row i at the end of phase 3 of the next slot, after the departures' release lookups, so
// an address is released either by a departure or by the reinit, never by both. The
// reinit's records leave on free lanes and on the row's free immediate bit, and
// records_pending_o tells the drain sequencer which rows still have some to send.

`include "rdg_assert.svh"

module rdg_mcam
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic       [SLOT_CYCLES-1:0]                 phase_i,
    input  logic                                         aligned_i,
    input  arrival_t   [ NUM_INPUTS-1:0]                 arrival_i,
    input  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence_i,
    input  logic       [ NUM_INPUTS-1:0][   COUNT_W-1:0] mc_area_i,
    input  dequeue_t   [NUM_OUTPUTS-1:0]                 dequeue_i,
    input  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_i,
    input  occ_query_t                                   occ_query_i,
    input  logic       [ NUM_INPUTS-1:0]                 immediate_i,
    output mc_alloc_t  [ NUM_INPUTS-1:0]                 mc_alloc_o,
    output violation_t [ NUM_INPUTS-1:0]                 violation_o,
    output logic       [ NUM_INPUTS-1:0]                 fence_release_o,
    output logic       [ NUM_INPUTS-1:0]                 reinit_release_o,
    output logic       [ NUM_INPUTS-1:0]                 records_pending_o,
    output logic       [ NUM_INPUTS-1:0]                 fence_drop_o,
    output mc_record_t [NUM_OUTPUTS-1:0]                 mc_release_o,
    output logic       [    COUNT_W-1:0]                 mc_occupancy_o
);

  logic arrival_phase;
  logic departure_phase;

  assign arrival_phase   = aligned_i && phase_i[PH_ARRIVAL];
  assign departure_phase = aligned_i && phase_i[PH_DEQUEUE];

  // Arrivals
  logic [NUM_INPUTS-1:0]                  multicast;
  logic [NUM_INPUTS-1:0][NUM_OUTPUTS-1:0] copies;
  logic [NUM_INPUTS-1:0]                  has_copy;
  logic [NUM_INPUTS-1:0]                  alloc;
  logic [NUM_INPUTS-1:0]                  pool_empty;
  logic [NUM_INPUTS-1:0]                  all_fenced;
  logic [NUM_INPUTS-1:0]                  free_valid;
  logic [NUM_INPUTS-1:0][  MC_ADDR_W-1:0] free_addr;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      multicast[row] = arrival_phase && arrival_i[row].valid
                    && arrival_i[row].cell_type == CELL_MULTICAST;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        copies[row][o] = arrival_i[row].fanout[o] && !fence_i[o][row] && !reinit_i[o][row];
      end
      has_copy[row] = |copies[row];
      alloc[row] = multicast[row] && has_copy[row] && free_valid[row];
      pool_empty[row] = multicast[row] && has_copy[row] && !free_valid[row];
      all_fenced[row] = multicast[row] && !has_copy[row] && arrival_i[row].fanout != '0;

      mc_alloc_o[row].valid = alloc[row];
      mc_alloc_o[row].addr = ADDR_W'(free_addr[row]);
    end
  end

  assign fence_release_o = all_fenced;

  // Events for phase 0
  violation_t [NUM_INPUTS-1:0] violation_d;
  violation_t [NUM_INPUTS-1:0] violation_q;
  logic       [NUM_INPUTS-1:0] fence_drop_q;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      violation_d[row] = '0;
      if (pool_empty[row]) begin
        violation_d[row].valid = 1'b1;
        violation_d[row].row = INPUT_W'(row);
        violation_d[row].output_index = '0;
        violation_d[row].area = AREA_W'(MC_AREA_INDEX);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      violation_q  <= '0;
      fence_drop_q <= '0;
    end else begin
      violation_q  <= violation_d;
      fence_drop_q <= all_fenced;
    end
  end

  assign violation_o  = violation_q;
  assign fence_drop_o = fence_drop_q;

  // Departures
  // We register the departures before they clear their bits, because the decode spreads
  // over every row and address and would otherwise follow the input delay of dequeue_i.
  mc_departure_t [NUM_OUTPUTS-1:0]                  departure;
  mc_departure_t [NUM_OUTPUTS-1:0]                  departure_q;
  logic          [NUM_OUTPUTS-1:0]                  clearing_q;
  logic          [NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0] clear_row;
  logic          [NUM_OUTPUTS-1:0][MC_AREA_MAX-1:0] clear_addr;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      departure[o].valid = departure_phase && dequeue_i[o].valid
                        && dequeue_i[o].cell_type == CELL_MULTICAST;
      departure[o].row = dequeue_i[o].row;
      departure[o].addr = MC_ADDR_W'(dequeue_i[o].addr);
    end
  end

  // A departure is dropped at the end of phase 3, so a slot strobe out of phase that
  // repeats phases 1 to 3 cannot send its release twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departure_q <= '0;
      clearing_q  <= '0;
    end else if (phase_i[PH_DEQUEUE]) begin
      departure_q <= departure;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        clearing_q[o] <= departure[o].valid;
      end
    end else begin
      clearing_q <= '0;
      if (phase_i[PH_RELEASE-1]) begin
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          departure_q[o].valid <= 1'b0;
        end
      end
    end
  end

  // Reinits, held from phase 7 to the end of phase 3 of the next slot
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reinit_q <= '0;
    end else if (phase_i[PH_ARRIVAL]) begin
      reinit_q <= aligned_i ? reinit_i : '0;
    end else if (phase_i[PH_REINIT]) begin
      reinit_q <= '0;
    end
  end

  // The clears of the previous slot's departures at phase 0, and at phase 3 those of the
  // reinits, which clear every address of their rows
  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        clear_row[o][row] = (clearing_q[o] && departure_q[o].row == INPUT_W'(row))
                         || (phase_i[PH_REINIT] && reinit_q[o][row]);
      end
      for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
        clear_addr[o][addr] = departure_q[o].addr == MC_ADDR_W'(addr) || phase_i[PH_REINIT];
      end
    end
  end

  // Rows
  logic [NUM_INPUTS-1:0][MC_AREA_MAX-1:0]                  live;
  logic [NUM_INPUTS-1:0][MC_AREA_MAX-1:0][NUM_OUTPUTS-1:0] fanout;
  logic [NUM_INPUTS-1:0][ MC_COUNT_W-1:0]                  live_count;
  logic [NUM_INPUTS-1:0][ MC_COUNT_W-1:0]                  live_count_q;
  logic [NUM_INPUTS-1:0][ MC_COUNT_W-1:0]                  released;
  logic                                                    reinit_done_q;

  for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_row
    logic [NUM_OUTPUTS-1:0] row_clear;

    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_clear
      assign row_clear[o] = clear_row[o][row];
    end

    rdg_mcam_row u_row (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .group_scan_i    (phase_i[PH_FREE_GROUPS]),
        .scan_i          (phase_i[PH_FREE_SCAN]),
        .mc_area_i       (mc_area_i[row]),
        .arrival_i       (multicast[row]),
        .arrival_fanout_i(copies[row]),
        .clear_i         (row_clear),
        .clear_addr_i    (clear_addr),
        .reinit_i        (phase_i[PH_REINIT]),
        .live_count_o    (live_count[row]),
        .free_valid_o    (free_valid[row]),
        .free_addr_o     (free_addr[row]),
        .live_o          (live[row]),
        .fanout_o        (fanout[row])
    );
  end

  // Addresses emptied by the reinit clears, found in the clock after them. Nothing else
  // changes a bit across that edge, so the drop of a row's live count is its releases.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q  <= '0;
      reinit_done_q <= 1'b0;
    end else begin
      reinit_done_q <= phase_i[PH_REINIT];
      if (phase_i[PH_REINIT]) begin
        live_count_q <= live_count;
      end
    end
  end

  for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_released
    assign released[row] = reinit_done_q ? live_count_q[row] - live_count[row] : '0;
    `RDG_ASSERT(a_reinit_only_clears, reinit_done_q |-> live_count[row] <= live_count_q[row], clk_i,
                rst_ni)
  end

  // Releases of reinits, on the lanes of outputs that did not depart a multicast
  mc_record_t [NUM_OUTPUTS-1:0]              reinit_record;
  logic       [NUM_OUTPUTS-1:0]              lane_busy;
  logic       [ NUM_INPUTS-1:0][COUNT_W-1:0] pending;
  logic                                      sent_valid;
  logic       [    INPUT_W-1:0]              sent_row;
  logic       [     OUTPUT_W:0]              sent_count;

  logic       [ NUM_INPUTS-1:0]              immediate_busy;
  logic       [ NUM_INPUTS-1:0]              reinit_immediate;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_lane
    assign lane_busy[o] = departure_q[o].valid;
  end

  assign immediate_busy = immediate_i | all_fenced | ~{NUM_INPUTS{arrival_phase}};

  rdg_mcam_reinit u_reinit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase_i),
      .released_i  (released),
      .lane_busy_i (lane_busy),
      .immediate_busy_i(immediate_busy),
      .immediate_o (reinit_immediate),
      .record_o    (reinit_record),
      .pending_o   (pending),
      .sent_valid_o(sent_valid),
      .sent_row_o  (sent_row),
      .sent_count_o(sent_count)
  );

  assign reinit_release_o = reinit_immediate;

  // Rows with reinit records still to send, from the reinit's phase 7 on
  logic [NUM_INPUTS-1:0] reinit_row_q;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      reinit_row_q[row] = 1'b0;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        reinit_row_q[row] = reinit_row_q[row] | reinit_q[o][row];
      end
      records_pending_o[row] = reinit_row_q[row] || released[row] != '0 || pending[row] != '0;
    end
  end

  // Releases
  rdg_mcam_release u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase_i),
      .departure_i    (departure_q),
      .live_i         (live),
      .reinit_record_i(reinit_record),
      .release_o      (mc_release_o)
  );

  // Occupancy lookup
  rdg_mcam_occupancy u_occupancy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase_i[3:0]),
      .aligned_i   (aligned_i),
      .query_i     (occ_query_i),
      .live_count_i(live_count),
      .pending_i   (pending),
      .sent_valid_i(sent_valid),
      .sent_row_i  (sent_row),
      .sent_count_i(sent_count),
      .occupancy_o (mc_occupancy_o)
  );

  // Assertions
`ifndef SYNTHESIS
  // A release must name an address whose bits before the slot's clears were exactly the
  // outputs that departed from it, so we keep those bits for the check in phase 4.
  logic [NUM_OUTPUTS-1:0][NUM_OUTPUTS-1:0] bits_before_q;
  logic [NUM_OUTPUTS-1:0][NUM_OUTPUTS-1:0] hits_q;
  logic [NUM_OUTPUTS-1:0]                  departed_q;
  logic [NUM_OUTPUTS-1:0][    INPUT_W-1:0] departed_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_before_q  <= '0;
      hits_q         <= '0;
      departed_q     <= '0;
      departed_row_q <= '0;
    end else if (phase_i[PH_DEQUEUE]) begin
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        bits_before_q[o] <= fanout[departure[o].row][departure[o].addr];
        departed_q[o] <= departure[o].valid;
        departed_row_q[o] <= departure[o].row;
        for (int unsigned other = 0; other < NUM_OUTPUTS; other++) begin
          hits_q[o][other] <= departure[other].valid && departure[other].row == departure[o].row
                           && departure[other].addr == departure[o].addr;
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_check
    logic lowest_departure;
    logic emptied;

    assign lowest_departure = departed_q[o] && (hits_q[o] & ((NUM_OUTPUTS'(1) << o) - 1)) == '0;
    assign emptied = bits_before_q[o] == hits_q[o];

    // A lane whose output departed a multicast carries only that departure's record
    `RDG_ASSERT(a_release_had_exact_bits,
                mc_release_o[o].valid && departed_q[o] |-> lowest_departure && emptied
                && mc_release_o[o].row == departed_row_q[o],
                clk_i, rst_ni)
    // Checked only when phases 7 to 4 ran in order, since a realigned slot may lose records
    `RDG_ASSERT(a_emptied_is_released,
                phase_i[PH_DEQUEUE] ##1 phase_i[0] ##1 phase_i[1] ##1 phase_i[2] ##1 phase_i[3]
                ##1 (phase_i[PH_RELEASE] && lowest_departure && emptied)
                |-> mc_release_o[o].valid,
                clk_i, rst_ni)
    `RDG_ASSERT(a_departure_in_multicast_range,
                departure[o].valid |-> dequeue_i[o].addr < ADDR_W'(MC_AREA_MAX), clk_i, rst_ni)
  end
`endif

  `RDG_ASSERT_KNOWN(a_alloc_known, mc_alloc_o, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_release_known, fence_release_o, clk_i, rst_ni)

endmodule
