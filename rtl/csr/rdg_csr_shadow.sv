// Shadowed scheduling registers: class modes, minimum bandwidths and crosspoint weights
//
// Software writes and reads the shadow copies. A commit copies every shadow to its live copy
// in one clock, which the csr block times to the slot boundary. Each word is a register of
// its own, so that no synthesis tool infers a memory from the weight table. Writes decode
// the registered address of the access phase and reads the port address of the setup phase.

`include "rdg_assert.svh"

module rdg_csr_shadow
  import rdg_pkg::*;
  import rdg_csr_pkg::*;
(
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  input  logic                                                  write_i,
  input  logic [15:2]                                           write_addr_i,
  input  logic [15:2]                                           read_addr_i,
  input  logic [31:0]                                           wdata_i,
  input  logic [ 3:0]                                           strb_i,
  input  logic                                                  commit_i,
  output logic                                                  hit_o,
  output logic [31:0]                                           rdata_o,
  output logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0]               class_mode_o,
  output logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][WEIGHT_W-1:0] class_min_bw_o,
  output logic [NUM_OUTPUTS-1:0][ NUM_INPUTS-1:0][WEIGHT_W-1:0] wrr_weight_o
);

  localparam int unsigned WrrWords = NUM_OUTPUTS * NUM_INPUTS / 4;
  localparam int unsigned WrrWordW = $clog2(WrrWords);
  localparam int unsigned OutputW = $clog2(NUM_OUTPUTS);

  // Decode
  function automatic logic wrr_hit(logic [15:2] a);
    return a[15:12] == REG_WRR_WEIGHT[15:12] && 32'(a[11:2]) < WrrWords;
  endfunction

  function automatic logic class_hit(logic [15:2] a);
    return a[15:8] == REG_CLASS[15:8] && 32'(a[7:4]) < NUM_OUTPUTS && a[3:2] != 2'd3;
  endfunction

  logic                wrr_write;
  logic                class_write;
  logic [WrrWordW-1:0] wrr_word;
  logic [ OutputW-1:0] class_output;
  logic [         1:0] class_field;
  logic [WrrWordW-1:0] read_word;
  logic [ OutputW-1:0] read_output;
  logic [         1:0] read_field;

  assign wrr_write = write_i && wrr_hit(write_addr_i);
  assign class_write = write_i && class_hit(write_addr_i);
  assign wrr_word = write_addr_i[WrrWordW+1:2];
  assign class_output = write_addr_i[OutputW+3:4];
  assign class_field = write_addr_i[3:2];
  assign read_word = read_addr_i[WrrWordW+1:2];
  assign read_output = read_addr_i[OutputW+3:4];
  assign read_field = read_addr_i[3:2];
  assign hit_o = wrr_hit(read_addr_i) || class_hit(read_addr_i);

  // Weights, where a written 0 stores 1
  logic [WrrWords-1:0][31:0] wrr_shadow_q;
  logic [WrrWords-1:0][31:0] wrr_live_q;

  for (genvar w = 0; w < WrrWords; w++) begin : g_wrr
    logic select;

    assign select = wrr_write && wrr_word == WrrWordW'(w);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wrr_shadow_q[w] <= {4{8'd1}};
        wrr_live_q[w]   <= {4{8'd1}};
      end else begin
        if (commit_i) begin
          wrr_live_q[w] <= wrr_shadow_q[w];
        end
        if (select) begin
          for (int unsigned b = 0; b < 4; b++) begin
            if (strb_i[b]) begin
              wrr_shadow_q[w][b*8+:8] <= (wdata_i[b*8+:8] == '0) ? 8'd1 : wdata_i[b*8+:8];
            end
          end
        end
      end
    end
  end

  assign wrr_weight_o = wrr_live_q;

  // Class modes and minimum bandwidths
  logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0]               mode_shadow_q;
  logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0]               mode_live_q;
  logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][WEIGHT_W-1:0] min_bw_shadow_q;
  logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][WEIGHT_W-1:0] min_bw_live_q;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_class
    logic select;

    assign select = class_write && class_output == OutputW'(o);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_shadow_q[o]   <= '1;
        mode_live_q[o]     <= '1;
        min_bw_shadow_q[o] <= '0;
        min_bw_live_q[o]   <= '0;
      end else begin
        if (commit_i) begin
          mode_live_q[o]   <= mode_shadow_q[o];
          min_bw_live_q[o] <= min_bw_shadow_q[o];
        end
        if (select) begin
          if (class_field == 2'd0 && strb_i[0]) begin
            mode_shadow_q[o] <= wdata_i[NUM_CLASSES-1:0];
          end
          for (int unsigned b = 0; b < 4; b++) begin
            if (class_field == 2'd1 && strb_i[b]) begin
              min_bw_shadow_q[o][b] <= wdata_i[b*8+:8];
            end
            if (class_field == 2'd2 && strb_i[b]) begin
              min_bw_shadow_q[o][4+b] <= wdata_i[b*8+:8];
            end
          end
        end
      end
    end
  end

  assign class_mode_o = mode_live_q;
  assign class_min_bw_o = min_bw_live_q;

  // Read
  always_comb begin
    rdata_o = '0;
    if (wrr_hit(read_addr_i)) begin
      rdata_o = wrr_shadow_q[read_word];
    end else if (class_hit(read_addr_i)) begin
      unique case (read_field)
        2'd0:    rdata_o = 32'(mode_shadow_q[read_output]);
        2'd1:    rdata_o = min_bw_shadow_q[read_output][3:0];
        default: rdata_o = min_bw_shadow_q[read_output][7:4];
      endcase
    end
  end

  `RDG_ASSERT_INIT(a_eight_classes, NUM_CLASSES == 8 && WEIGHT_W == 8)

endmodule
