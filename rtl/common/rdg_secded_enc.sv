// Extended Hamming SEC-DED encoder
//
// The code word keeps the data in its low bits, then the Hamming check bits, then one
// overall parity bit on top. Check bit j covers the data bits whose Hamming position has
// bit j set, where the positions run from 3 upwards and skip every power of two.

`include "rdg_assert.svh"

module rdg_secded_enc #(
    parameter int unsigned DATA_WIDTH = 64,
    localparam int unsigned CheckWidth = (DATA_WIDTH <= 1) ? 2 : (DATA_WIDTH <= 4) ? 3 :
      (DATA_WIDTH <= 11) ? 4 : (DATA_WIDTH <= 26) ? 5 : (DATA_WIDTH <= 57) ? 6 :
      (DATA_WIDTH <= 120) ? 7 : 8,
    localparam int unsigned CodeWidth = DATA_WIDTH + CheckWidth + 1
) (
    input  logic [DATA_WIDTH-1:0] data_i,
    output logic [ CodeWidth-1:0] code_o
);

  `include "rdg_secded.svh"

  logic [CheckWidth-1:0] check;

  for (genvar j = 0; j < CheckWidth; j++) begin : g_check
    localparam logic [DATA_WIDTH-1:0] Cover = DATA_WIDTH'(rdg_secded_cover(DATA_WIDTH, j));
    assign check[j] = ^(data_i & Cover);
  end

  assign code_o = {^{check, data_i}, check, data_i};

  `RDG_ASSERT_INIT(a_width_range, DATA_WIDTH >= 1 && DATA_WIDTH <= 120)

endmodule
