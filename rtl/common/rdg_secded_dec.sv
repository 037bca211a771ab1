// Extended Hamming SEC-DED decoder, combinational
//
// The Hamming syndrome gives the position of a single flipped bit, and the overall parity
// tells an odd count of flips from an even one. A syndrome that points past the last used
// position with odd parity can only come from three or more flips, so we flag it as a
// double error rather than correct a bit that is not there.

`include "rdg_assert.svh"

module rdg_secded_dec #(
    parameter int unsigned DATA_WIDTH = 64,
    localparam int unsigned CheckWidth = (DATA_WIDTH <= 1) ? 2 : (DATA_WIDTH <= 4) ? 3 :
      (DATA_WIDTH <= 11) ? 4 : (DATA_WIDTH <= 26) ? 5 : (DATA_WIDTH <= 57) ? 6 :
      (DATA_WIDTH <= 120) ? 7 : 8,
    localparam int unsigned CodeWidth = DATA_WIDTH + CheckWidth + 1
) (
    input  logic [ CodeWidth-1:0] code_i,
    output logic [DATA_WIDTH-1:0] data_o,
    output logic                  single_error_o,
    output logic                  double_error_o,
    output logic [  CheckWidth:0] syndrome_o
);

  `include "rdg_secded.svh"

  localparam int unsigned LastPosition = DATA_WIDTH + CheckWidth;

  logic [DATA_WIDTH-1:0] data;
  logic [CheckWidth-1:0] check;
  logic [CheckWidth-1:0] hamming;
  logic                  parity;
  logic                  in_range;

  assign data  = code_i[DATA_WIDTH-1:0];
  assign check = code_i[DATA_WIDTH+:CheckWidth];

  // Syndrome
  for (genvar j = 0; j < CheckWidth; j++) begin : g_syndrome
    localparam logic [DATA_WIDTH-1:0] Cover = DATA_WIDTH'(rdg_secded_cover(DATA_WIDTH, j));
    assign hamming[j] = check[j] ^ (^(data & Cover));
  end

  assign parity = ^code_i;
  assign in_range = 32'(hamming) <= LastPosition;
  assign syndrome_o = {parity, hamming};

  // Flags
  assign single_error_o = parity && in_range;
  assign double_error_o = (!parity && hamming != '0) || (parity && !in_range);

  // Correction
  for (genvar i = 0; i < DATA_WIDTH; i++) begin : g_correct
    localparam logic [CheckWidth-1:0] Position = CheckWidth'(rdg_secded_position(i));
    assign data_o[i] = data[i] ^ (parity && hamming == Position);
  end

  `RDG_ASSERT_INIT(a_width_range, DATA_WIDTH >= 1 && DATA_WIDTH <= 120)

endmodule
