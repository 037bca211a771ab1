// Last-copy release of the slot's multicast departures
//
// A multicast release must go on the exchange in the slot of its departure, but the
// pointer memory gives the departing copy's address only at phase 5. So we start from the
// heads of the picked class of every row, which the queue banks hand over at phase 2, and
// work out before the decision which head copy would be the last one. Phase 2 finds, per
// row and address, whether every output holding a copy has it at the head of its picked
// queue, and which pairs of outputs share a head. Phase 3 turns that into one candidate bit
// per output and row. At phase 4 the decided row selects its candidate bit, and the release
// stands when every other output with the same head decided the same row. The lowest of
// those outputs carries the record.
//
// The answer is conservative. A copy whose other copies sit in a crosspoint that was
// reinitialized at the end of the previous slot, or in one whose head is not valid (fenced
// in the clock of the arbiter's sample), is never found here, and neither is a release of
// the row whose occupancy the grant walker looks up in this slot. The multicast address
// manager releases those later by counting the addresses the departures emptied.

`include "rdg_assert.svh"

module rdg_mcam_last
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic          [SLOT_CYCLES-1:0]                           phase_i,
    input  logic                                                      aligned_i,
    input  mc_head_t      [NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0]          head_i,
    input  logic          [ NUM_INPUTS-1:0][MC_AREA_MAX-1:0][NUM_OUTPUTS-1:0] fanout_i,
    input  decision_t     [NUM_OUTPUTS-1:0]                           decision_i,
    input  logic                                                      lookup_valid_i,
    input  logic          [    INPUT_W-1:0]                           lookup_row_i,
    output logic          [NUM_OUTPUTS-1:0]                           release_o,
    output mc_departure_t [NUM_OUTPUTS-1:0]                           departure_o,
    output logic                                                      clear_o,
    output logic          [NUM_OUTPUTS-1:0]                           released_o
);

  // Heads of the picked class; an address outside the multicast range is not a head
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]                 head_valid;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][ MC_ADDR_W-1:0] head_addr;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        head_addr[o][row]  = MC_ADDR_W'(head_i[o][row].addr);
        head_valid[o][row] = head_i[o][row].valid
                          && 32'(head_i[o][row].addr) < MC_AREA_MAX;
      end
    end
  end

  // Phase 2: every copy of an address at a picked head, and equal heads
  logic [NUM_INPUTS-1:0][MC_AREA_MAX-1:0]                  ready_d;
  logic [NUM_INPUTS-1:0][MC_AREA_MAX-1:0]                  ready_q;
  logic [NUM_OUTPUTS-1:0][NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] same_d;
  logic [NUM_OUTPUTS-1:0][NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] same_q;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
        ready_d[row][addr] = 1'b1;
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          if (fanout_i[row][addr][o] &&
              !(head_valid[o][row] && head_addr[o][row] == MC_ADDR_W'(addr))) begin
            ready_d[row][addr] = 1'b0;
          end
        end
      end
    end
  end

  // Only pairs with the lower output first are kept
  always_comb begin
    for (int unsigned low = 0; low < NUM_OUTPUTS; low++) begin
      for (int unsigned high = 0; high < NUM_OUTPUTS; high++) begin
        for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
          same_d[low][high][row] = low < high && head_valid[low][row] && head_valid[high][row]
                                && head_addr[low][row] == head_addr[high][row];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      for (int unsigned low = 0; low < NUM_OUTPUTS; low++) begin
        same_q[low] <= '0;
      end
    end else if (phase_i[2]) begin
      ready_q <= ready_d;
      same_q  <= same_d;
    end
  end

  // Phase 3: candidate of each output and row. An output whose head is shared with a lower
  // output leaves the record to that one.
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] candidate_d;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] candidate_q;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        candidate_d[o][row] = head_valid[o][row] && ready_q[row][head_addr[o][row]];
        for (int unsigned lower = 0; lower < o; lower++) begin
          if (same_q[lower][o][row]) begin
            candidate_d[o][row] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
    end else if (phase_i[3]) begin
      candidate_q <= candidate_d;
    end
  end

  // Phase 4: the decided row
  // This path runs from the arbiter's decision register into the exchange encoder, so it
  // holds only the row selects, the row compares and one reduction.
  logic [NUM_OUTPUTS-1:0] departing;
  logic [NUM_OUTPUTS-1:0] last;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_decided
    assign departing[o] = aligned_i && phase_i[PH_RELEASE] && decision_i[o].valid
                       && decision_i[o].cell_type == CELL_MULTICAST;
  end

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      logic [INPUT_W-1:0]    row;
      logic [NUM_INPUTS-1:0] pair;
      logic                  stays;
      row = decision_i[o].row;
      stays = 1'b0;
      for (int unsigned other = 0; other < NUM_OUTPUTS; other++) begin
        pair = (o < other) ? same_q[o][other] : same_q[other][o];
        if (other != o && pair[row] && !(departing[other] && decision_i[other].row == row)) begin
          stays = 1'b1;
        end
      end
      last[o] = departing[o] && candidate_q[o][row] && !stays
             && !(lookup_valid_i && lookup_row_i == row);
    end
  end

  assign release_o = last;

  // Departures, registered for the clear of their fan-out bits at phase 5 and the count of
  // emptied addresses after it. The valid bits last that one clock, so no bit is cleared
  // twice, and the release bits and rows stay for the count.
  mc_departure_t [NUM_OUTPUTS-1:0] departure_q;
  logic          [NUM_OUTPUTS-1:0] released_q;
  logic                            clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departure_q <= '0;
      released_q  <= '0;
      clear_q     <= 1'b0;
    end else begin
      clear_q <= aligned_i && phase_i[PH_RELEASE];
      if (phase_i[PH_RELEASE]) begin
        released_q <= last;
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          departure_q[o].valid <= departing[o];
          departure_q[o].row   <= decision_i[o].row;
          departure_q[o].addr  <= head_addr[o][decision_i[o].row];
        end
      end else begin
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          departure_q[o].valid <= 1'b0;
        end
      end
    end
  end

  assign clear_o = clear_q;
  assign departure_o = departure_q;
  assign released_o  = released_q;

  // Assertions
  `RDG_ASSERT_KNOWN_IF(a_release_known, last, aligned_i && phase_i[PH_RELEASE], clk_i, rst_ni)

endmodule
