// Multicast address manager
//
// Row i owns the addresses [0, M_i) of each of its crosspoints, and a multicast cell takes
// the same address in every crosspoint of its fan-out. We keep one bit per row, address
// and output in flops. In phase 7 each row's arrival takes the lowest free address found
// in phases 5 and 6. The slot's departures are known from the decisions at phase 4 and
// the heads that the queue banks gave for the picked classes, so their releases go on the
// exchange lanes in the same phase (rdg_mcam_last), and their bits clear at the end of
// phase 5. A reinit of crosspoint (i, o) at phase 7 refuses that phase's copy to it, as a
// fence does, and clears bit o of every address of row i at the end of phase 3 of the next
// slot. Addresses that a reinit empties, and those that the departures empty without a
// release in phase 4, are counted per row and sent later on free lanes and on the row's
// free immediate bit, and records_pending_o tells the drain sequencer which rows still
// have some to send. Each row also counts its set bits per output, and the decided row's
// count is compared with the output's multicast backlog threshold for the congestion mark.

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
    input  pick_t      [NUM_OUTPUTS-1:0]                 pick_i,
    input  mc_head_t   [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] mc_head_i,
    input  decision_t  [NUM_OUTPUTS-1:0]                 decision_i,
    input  dequeue_t   [NUM_OUTPUTS-1:0]                 dequeue_i,
    input  logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_i,
    input  occ_query_t                                   occ_query_i,
    input  logic       [ NUM_INPUTS-1:0]                 immediate_i,
    input  mark_cfg_t  [NUM_OUTPUTS-1:0]                 mark_cfg_i,
    output mc_alloc_t  [ NUM_INPUTS-1:0]                 mc_alloc_o,
    output violation_t [ NUM_INPUTS-1:0]                 violation_o,
    output logic       [ NUM_INPUTS-1:0]                 fence_release_o,
    output logic       [ NUM_INPUTS-1:0]                 reinit_release_o,
    output logic       [ NUM_INPUTS-1:0]                 records_pending_o,
    output logic       [ NUM_INPUTS-1:0]                 fence_drop_o,
    output mc_record_t [NUM_OUTPUTS-1:0]                 mc_release_o,
    output logic       [    COUNT_W-1:0]                 mc_occupancy_o,
    output logic       [NUM_OUTPUTS-1:0]                 mc_backlog_o
);

  logic arrival_phase;

  assign arrival_phase = aligned_i && phase_i[PH_ARRIVAL];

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

  // Events of the arrivals, in the clock after phase 7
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

  // Departures of the slot and their releases
  mc_departure_t [NUM_OUTPUTS-1:0]                  departure_q;
  logic          [NUM_OUTPUTS-1:0]                  released_q;
  logic                                             departure_clear;
  logic          [NUM_OUTPUTS-1:0]                  last_release;
  logic          [NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0] clear_row;
  logic          [NUM_OUTPUTS-1:0][MC_AREA_MAX-1:0] clear_addr;
  logic                                             lookup_valid;
  logic          [    INPUT_W-1:0]                  lookup_row;
  logic          [ NUM_INPUTS-1:0][MC_AREA_MAX-1:0][NUM_OUTPUTS-1:0] fanout;

  rdg_mcam_last u_last (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .aligned_i     (aligned_i),
      .head_i        (mc_head_i),
      .fanout_i      (fanout),
      .decision_i    (decision_i),
      .lookup_valid_i(lookup_valid),
      .lookup_row_i  (lookup_row),
      .release_o     (last_release),
      .departure_o   (departure_q),
      .clear_o       (departure_clear),
      .released_o    (released_q)
  );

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

  // The clears of the slot's departures in the clock after phase 4, and at phase 3 those of
  // the reinits,
  // which clear every address of their rows
  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        clear_row[o][row] = (departure_q[o].valid && departure_q[o].row == INPUT_W'(row))
                         || (phase_i[PH_REINIT] && reinit_q[o][row]);
      end
      for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
        clear_addr[o][addr] = departure_q[o].addr == MC_ADDR_W'(addr) || phase_i[PH_REINIT];
      end
    end
  end

  // Rows
  logic [NUM_INPUTS-1:0][MC_AREA_MAX-1:0]                  live;
  logic [NUM_INPUTS-1:0][ MC_COUNT_W-1:0]                  live_count;
  logic [NUM_INPUTS-1:0][ MC_COUNT_W-1:0]                  live_count_q;
  logic [NUM_INPUTS-1:0][ MC_COUNT_W-1:0]                  released;
  logic                                                    reinit_done_q;

  logic [NUM_INPUTS-1:0][NUM_OUTPUTS-1:0][MC_COUNT_W-1:0] copy_count;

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
        .fanout_o        (fanout[row]),
        .copy_count_o    (copy_count[row])
    );
  end

  // Addresses emptied by the reinit clears, found in the clock after them, and those that
  // the departures emptied with no release at phase 4, found after their clears. Nothing
  // else changes a bit across those edges, so the drop of a row's live count is what they
  // emptied. The departures' count goes in at phase 7 to keep the popcount and the
  // subtraction of the records apart.
  logic [NUM_INPUTS-1:0][MC_COUNT_W-1:0] departure_count_q;
  logic [NUM_INPUTS-1:0][MC_COUNT_W-1:0] emptied_q;
  logic [NUM_INPUTS-1:0][MC_COUNT_W-1:0] sent_early;
  logic                                  emptied_valid_q;
  logic                                  clear_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q      <= '0;
      reinit_done_q     <= 1'b0;
      departure_count_q <= '0;
      clear_done_q      <= 1'b0;
      emptied_q         <= '0;
      emptied_valid_q   <= 1'b0;
    end else begin
      reinit_done_q   <= phase_i[PH_REINIT];
      clear_done_q    <= departure_clear;
      emptied_valid_q <= clear_done_q;
      if (phase_i[PH_REINIT]) begin
        live_count_q <= live_count;
      end
      if (departure_clear) begin
        departure_count_q <= live_count;
      end
      if (clear_done_q) begin
        for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
          emptied_q[row] <= departure_count_q[row] - live_count[row];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      sent_early[row] = '0;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        if (released_q[o] && departure_q[o].row == INPUT_W'(row)) begin
          sent_early[row] = sent_early[row] + 1'b1;
        end
      end
    end
  end

  for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_released
    always_comb begin
      released[row] = '0;
      if (reinit_done_q) begin
        released[row] = live_count_q[row] - live_count[row];
      end else if (emptied_valid_q) begin
        released[row] = emptied_q[row] - sent_early[row];
      end
    end
    `RDG_ASSERT(a_reinit_only_clears, reinit_done_q |-> live_count[row] <= live_count_q[row], clk_i,
                rst_ni)
    `RDG_ASSERT(a_departures_only_clear,
                clear_done_q |-> live_count[row] <= departure_count_q[row], clk_i, rst_ni)
    `RDG_ASSERT(a_early_within_emptied, emptied_valid_q |-> sent_early[row] <= emptied_q[row],
                clk_i, rst_ni)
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

  // A lane whose output is picked for multicast may carry that departure's release
  logic [NUM_OUTPUTS-1:0] lane_busy_q;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_lane
    assign lane_busy[o] = pick_i[o].valid && pick_i[o].cell_type == CELL_MULTICAST;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_busy_q <= '0;
    end else if (phase_i[1]) begin
      lane_busy_q <= lane_busy;
    end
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

  // Rows with reinit or deferred records still to send, from the reinit's phase 7 on. The
  // drain sequencer reads them at phase 7. The popcount of the reinit's clears would make
  // this an output path from the fan-out bits, so during phase 4 every row shows pending
  // instead.
  logic [NUM_INPUTS-1:0] reinit_row;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      reinit_row[row] = 1'b0;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        reinit_row[row] = reinit_row[row] | reinit_q[o][row];
      end
      records_pending_o[row] = reinit_row[row] || reinit_done_q || pending[row] != '0
                            || (emptied_valid_q && emptied_q[row] != sent_early[row]);
    end
  end

  // Lanes during phase 4
  // The row is taken early, so the exchange encoder can code it ahead of the valid bit.
  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      mc_release_o[o].valid = last_release[o]
                           || (phase_i[PH_RELEASE] && reinit_record[o].valid);
      mc_release_o[o].row = lane_busy_q[o] ? decision_i[o].row : reinit_record[o].row;
    end
  end

  // Occupancy lookup
  rdg_mcam_occupancy u_occupancy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase_i[2:0]),
      .aligned_i   (aligned_i),
      .query_i     (occ_query_i),
      .live_count_i(live_count),
      .pending_i   (pending),
      .sent_valid_i(sent_valid),
      .sent_row_i  (sent_row),
      .sent_count_i(sent_count),
      .lookup_valid_o(lookup_valid),
      .lookup_row_o(lookup_row),
      .occupancy_o (mc_occupancy_o)
  );

  // Multicast backlog of the decided rows
  // The registered departure selects its row's count at phase 5, while the count still holds
  // the departing copy, because the bits and counts clear at the end of that phase.
  localparam int unsigned BacklogW = (MC_COUNT_W > MARK_THRESHOLD_W) ? MC_COUNT_W
                                                                     : MARK_THRESHOLD_W;

  logic [NUM_OUTPUTS-1:0]                 backlog_valid_q;
  logic [NUM_OUTPUTS-1:0][MC_COUNT_W-1:0] backlog_count_q;
  logic [NUM_OUTPUTS-1:0]                 backlog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_valid_q <= '0;
      backlog_count_q <= '0;
      backlog_q       <= '0;
    end else begin
      if (phase_i[PH_BACKLOG_SELECT]) begin
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          backlog_valid_q[o] <= departure_q[o].valid;
          backlog_count_q[o] <= copy_count[departure_q[o].row][o];
        end
      end

      // Valid during phase 7 only
      backlog_q <= '0;
      if (phase_i[PH_BACKLOG_COMPARE]) begin
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          backlog_q[o] <= backlog_valid_q[o] && mark_cfg_i[o].mc_backlog != '0
                       && BacklogW'(backlog_count_q[o]) >= BacklogW'(mark_cfg_i[o].mc_backlog);
        end
      end
    end
  end

  assign mc_backlog_o = backlog_q;

  // Assertions
`ifndef SYNTHESIS
  // A release at phase 4 names an address that its slot's clears empty, and the head that
  // the departure took is the address that the queue bank dequeues.
  mc_departure_t [NUM_OUTPUTS-1:0] departed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departed_q <= '0;
    end else if (departure_clear) begin
      departed_q <= departure_q;
    end
  end

  // Flush discards among the departures, for the cover of their clears
  logic [NUM_OUTPUTS-1:0] discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else if (phase_i[PH_RELEASE]) begin
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        discard_q[o] <= decision_i[o].discard;
      end
    end
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_check
    `RDG_COVER(c_mark_mc_backlog, mc_backlog_o[o], clk_i, rst_ni)
    `RDG_COVER(c_mark_count_cleared_by_flush,
               departure_q[o].valid && discard_q[o] && copy_count[departure_q[o].row][o] != '0,
               clk_i, rst_ni)
    `RDG_ASSERT(a_release_emptied,
                clear_done_q && released_q[o] |-> !live[departure_q[o].row][departure_q[o].addr],
                clk_i, rst_ni)
    `RDG_ASSERT(a_release_on_departure, mc_release_o[o].valid && lane_busy_q[o] |-> last_release[o],
                clk_i, rst_ni)
    `RDG_ASSERT(a_head_dequeued,
                aligned_i && phase_i[PH_DEQUEUE] && dequeue_i[o].valid
                && dequeue_i[o].cell_type == CELL_MULTICAST && departed_q[o].valid
                |-> dequeue_i[o].row == departed_q[o].row
                && dequeue_i[o].addr == ADDR_W'(departed_q[o].addr),
                clk_i, rst_ni)
  end
`endif

  `RDG_ASSERT_KNOWN(a_alloc_known, mc_alloc_o, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_release_known, fence_release_o, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_backlog_known, mc_backlog_o, clk_i, rst_ni)

endmodule
