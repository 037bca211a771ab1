// Combinational CRC over one data word, MSB first, with no reflection and no final XOR
//
// A CRC of a fixed-width word is affine in the data bits, so we fold the bit-serial
// definition into one XOR tree per CRC bit at elaboration. The constant term is the CRC
// of an all-zero word, which carries the initial value.

`include "rdg_assert.svh"

module rdg_crc #(
    parameter int unsigned DATA_WIDTH = 24,
    parameter int unsigned CRC_WIDTH = 8,
    parameter logic [CRC_WIDTH-1:0] POLY = 8'h07,
    parameter logic [CRC_WIDTH-1:0] INIT = 8'hff
) (
    input  logic [DATA_WIDTH-1:0] data_i,
    output logic [ CRC_WIDTH-1:0] crc_o
);

  // Bit-serial definition, for elaboration only
  function automatic logic [CRC_WIDTH-1:0] serial_crc(input logic [DATA_WIDTH-1:0] data);
    logic [CRC_WIDTH-1:0] crc;
    logic                 feedback;
    crc = INIT;
    for (int i = DATA_WIDTH - 1; i >= 0; i--) begin
      feedback = crc[CRC_WIDTH-1] ^ data[i];
      crc = {crc[CRC_WIDTH-2:0], 1'b0} ^ (feedback ? POLY : '0);
    end
    return crc;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] data_cover(input int unsigned j);
    logic [DATA_WIDTH-1:0] mask;
    logic [ CRC_WIDTH-1:0] base;
    logic [ CRC_WIDTH-1:0] term;
    base = serial_crc('0);
    for (int i = 0; i < DATA_WIDTH; i++) begin
      term = serial_crc(DATA_WIDTH'(1) << i) ^ base;
      mask[i] = |(term & (CRC_WIDTH'(1) << j));
    end
    return mask;
  endfunction

  localparam logic [CRC_WIDTH-1:0] Base = serial_crc('0);

  for (genvar j = 0; j < CRC_WIDTH; j++) begin : g_bit
    localparam logic [DATA_WIDTH-1:0] Cover = data_cover(j);
    assign crc_o[j] = Base[j] ^ (^(data_i & Cover));
  end

  `RDG_ASSERT_INIT(a_crc_width, CRC_WIDTH >= 2)

endmodule
