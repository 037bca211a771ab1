// Fan-out bits of one input row
//
// Each multicast address of the row keeps one bit per output. The arrival that takes the
// address sets the bits of its fan-out at the end of phase 7, and each departing copy
// clears its own bit at the end of phase 5 of its slot. We look for the lowest address
// that is not live in phases 5 and 6, first in each group of 16 addresses and then across
// the groups, so the allocation in phase 7 only has to decode a registered index.
// Addresses at or above the area are never taken and so never live, and the pool is empty
// when the lowest free one is not below the area. A reinit clears the bits of its outputs
// in every address, through the same clear inputs at phase 3. We count the live addresses,
// so that the addresses a reinit emptied are the drop of that count across its clock, and
// per output we count the set bits, which is the row's multicast backlog of that output.

`include "rdg_assert.svh"

module rdg_mcam_row
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    group_scan_i,
    input  logic                                    scan_i,
    input  logic [    COUNT_W-1:0]                  mc_area_i,
    input  logic                                    arrival_i,
    input  logic [NUM_OUTPUTS-1:0]                  arrival_fanout_i,
    input  logic [NUM_OUTPUTS-1:0]                  clear_i,
    input  logic [NUM_OUTPUTS-1:0][MC_AREA_MAX-1:0] clear_addr_i,
    input  logic                                    reinit_i,
    output logic [ MC_COUNT_W-1:0]                  live_count_o,
    output logic                                    free_valid_o,
    output logic [  MC_ADDR_W-1:0]                  free_addr_o,
    output logic [MC_AREA_MAX-1:0]                  live_o,
    output logic [MC_AREA_MAX-1:0][NUM_OUTPUTS-1:0] fanout_o,
    output logic [NUM_OUTPUTS-1:0][ MC_COUNT_W-1:0] copy_count_o
);

  logic [MC_AREA_MAX-1:0][      NUM_OUTPUTS-1:0] fanout_q;
  logic [MC_AREA_MAX-1:0][      NUM_OUTPUTS-1:0] fanout_d;
  logic [MC_AREA_MAX-1:0][      NUM_OUTPUTS-1:0] set;
  logic [MC_AREA_MAX-1:0][      NUM_OUTPUTS-1:0] clear;
  logic [MC_AREA_MAX-1:0]                        live;
  logic [MC_AREA_MAX-1:0]                        free;
  logic                                          take;
  logic [MC_AREA_MAX-1:0]                        take_select;
  logic [FREE_GROUPS-1:0]                        group_found;
  logic [FREE_GROUPS-1:0][FREE_GROUP_ADDR_W-1:0] group_addr;
  logic [FREE_GROUPS-1:0]                        group_found_q;
  logic [FREE_GROUPS-1:0][FREE_GROUP_ADDR_W-1:0] group_addr_q;
  logic                                          found;
  logic [  MC_ADDR_W-1:0]                        found_addr;
  logic                                          free_valid_q;
  logic [  MC_ADDR_W-1:0]                        free_addr_q;

  // Set and clear
  // An arrival whose fan-out is fenced away sets no bit, so the set path need not wait for
  // the OR of the fan-out.
  assign take = arrival_i && free_valid_q;

  always_comb begin
    for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
      take_select[addr] = take && free_addr_q == MC_ADDR_W'(addr);
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        set[addr][o]   = take_select[addr] && arrival_fanout_i[o];
        clear[addr][o] = clear_i[o] && clear_addr_i[o][addr];
      end
    end
  end

  assign fanout_d = (fanout_q & ~clear) | set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fanout_q <= '0;
    end else begin
      fanout_q <= fanout_d;
    end
  end

  // Set bits per output
  // An allocation only takes an address with no bit set, and a departure only clears a bit
  // that is set (a_alloc_not_live, a_clear_only_set_bits), so each moves a count by one
  // without reading the bits. A reinit clears the whole column at phase 3.
  logic [NUM_OUTPUTS-1:0][MC_COUNT_W-1:0] copy_count_q;
  logic [NUM_OUTPUTS-1:0][MC_COUNT_W-1:0] copy_count_d;
  logic [NUM_OUTPUTS-1:0]                 copy_up;
  logic [NUM_OUTPUTS-1:0]                 copy_down;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      copy_up[o] = take && arrival_fanout_i[o] && 32'(free_addr_q) < MC_AREA_MAX;
      copy_down[o] = clear_i[o] && !reinit_i;
      copy_count_d[o] = copy_count_q[o];
      if (clear_i[o] && reinit_i) begin
        copy_count_d[o] = MC_COUNT_W'(copy_up[o]);
      end else if (copy_up[o] && !copy_down[o]) begin
        copy_count_d[o] = copy_count_q[o] + 1'b1;
      end else if (copy_down[o] && !copy_up[o]) begin
        copy_count_d[o] = copy_count_q[o] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_count_q <= '0;
    end else begin
      copy_count_q <= copy_count_d;
    end
  end

  assign copy_count_o = copy_count_q;

  // Free addresses
  always_comb begin
    for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
      live[addr] = |fanout_q[addr];
    end
  end

  assign free = ~live;

  rdg_popcount #(
      .N(MC_AREA_MAX)
  ) u_live_count (
      .in_i   (live),
      .count_o(live_count_o)
  );

  // Lowest free address of each group, registered in phase 5
  // The group search needs only the index, so its one-hot output stays open.
  // verilator lint_off PINCONNECTEMPTY
  for (genvar group = 0; group < FREE_GROUPS; group++) begin : g_group
    rdg_find_first #(
        .N(FREE_GROUP_W)
    ) u_first_free (
        .in_i    (free[group*FREE_GROUP_W+:FREE_GROUP_W]),
        .valid_o (group_found[group]),
        .onehot_o(),
        .index_o (group_addr[group])
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_found_q <= '0;
      group_addr_q  <= '0;
    end else if (group_scan_i) begin
      group_found_q <= group_found;
      group_addr_q  <= group_addr;
    end
  end

  // Lowest group with a free address, registered in phase 6
  if (FREE_GROUPS > 1) begin : g_groups
    logic [FREE_GROUPS-1:0] found_onehot;
    logic [FREE_GROUP_SEL_W-1:0] found_group;
    logic [FREE_GROUP_ADDR_W-1:0] found_offset;

    rdg_find_first #(
        .N(FREE_GROUPS)
    ) u_first_group (
        .in_i    (group_found_q),
        .valid_o (found),
        .onehot_o(found_onehot),
        .index_o (found_group)
    );

    always_comb begin
      found_offset = '0;
      for (int unsigned group = 0; group < FREE_GROUPS; group++) begin
        found_offset = found_offset | (found_onehot[group] ? group_addr_q[group] : '0);
      end
    end

    assign found_addr = {found_group, found_offset};
  end else begin : g_one_group
    assign found = group_found_q[0];
    assign found_addr = MC_ADDR_W'(group_addr_q[0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_addr_q  <= '0;
    end else if (scan_i) begin
      free_valid_q <= found && COUNT_W'(found_addr) < mc_area_i;
      free_addr_q  <= found_addr;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_addr_o = free_addr_q;
  assign live_o = live;
  assign fanout_o = fanout_q;

  // Assertions
  // A reinit's clears (reinit_i) name every address of the row, set or not
  `RDG_ASSERT(a_clear_only_set_bits, !reinit_i |-> (clear & ~fanout_q) == '0, clk_i, rst_ni)
  `RDG_ASSERT(a_reinit_alone, reinit_i |-> set == '0, clk_i, rst_ni)
  `RDG_ASSERT(a_alloc_not_live, take && arrival_fanout_i != '0 |-> !live[free_addr_q], clk_i,
              rst_ni)
  `RDG_ASSERT(a_alloc_in_area,
              take && arrival_fanout_i != '0 |-> COUNT_W'(free_addr_q) < mc_area_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_fanout_known, fanout_q, clk_i, rst_ni)

  // Counts against the bits, in builds small enough to take the popcounts every clock
`ifndef SYNTHESIS
  if (NUM_INPUTS * NUM_OUTPUTS * MC_AREA_MAX <= COUNT_CHECK_BITS) begin : g_count_check
    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
      logic [MC_COUNT_W-1:0] bits_set;

      always_comb begin
        bits_set = '0;
        for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
          bits_set = bits_set + MC_COUNT_W'(fanout_q[addr][o]);
        end
      end

      `RDG_ASSERT(a_count_bits, copy_count_q[o] == bits_set, clk_i, rst_ni)
    end
  end
`endif

endmodule
