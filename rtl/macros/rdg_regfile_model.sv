// Simulation model of a 1R1W register-file macro, shared by the fakeregfile shells
//
// We model only what the Liberty view states and take the conservative reading of the
// rest. Both ports are sampled on the rising edge of their own clock and the read data
// changes after rclk. The word read goes to X when the read enable is low, when the
// address is unknown, and when a write enable (or an unknown one) meets the same address
// in the same cycle. That last check assumes rclk and wclk share one clock net. The Liberty
// view gives no polarities, so we take the enables as active high and a mask bit of 1 as
// writing its data bit.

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

  // Write port
  logic [BITS-1:0] write_word;

  always_comb begin
    write_word = memory_q[waddr_in];
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      if (wen_in === 1'b1 && wmask_in[bit_index] === 1'b1) begin
        write_word[bit_index] = wdata_in[bit_index];
      end else if (wmask_in[bit_index] !== 1'b0) begin
        write_word[bit_index] = 1'bx;
      end
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        // A write to an unknown word may have hit any word
        for (int word = 0; word < WORDS; word++) begin
          memory_q[word] <= 'x;
        end
      end else begin
        memory_q[waddr_in] <= write_word;
      end
    end
  end

  // Read port
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && (waddr_in == raddr_in) !== 1'b0) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= memory_q[raddr_in];
    end
  end

endmodule
