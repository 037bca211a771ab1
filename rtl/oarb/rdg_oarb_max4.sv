// Four-way maximum node of the crosspoint tree

`include "rdg_assert.svh"

module rdg_oarb_max4
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
(
    input  wrr_node_t [TREE_RADIX-1:0] child_i,
    output wrr_node_t                  node_o
);

  localparam int unsigned DiffWidth = KEY_W + 1;

  logic [TREE_RADIX-1:0][TREE_RADIX-1:0] beats;
  logic [TREE_RADIX-1:0] wins;

  // Pairwise compares, the lower child winning a tie
  always_comb begin
    logic [DiffWidth-1:0] difference;
    beats = '1;
    for (int unsigned a = 0; a < TREE_RADIX; a++) begin
      for (int unsigned b = a + 1; b < TREE_RADIX; b++) begin
        difference = {child_i[a].key[KEY_W-1], child_i[a].key} -
            {child_i[b].key[KEY_W-1], child_i[b].key};
        beats[a][b] = child_i[a].valid & (~child_i[b].valid | ~difference[DiffWidth-1]);
        beats[b][a] = child_i[b].valid & (~child_i[a].valid | difference[DiffWidth-1]);
      end
    end
    for (int unsigned a = 0; a < TREE_RADIX; a++) begin
      wins[a] = &beats[a];
    end
  end

  // Winner, its flags and weight sum
  always_comb begin
    node_o = '0;
    node_o.valid = |wins;
    for (int unsigned a = 0; a < TREE_RADIX; a++) begin
      node_o.key = node_o.key | (wins[a] ? child_i[a].key : '0);
      node_o.row = node_o.row | (wins[a] ? child_i[a].row : '0);
      node_o.flags = node_o.flags | (wins[a] ? child_i[a].flags : '0);
      node_o.weight_sum = node_o.weight_sum + child_i[a].weight_sum;
    end
  end

  `RDG_ASSERT_INIT(a_radix_four, TREE_RADIX == 4)

endmodule
