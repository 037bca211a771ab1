// Simulation model of the ASAP7 fakeregfile_128x64 register file

module fakeregfile_128x64 #(
    localparam int unsigned Words = 128,
    localparam int unsigned Bits = 64,
    localparam int unsigned AddrWidth = 7
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [     Bits-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [     Bits-1:0] wmask_in
);

  rdg_regfile_model #(
      .WORDS(Words),
      .BITS (Bits)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
