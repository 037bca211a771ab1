// Unicast address manager of the four crosspoints of one queue bank
//
// Each crosspoint hands out locations of its unicast range [M_i, XP_DEPTH), first from a
// fresh pointer and then from a free list threaded through the bank's link memory. The
// bank prefetches the link of the free head every slot, so a pop at phase 7 needs no
// memory read. Departures push at phase 7 after that phase's allocations, and the area
// counters see them only from the next slot on. A reinit empties the crosspoint's pool, and
// so does a change of the row's multicast area, which moves the fresh pointer to the new
// area. The mode and the area sizes come from the bank's registered copies of the
// configuration. At a sharing crosspoint an area is full at the domain's allocation instead
// of the area size.

`include "rdg_assert.svh"

module rdg_ucam
  import rdg_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       alloc_i,
    input  port_mode_e                                                 subport_mode_i,
    input  logic       [ BANK_ROWS-1:0][     COUNT_W-1:0]              mc_area_i,
    input  logic       [ BANK_ROWS-1:0][     COUNT_W-1:0]              unicast_size_i,
    input  logic       [ BANK_ROWS-1:0][     COUNT_W-1:0]              area_size_i,
    input  logic                                                       share_i,
    input  logic       [ BANK_ROWS-1:0][NUM_SUBPORTS-1:0][ALLOC_W-1:0] allocation_i,
    input  logic       [ BANK_ROWS-1:0]                                fence_i,
    input  logic       [ BANK_ROWS-1:0]                                reinit_i,
    input  logic       [ BANK_ROWS-1:0]                                area_move_i,
    output logic       [ BANK_ROWS-1:0][     COUNT_W+1:0]              occupancy_o,
    output logic       [ BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_count_o,
    output logic       [ BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_next_o,
    input  logic       [ BANK_ROWS-1:0]                                request_i,
    input  logic       [ BANK_ROWS-1:0][   SUBPORT_W-1:0]              request_subport_i,
    output logic       [ BANK_ROWS-1:0]                                grant_o,
    output logic       [ BANK_ROWS-1:0][      ADDR_W-1:0]              grant_addr_o,
    output logic       [ BANK_ROWS-1:0]                                violation_o,
    output logic       [ BANK_ROWS-1:0][      AREA_W-1:0]              violation_area_o,
    output logic       [ BANK_ROWS-1:0]                                fence_drop_o,
    output logic       [ BANK_ROWS-1:0]                                prefetch_o,
    output logic       [ BANK_ROWS-1:0][      ADDR_W-1:0]              free_head_o,
    input  logic       [ BANK_ROWS-1:0][      ADDR_W-1:0]              free_next_i,
    input  logic                                                       release_i,
    input  logic       [BANK_ROW_W-1:0]                                release_row_i,
    input  logic       [ SUBPORT_W-1:0]                                release_subport_i,
    input  logic       [    ADDR_W-1:0]                                release_addr_i,
    output logic                                                       link_write_o,
    output logic       [BANK_ROW_W-1:0]                                link_write_row_o,
    output logic       [    ADDR_W-1:0]                                link_write_addr_o,
    output logic       [    ADDR_W-1:0]                                link_write_data_o
);

  logic [BANK_ROWS-1:0][ADDR_W-1:0] free_head_q, free_head_d;
  logic [BANK_ROWS-1:0][ADDR_W-1:0] free_tail_q, free_tail_d;
  logic [BANK_ROWS-1:0][COUNT_W-1:0] free_count_q, free_count_d;
  logic [BANK_ROWS-1:0][COUNT_W-1:0] fresh_used_q, fresh_used_d;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] occupancy_q, occupancy_d;

  logic [BANK_ROWS-1:0][SUBPORT_W-1:0] area;
  logic [BANK_ROWS-1:0] area_full;
  logic [BANK_ROWS-1:0] fresh_left;
  logic [BANK_ROWS-1:0] pop;
  logic [BANK_ROWS-1:0] push;
  logic [BANK_ROWS-1:0] push_to_empty;
  logic [BANK_ROWS-1:0] push_links;
  logic [SUBPORT_W-1:0] release_area;

  localparam int unsigned FullWidth = (COUNT_W > ALLOC_W) ? COUNT_W : ALLOC_W;

  // Allocation
  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_alloc
    assign area[row] = (subport_mode_i == MODE_SUBPORT) ? request_subport_i[row] : '0;
    assign area_full[row] = share_i
        ? FullWidth'(occupancy_q[row][area[row]]) >= FullWidth'(allocation_i[row][area[row]])
        : occupancy_q[row][area[row]] >= area_size_i[row];
    assign fresh_left[row] = fresh_used_q[row] < unicast_size_i[row];

    assign grant_o[row] = alloc_i && request_i[row] && !fence_i[row] && !area_full[row];
    assign violation_o[row] = alloc_i && request_i[row] && !fence_i[row] && area_full[row];
    assign violation_area_o[row] = AREA_W'(area[row]);
    assign fence_drop_o[row] = alloc_i && request_i[row] && fence_i[row];
    assign grant_addr_o[row] = fresh_left[row]
                             ? ADDR_W'(mc_area_i[row] + fresh_used_q[row])
                             : free_head_q[row];
    assign pop[row] = grant_o[row] && !fresh_left[row];

    // The bank reads the free head's link whenever a pop would need it
    assign prefetch_o[row] = (free_count_q[row] >= COUNT_W'(2)) && !fence_i[row];
    assign free_head_o[row] = free_head_q[row];

    assign push[row] = release_i && (release_row_i == BANK_ROW_W'(row));
    assign push_to_empty[row] = push[row] && (free_count_q[row] - COUNT_W'(pop[row]) == '0);

    // The link write does not wait for the pop of the same clock, which keeps the
    // arrival out of the memory's write control. When the only free location is
    // popped, it writes the link of a location just allocated, which nothing reads
    // before the next enqueue behind that cell rewrites it.
    assign push_links[row] = push[row] && (free_count_q[row] != '0);
  end

  assign release_area = (subport_mode_i == MODE_SUBPORT) ? release_subport_i : '0;

  // Push after the pops of the same clock
  always_comb begin
    free_head_d  = free_head_q;
    free_tail_d  = free_tail_q;
    free_count_d = free_count_q;
    fresh_used_d = fresh_used_q;
    occupancy_d  = occupancy_q;

    for (int row = 0; row < BANK_ROWS; row++) begin
      if (pop[row]) begin
        free_head_d[row] = free_next_i[row];
      end
      if (grant_o[row] && fresh_left[row]) begin
        fresh_used_d[row] = fresh_used_q[row] + COUNT_W'(1);
      end
      if (push_to_empty[row]) begin
        free_head_d[row] = release_addr_i;
      end
      if (push[row]) begin
        free_tail_d[row] = release_addr_i;
      end
      free_count_d[row] = free_count_q[row] - COUNT_W'(pop[row]) + COUNT_W'(push[row]);

      if (grant_o[row]) begin
        occupancy_d[row][area[row]] = occupancy_d[row][area[row]] + COUNT_W'(1);
      end
      if (push[row]) begin
        occupancy_d[row][release_area] = occupancy_d[row][release_area] - COUNT_W'(1);
      end

      // A new multicast area moves the fresh pointer to it. The row holds no unicast cell
      // then (its input is disabled, or a resize drained it and reinitializes it at phase 7).
      if (area_move_i[row]) begin
        free_count_d[row] = '0;
        fresh_used_d[row] = '0;
      end

      // Reinit: empty free list, fresh pointer back at the multicast area
      if (reinit_i[row]) begin
        free_count_d[row] = '0;
        fresh_used_d[row] = '0;
        occupancy_d[row]  = '0;
      end
    end
  end

  assign area_count_o = occupancy_q;
  assign area_next_o  = occupancy_d;

  // Cells of every area
  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      occupancy_o[row] = '0;
      for (int index = 0; index < NUM_SUBPORTS; index++) begin
        occupancy_o[row] = occupancy_o[row] + (COUNT_W + 2)'(occupancy_q[row][index]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= '0;
      fresh_used_q <= '0;
      occupancy_q  <= '0;
    end else begin
      free_head_q  <= free_head_d;
      free_tail_q  <= free_tail_d;
      free_count_q <= free_count_d;
      fresh_used_q <= fresh_used_d;
      occupancy_q  <= occupancy_d;
    end
  end

  // Push link write, at phase 7 with the push
  always_comb begin
    link_write_o = 1'b0;
    link_write_row_o = release_row_i;
    link_write_addr_o = free_tail_q[release_row_i];
    link_write_data_o = release_addr_i;
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (push_links[row]) begin
        link_write_o = 1'b1;
      end
    end
  end

  // Invariants
  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_check
    `RDG_ASSERT(a_pop_has_free, pop[row] |-> free_count_q[row] != '0, clk_i, rst_ni)
    `RDG_ASSERT(a_push_has_cell, push[row] |-> occupancy_q[row][release_area] != '0, clk_i, rst_ni)
    `RDG_ASSERT(a_pool_bound,
                free_count_q[row] <= fresh_used_q[row] && fresh_used_q[row] <= COUNT_W'(XP_DEPTH),
                clk_i, rst_ni)
    `RDG_ASSERT(a_free_head_not_released,
                push[row] && free_count_q[row] != '0 |-> release_addr_i != free_tail_q[row], clk_i,
                rst_ni)
    `RDG_COVER(c_pop_and_push, pop[row] && push[row], clk_i, rst_ni)
    `RDG_COVER(c_violation, violation_o[row], clk_i, rst_ni)
  end

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_move_check
    `RDG_ASSERT(a_area_moves_alone, area_move_i[row] |-> !grant_o[row] && !push[row], clk_i, rst_ni)
  end

  `RDG_ASSERT(a_release_row_known, release_i |-> !$isunknown({release_row_i, release_addr_i}),
              clk_i, rst_ni)

endmodule
