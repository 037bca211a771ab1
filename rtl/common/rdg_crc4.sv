// CRC-4 (x^4 + x + 1), initial value 0xF

module rdg_crc4 #(
    parameter  int unsigned DATA_WIDTH = 12,
    localparam int unsigned CrcWidth   = 4
) (
    input  logic [DATA_WIDTH-1:0] data_i,
    output logic [  CrcWidth-1:0] crc_o
);

  rdg_crc #(
      .DATA_WIDTH(DATA_WIDTH),
      .CRC_WIDTH (CrcWidth),
      .POLY      (4'h3),
      .INIT      (4'hf)
  ) u_crc (
      .data_i(data_i),
      .crc_o (crc_o)
  );

endmodule
