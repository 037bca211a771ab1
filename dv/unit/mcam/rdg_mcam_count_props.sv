// Backlog counts of one multicast row against the popcounts of its fan-out bits
//
// Bound into every rdg_mcam_row by the testbench and the proof harness. The proof gets one
// expression (FORMAL), the simulator one concurrent assertion per output.

module rdg_mcam_count_props
  import rdg_pkg::*;
  import rdg_mcam_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [MC_AREA_MAX-1:0][NUM_OUTPUTS-1:0] fanout_i,
    input logic [NUM_OUTPUTS-1:0][ MC_COUNT_W-1:0] copy_count_i
);

  logic [NUM_OUTPUTS-1:0][MC_COUNT_W-1:0] bits_set;
  logic [NUM_OUTPUTS-1:0]                 count_right;
  logic                                   counts_right;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      bits_set[o] = '0;
      for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
        bits_set[o] = bits_set[o] + MC_COUNT_W'(fanout_i[addr][o]);
      end
      count_right[o] = copy_count_i[o] == bits_set[o];
    end
  end

  assign counts_right = &count_right;

`ifdef FORMAL
  a_count_bits :
  assert property (@(posedge clk_i) !rst_ni || counts_right);
`else
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    a_count_bits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_right[o])
    else
      $error(
          "output %0d: backlog count %0d with %0d fan-out bits set", o, copy_count_i[o], bits_set[o]
      );
  end
`endif

endmodule
