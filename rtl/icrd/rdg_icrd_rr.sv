// Two-level round-robin arbiter over a wide request vector
//
// The requests are cut into groups of GROUP_SIZE. The pointer is kept as registered masks
// (its group one-hot, the groups above it, and the offsets at or above it in its group), so
// the search starts from flops and not from a decoder of the pointer. The pointer's own group
// is searched from its offset up, then the groups above it, then all groups from the bottom.
// The result is that of a flat round robin. After a grant the caller moves the pointer to
// one past the winner.

`include "rdg_assert.svh"

module rdg_icrd_rr #(
  parameter int unsigned N = 260,
  parameter int unsigned GROUP_SIZE = 16,
  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [         N-1:0] req_i,
  input  logic                  update_i,
  input  logic [IndexWidth-1:0] grant_i,
  output logic                  valid_o,
  output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Groups = (N + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned OffsetWidth = $clog2(GROUP_SIZE);
  localparam int unsigned PadWidth = Groups * GROUP_SIZE;

  // Outputs of the common search blocks that we do not need stay open.
  // verilator lint_off PINCONNECTEMPTY

  // Pointer masks
  logic [    Groups-1:0] at_q;
  logic [    Groups-1:0] above_q;
  logic [GROUP_SIZE-1:0] offset_mask_q;
  logic [GroupWidth-1:0] pointer_group_q;

  logic [IndexWidth-1:0]  next_pointer;
  logic [GroupWidth-1:0]  next_group;
  logic [OffsetWidth-1:0] next_offset;

  assign next_pointer = (32'(grant_i) == N - 1) ? '0 : grant_i + 1'b1;
  assign next_group = GroupWidth'(next_pointer >> OffsetWidth);
  assign next_offset = next_pointer[OffsetWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_group_q <= '0;
      offset_mask_q   <= '1;
      for (int unsigned g = 0; g < Groups; g++) begin
        at_q[g]    <= g == 0;
        above_q[g] <= g > 0;
      end
    end else if (update_i) begin
      pointer_group_q <= next_group;
      for (int unsigned g = 0; g < Groups; g++) begin
        at_q[g]    <= GroupWidth'(g) == next_group;
        above_q[g] <= GroupWidth'(g) > next_group;
      end
      for (int unsigned i = 0; i < GROUP_SIZE; i++) begin
        offset_mask_q[i] <= OffsetWidth'(i) >= next_offset;
      end
    end
  end

  // Group level
  logic [    Groups-1:0][GROUP_SIZE-1:0] req_group;
  logic [    Groups-1:0]                 group_any;
  logic [    Groups-1:0][OffsetWidth-1:0] first_offset;
  logic [GROUP_SIZE-1:0]                 at_req;

  assign req_group = PadWidth'(req_i);

  always_comb begin
    at_req = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      at_req = at_req | (at_q[g] ? req_group[g] : '0);
    end
    at_req = at_req & offset_mask_q;
  end

  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign group_any[g] = |req_group[g];

    rdg_find_first #(
      .N(GROUP_SIZE)
    ) u_first (
      .in_i    (req_group[g]),
      .valid_o (),
      .onehot_o(),
      .index_o (first_offset[g])
    );
  end

  // Own group from the offset up
  logic                   at_valid;
  logic [OffsetWidth-1:0] at_offset;

  rdg_find_first #(
    .N(GROUP_SIZE)
  ) u_at (
    .in_i    (at_req),
    .valid_o (at_valid),
    .onehot_o(),
    .index_o (at_offset)
  );

  // Groups above, else all groups from the bottom
  logic                  above_valid;
  logic [    Groups-1:0] above_onehot;
  logic [    Groups-1:0] any_onehot;
  logic [    Groups-1:0] pick_onehot;
  logic [GroupWidth-1:0] above_index;
  logic [GroupWidth-1:0] any_index;
  logic [GroupWidth-1:0] pick_group;
  logic [OffsetWidth-1:0] pick_offset;

  rdg_find_first #(
    .N(Groups)
  ) u_above (
    .in_i    (group_any & above_q),
    .valid_o (above_valid),
    .onehot_o(above_onehot),
    .index_o (above_index)
  );

  rdg_find_first #(
    .N(Groups)
  ) u_any (
    .in_i    (group_any),
    .valid_o (valid_o),
    .onehot_o(any_onehot),
    .index_o (any_index)
  );

  assign pick_onehot = above_valid ? above_onehot : any_onehot;
  assign pick_group = above_valid ? above_index : any_index;

  always_comb begin
    pick_offset = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      pick_offset = pick_offset | (pick_onehot[g] ? first_offset[g] : '0);
    end
  end

  assign index_o = at_valid ? IndexWidth'({pointer_group_q, at_offset})
                            : IndexWidth'({pick_group, pick_offset});

  // verilator lint_on PINCONNECTEMPTY

  `RDG_ASSERT(a_pointer_one_hot, $onehot(at_q), clk_i, rst_ni)
  `RDG_ASSERT(a_grant_in_range, update_i |-> 32'(grant_i) < N, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_group_size_power_of_two,
                   GROUP_SIZE >= 2 && (GROUP_SIZE & (GROUP_SIZE - 1)) == 0)
  `RDG_ASSERT_INIT(a_index_fits, GroupWidth + OffsetWidth >= IndexWidth)

endmodule
