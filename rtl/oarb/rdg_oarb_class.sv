// Class choice for one destination
//
// The multi-layer pick takes the lowest eligible class that is behind its minimum, then the
// lowest eligible strict class, then the eligible class with the largest weighted value. The
// values are compared ahead of time: pair k of ahead_i, in the order (0,1), (0,2) .. (6,7), is
// set when the lower class of the pair wins against the higher one, so the pick needs no adder.

`include "rdg_assert.svh"

module rdg_oarb_class
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
(
    input  logic [NUM_CLASSES-1:0] eligible_i,
    input  logic [NUM_CLASSES-1:0] strict_i,
    input  logic [NUM_CLASSES-1:0] behind_i,
    input  logic [  NUM_PAIRS-1:0] ahead_i,
    output logic                   valid_o,
    output logic [NUM_CLASSES-1:0] class_onehot_o,
    output logic [    CLASS_W-1:0] class_o,
    output logic                   weighted_o
);

  logic                                    behind_valid;
  logic [NUM_CLASSES-1:0]                  behind_onehot;
  logic [    CLASS_W-1:0]                  behind_index;
  logic                                    strict_valid;
  logic [NUM_CLASSES-1:0]                  strict_onehot;
  logic [    CLASS_W-1:0]                  strict_index;
  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] beats;
  logic [NUM_CLASSES-1:0]                  weighted_onehot;
  logic [    CLASS_W-1:0]                  weighted_index;

  // Behind its minimum
  rdg_find_first #(
      .N(NUM_CLASSES)
  ) u_behind (
      .in_i    (eligible_i & behind_i),
      .valid_o (behind_valid),
      .onehot_o(behind_onehot),
      .index_o (behind_index)
  );

  // Strict
  rdg_find_first #(
      .N(NUM_CLASSES)
  ) u_strict (
      .in_i    (eligible_i & strict_i),
      .valid_o (strict_valid),
      .onehot_o(strict_onehot),
      .index_o (strict_index)
  );

  // Weighted
  // Only weighted classes are eligible when this step is reached.
  always_comb begin
    int unsigned pair;
    pair  = 0;
    beats = '1;
    for (int unsigned a = 0; a < NUM_CLASSES; a++) begin
      for (int unsigned b = a + 1; b < NUM_CLASSES; b++) begin
        beats[a][b] = ~eligible_i[b] | ahead_i[pair];
        beats[b][a] = ~eligible_i[a] | ~ahead_i[pair];
        pair++;
      end
    end
    weighted_index = '0;
    for (int unsigned a = 0; a < NUM_CLASSES; a++) begin
      weighted_onehot[a] = eligible_i[a] & (&beats[a]);
      weighted_index = weighted_index | (weighted_onehot[a] ? CLASS_W'(a) : '0);
    end
  end

  // Layers
  always_comb begin
    if (behind_valid) begin
      class_onehot_o = behind_onehot;
      class_o        = behind_index;
    end else if (strict_valid) begin
      class_onehot_o = strict_onehot;
      class_o        = strict_index;
    end else begin
      class_onehot_o = weighted_onehot;
      class_o        = weighted_index;
    end
  end

  assign valid_o = |eligible_i;
  assign weighted_o = valid_o & ~behind_valid & ~strict_valid;

  `RDG_ASSERT_INIT(a_class_width, NUM_CLASSES == (1 << CLASS_W))

endmodule
