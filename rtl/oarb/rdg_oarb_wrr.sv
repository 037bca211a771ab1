// Crosspoint choice by smooth weighted round robin
//
// We keep a value per destination and row. At each decision every eligible row adds its weight
// to its value, the largest sum wins (the lowest row on a tie), and the winner gives back the sum
// of the eligible weights. A tree of four-way nodes finds the winner and the weight sum, one
// level per clock from phase 1. The values of the served destination are written at the end of
// phase 4, and in the clock after it every eligible value is clamped to the weight sum.

`include "rdg_assert.svh"

module rdg_oarb_wrr
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [SLOT_CYCLES-1:0]               phase_i,
    input  logic [  NUM_DESTS-1:0]               dest_i,
    input  logic [ NUM_INPUTS-1:0]               eligible_i,
    input  logic [ NUM_INPUTS-1:0][WEIGHT_W-1:0] weight_i,
    input  logic                                 update_i,
    output logic                                 winner_valid_o,
    output logic [    INPUT_W-1:0]               winner_row_o
);

  localparam int unsigned WideWidth = VALUE_W + 2;
  localparam logic signed [VALUE_W-1:0] ValueMax = {1'b0, {(VALUE_W - 1) {1'b1}}};
  localparam logic signed [VALUE_W-1:0] ValueMin = {1'b1, {(VALUE_W - 1) {1'b0}}};

  wrr_value_t                  value_q         [NUM_DESTS][NUM_INPUTS];
  wrr_value_t [NUM_INPUTS-1:0] current;
  wrr_value_t [NUM_INPUTS-1:0] next_value;
  wrr_node_t  [NUM_INPUTS-1:0] leaf;
  logic                        root_valid;
  logic       [   INPUT_W-1:0] root_row;
  logic       [     SUM_W-1:0] root_weight_sum;
  logic                        root_valid_q;
  logic       [   INPUT_W-1:0] root_row_q;
  logic       [     SUM_W-1:0] weight_sum_q;
  wrr_value_t [NUM_INPUTS-1:0] clamped_value;
  logic                        clamp_q;
  logic       [NUM_INPUTS-1:0][WideWidth-1:0] raised_q;

  // Values of the chosen destination
  always_comb begin
    current = '0;
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        current[row] = current[row] | (dest_i[dest] ? value_q[dest][row] : '0);
      end
    end
  end

  // Leaves
  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      leaf[row].valid = eligible_i[row];
      leaf[row].key = {current[row][VALUE_W-1], current[row]};
      leaf[row].row = INPUT_W'(row);
      leaf[row].weight_sum = eligible_i[row] ? SUM_W'(weight_i[row]) : '0;
    end
  end

  // Tree
  // Level 1 takes the rows and adds their weights, and each later level takes four nodes of the
  // level before. Every level but the root is registered at the end of the phase of its number.
  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned Nodes = NUM_INPUTS >> (2 * level);

    wrr_node_t [Nodes-1:0] node;

    for (genvar index = 0; index < Nodes; index++) begin : g_node
      wrr_node_t [TREE_RADIX-1:0]               child;
      logic      [TREE_RADIX-1:0][WEIGHT_W-1:0] bonus;

      if (level == 1) begin : g_leaf
        assign child = leaf[TREE_RADIX*index+:TREE_RADIX];
        assign bonus = weight_i[TREE_RADIX*index+:TREE_RADIX];
      end else begin : g_inner
        assign child = g_level[level-1].g_stage.node_q[TREE_RADIX*index+:TREE_RADIX];
        assign bonus = '0;
      end

      rdg_oarb_max4 u_max (
          .child_i(child),
          .bonus_i(bonus),
          .node_o (node[index])
      );
    end

    if (level < TREE_LEVELS) begin : g_stage
      wrr_node_t [Nodes-1:0] node_q;

      always_ff @(posedge clk_i) begin
        if (phase_i[level]) begin
          node_q <= node;
        end
      end
    end else begin : g_root
      // The key of the root is not needed
      assign root_valid = node[0].valid;
      assign root_row = node[0].row;
      assign root_weight_sum = node[0].weight_sum;
    end
  end

  assign winner_valid_o = root_valid;
  assign winner_row_o   = root_row;

  // Winner and weight sum, kept for the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q <= 1'b0;
      root_row_q   <= '0;
      weight_sum_q <= '0;
    end else if (phase_i[PH_DECISION-1]) begin
      root_valid_q <= root_valid;
      root_row_q   <= root_row;
      weight_sum_q <= root_weight_sum;
    end
  end

  // Update
  // The values add up to zero, because a decision adds the eligible weights and the winner gives
  // back their sum, and with a fixed eligible set each value stays within the sum of the weights.
  // Changing sets can push a value further, so the update saturates at the limits of VALUE_W,
  // twice the largest weight sum. That keeps every value bounded whatever the traffic does.
  // The values of the destination and the eligible weights do not change between phase 0 and
  // the write at the end of phase 4, so their sum is taken in phase 3 and registered, which
  // keeps the destination select and the add off the path of the write.
  always_ff @(posedge clk_i) begin
    if (phase_i[PH_DECISION-1]) begin
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        raised_q[row] <= {{2{current[row][VALUE_W-1]}}, current[row]} +
            (eligible_i[row] ? WideWidth'(weight_i[row]) : '0);
      end
    end
  end

  always_comb begin
    logic [WideWidth-1:0] wide;
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      wide = raised_q[row];
      if (root_valid_q && root_row_q == INPUT_W'(row)) begin
        wide = wide - WideWidth'(weight_sum_q);
      end
      if (wide[WideWidth-1] && wide[WideWidth-2:VALUE_W-1] != '1) begin
        next_value[row] = ValueMin;
      end else if (!wide[WideWidth-1] && wide[WideWidth-2:VALUE_W-1] != '0) begin
        next_value[row] = ValueMax;
      end else begin
        next_value[row] = wide[VALUE_W-1:0];
      end
    end
  end

  // Clamp
  // A value left far out by an earlier weight or eligible set would hold its row back or ahead
  // for thousands of decisions, so every eligible value is pulled into plus or minus the weight
  // sum of the decision. The clamp runs in its own clock after the write to stay off the update
  // path. The sample, the eligible rows and the sum still hold then, and no tree level reads the
  // values in that clock unless a strobe out of phase has already lost the decision of that slot.
  always_comb begin
    wrr_value_t bound;
    bound = wrr_value_t'(weight_sum_q);
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      if (eligible_i[row] && $signed(current[row]) > $signed(bound)) begin
        clamped_value[row] = bound;
      end else if (eligible_i[row] && $signed(current[row]) < -$signed(bound)) begin
        clamped_value[row] = -bound;
      end else begin
        clamped_value[row] = current[row];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_q <= 1'b0;
    end else begin
      clamp_q <= phase_i[PH_DECISION] & update_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
        for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
          value_q[dest][row] <= '0;
        end
      end
    end else if (phase_i[PH_DECISION] && update_i) begin
      for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
        if (dest_i[dest]) begin
          for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
            value_q[dest][row] <= next_value[row];
          end
        end
      end
    end else if (clamp_q) begin
      for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
        if (dest_i[dest]) begin
          for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
            value_q[dest][row] <= clamped_value[row];
          end
        end
      end
    end
  end

  `RDG_ASSERT_INIT(a_tree_size, NUM_INPUTS == (1 << (2 * TREE_LEVELS)) && TREE_LEVELS <= 3)
  `RDG_ASSERT(a_dest_onehot, $onehot0(dest_i), clk_i, rst_ni)
  `RDG_ASSERT(a_update_winner, phase_i[PH_DECISION] && update_i |-> root_valid_q, clk_i, rst_ni)
  `RDG_ASSERT(a_update_dest, phase_i[PH_DECISION] && update_i |-> $onehot(dest_i), clk_i, rst_ni)
  `RDG_ASSERT(a_clamp_dest, clamp_q |-> $onehot(dest_i) && !phase_i[PH_DECISION], clk_i, rst_ni)

endmodule
