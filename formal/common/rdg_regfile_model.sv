// Register-file macro for the proofs: the simulation model without its unknown values
//
// The macro leaves a read and a write of one word in one clock undefined. Instead of
// reading an unknown word we assert that the memory wrapper never lets them meet.

module rdg_regfile_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 64,
    localparam int unsigned AddrWidth = $clog2(WORDS)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [     BITS-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     BITS-1:0] wdata_in,
    input  logic [     BITS-1:0] wmask_in
);

  logic [BITS-1:0] memory_q[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (wdata_in & wmask_in) | (memory_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end
  end

`ifdef FORMAL
  a_no_collision : assert property (@(posedge rclk) !(ren_in && wen_in && raddr_in == waddr_in));
`endif

endmodule
