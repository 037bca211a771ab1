// SEC-DED encoder and decoder for the proofs of list and pool properties
//
// We prove those properties with no memory error injected, so every code word is clean. The
// check bits are left at zero and the decoder passes the data bits and reports no error.
// The code itself is covered by its own testbench.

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

  assign code_o = CodeWidth'(data_i);

endmodule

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

  assign data_o = code_i[DATA_WIDTH-1:0];
  assign single_error_o = 1'b0;
  assign double_error_o = 1'b0;
  assign syndrome_o = '0;

endmodule
