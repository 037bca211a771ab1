// CRC-8 (x^8 + x^2 + x + 1), initial value 0xFF

module rdg_crc8 #(
    parameter  int unsigned DATA_WIDTH = 24,
    localparam int unsigned CrcWidth   = 8
) (
    input  logic [DATA_WIDTH-1:0] data_i,
    output logic [  CrcWidth-1:0] crc_o
);

  rdg_crc #(
      .DATA_WIDTH(DATA_WIDTH),
      .CRC_WIDTH (CrcWidth),
      .POLY      (8'h07),
      .INIT      (8'hff)
  ) u_crc (
      .data_i(data_i),
      .crc_o (crc_o)
  );

endmodule
