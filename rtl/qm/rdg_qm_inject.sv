// Test error injection into the next write of one memory of a queue bank

`include "rdg_assert.svh"

module rdg_qm_inject
  import rdg_pkg::*;
  import rdg_qm_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  inject_t                             inject_i,
    output logic                                   inject_done_o,
    input  logic                                   link_wr_en_i,
    input  logic       [            BANK_ROWS-1:0] link_wr_mask_i,
    input  logic       [BANK_ROWS*LINK_CODE_W-1:0] link_wr_data_i,
    output logic       [BANK_ROWS*LINK_CODE_W-1:0] link_wr_data_o,
    input  logic                                   ptr_wr_en_i,
    input  logic       [            BANK_ROWS-1:0] ptr_wr_mask_i,
    input  logic       [ BANK_ROWS*PTR_CODE_W-1:0] ptr_wr_data_i,
    output logic       [ BANK_ROWS*PTR_CODE_W-1:0] ptr_wr_data_o
);

  logic                   inject_here;
  logic                   inject_taken_q;
  logic                   inject_done_q;
  logic                   inject_link;
  logic                   inject_ptr;
  logic [LINK_CODE_W-1:0] link_flip;
  logic [ PTR_CODE_W-1:0] ptr_flip;

  // One injection per arming: the request is ignored once taken until arm drops
  assign inject_here = inject_i.arm && !inject_i.context_ram && !inject_taken_q
      && 32'(inject_i.bank) == BANK_INDEX;
  assign inject_link = inject_here && !inject_i.pointer_ram && link_wr_en_i;
  assign inject_ptr = inject_here && inject_i.pointer_ram && ptr_wr_en_i;
  assign inject_done_o = inject_done_q;

  // The second bit of a double error is the one above, wrapping inside the field
  always_comb begin
    for (int position = 0; position < LINK_CODE_W; position++) begin
      link_flip[position] = 32'(inject_i.bit_index) == position
          || (inject_i.double_error && (32'(inject_i.bit_index) + 1 == position
          || (32'(inject_i.bit_index) == LINK_CODE_W - 1 && position == 0)));
    end
    for (int position = 0; position < PTR_CODE_W; position++) begin
      ptr_flip[position] = 32'(inject_i.bit_index) == position
          || (inject_i.double_error && (32'(inject_i.bit_index) + 1 == position
          || (32'(inject_i.bit_index) == PTR_CODE_W - 1 && position == 0)));
    end
  end

  // Flip every enabled field
  always_comb begin
    link_wr_data_o = link_wr_data_i;
    ptr_wr_data_o  = ptr_wr_data_i;
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (inject_link && link_wr_mask_i[row]) begin
        link_wr_data_o[row*LINK_CODE_W+:LINK_CODE_W] =
            link_wr_data_i[row*LINK_CODE_W+:LINK_CODE_W] ^ link_flip;
      end
      if (inject_ptr && ptr_wr_mask_i[row]) begin
        ptr_wr_data_o[row*PTR_CODE_W+:PTR_CODE_W] =
            ptr_wr_data_i[row*PTR_CODE_W+:PTR_CODE_W] ^ ptr_flip;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_taken_q <= 1'b0;
      inject_done_q  <= 1'b0;
    end else begin
      inject_done_q <= inject_link || inject_ptr;
      if (!inject_i.arm) begin
        inject_taken_q <= 1'b0;
      end else if (inject_link || inject_ptr) begin
        inject_taken_q <= 1'b1;
      end
    end
  end

  `RDG_COVER(c_inject_link, inject_link, clk_i, rst_ni)
  `RDG_COVER(c_inject_ptr, inject_ptr, clk_i, rst_ni)

endmodule
