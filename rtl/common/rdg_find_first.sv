// Find the lowest set bit, with a log-depth prefix OR

`include "rdg_assert.svh"

module rdg_find_first #(
    parameter int unsigned N = 8,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [         N-1:0] in_i,
    output logic                  valid_o,
    output logic [         N-1:0] onehot_o,
    output logic [IndexWidth-1:0] index_o
);

  // Bit i of below is set when any bit under i is set
  logic [N-1:0] prefix;
  logic [N-1:0] below;

  always_comb begin
    prefix = in_i;
    for (int unsigned step = 1; step < N; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
  end

  // A single bit has nothing below it
  if (N > 1) begin : g_below
    assign below = {prefix[N-2:0], 1'b0};
  end else begin : g_below_none
    assign below = '0;
  end
  assign onehot_o = in_i & ~below;
  assign valid_o = |in_i;

  // One-hot to binary
  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      index_o = index_o | (onehot_o[i] ? IndexWidth'(i) : '0);
    end
  end

  `RDG_ASSERT_INIT(a_n_positive, N > 0)

endmodule
