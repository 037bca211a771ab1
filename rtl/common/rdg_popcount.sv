// Population count as a balanced adder tree

`include "rdg_assert.svh"

module rdg_popcount #(
    parameter int unsigned N = 8,
    localparam int unsigned CountWidth = $clog2(N + 1)
) (
    input  logic [         N-1:0] in_i,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned Levels = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned Leaves = 1 << Levels;

  // Each pass adds neighbouring pairs, halving the number of partial sums
  logic [CountWidth-1:0] sum[Leaves];

  always_comb begin
    for (int unsigned i = 0; i < Leaves; i++) begin
      sum[i] = (i < N) ? CountWidth'(in_i[i]) : '0;
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned i = 0; i < (Leaves >> (level + 1)); i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
  end

  assign count_o = sum[0];

  `RDG_ASSERT_INIT(a_n_positive, N > 0)

endmodule
