// One memory of a queue bank with its port selection and scrubber
//
// The memory holds one SEC-DED field per bank row in each word. The bank asks for at most
// one functional read and one functional write per clock, and we add the init sweep, which
// writes zero (a valid code word) to every word after reset, and the scrubber, which reads
// one word at phases 5 and 7 and writes every field back, corrected, at phases 6 and 0.
// The write port leaves through the error injector and comes back flipped.

`include "rdg_assert.svh"

module rdg_qm_mem
  import rdg_pkg::*;
  import rdg_qm_pkg::*;
#(
    parameter  int unsigned DEPTH      = XP_DEPTH,
    parameter  int unsigned DATA_WIDTH = ADDR_W,
    localparam int unsigned CodeWidth  = DATA_WIDTH + secded_check_bits(DATA_WIDTH),
    localparam int unsigned Width      = BANK_ROWS * CodeWidth,
    localparam int unsigned AddrWidth  = $clog2(DEPTH)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [SLOT_CYCLES-1:0]                 phase_i,
    input  logic                                   active_i,
    input  logic                                   scrub_enable_i,
    input  logic                                   init_done_i,
    input  logic [     INIT_W-1:0]                 init_word_i,
    input  logic                                   rd_en_i,
    input  logic [  AddrWidth-1:0]                 rd_addr_i,
    input  logic                                   wr_en_i,
    input  logic [  AddrWidth-1:0]                 wr_addr_i,
    input  logic [ BANK_ROW_W-1:0]                 wr_row_i,
    input  logic [ DATA_WIDTH-1:0]                 wr_data_i,
    output logic                                   wr_en_o,
    output logic [  BANK_ROWS-1:0]                 wr_mask_o,
    output logic [      Width-1:0]                 wr_data_o,
    input  logic [      Width-1:0]                 wr_flipped_i,
    output logic                                   rd_valid_o,
    output logic [  BANK_ROWS-1:0][DATA_WIDTH-1:0] field_o,
    output logic [  BANK_ROWS-1:0]                 single_o,
    output logic [  BANK_ROWS-1:0]                 double_o,
    output logic                                   scrub_data_o,
    output logic                                   scrub_write_o,
    output logic [  AddrWidth-1:0]                 scrub_addr_o
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  logic                 rd_en;
  logic                 rd_en_q;
  logic [AddrWidth-1:0] rd_addr;
  logic [    Width-1:0] rd_data;
  logic [AddrWidth-1:0] wr_addr;
  logic [    Width-1:0] scrub_code;
  logic [CodeWidth-1:0] field_code;
  logic [AddrWidth-1:0] scrub_word_q;
  logic [AddrWidth-1:0] scrub_addr_q;
  logic                 scrub_read;
  logic                 scrub_again;

  // Decode every field, and re-encode it for the scrubber
  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_field
    logic [CodeWidth-DATA_WIDTH-1:0] syndrome_unused;

    rdg_secded_dec #(
        .DATA_WIDTH(DATA_WIDTH)
    ) u_dec (
        .code_i        (rd_data[row*CodeWidth+:CodeWidth]),
        .data_o        (field_o[row]),
        .single_error_o(single_o[row]),
        .double_error_o(double_o[row]),
        .syndrome_o    (syndrome_unused)
    );

    rdg_secded_enc #(
        .DATA_WIDTH(DATA_WIDTH)
    ) u_scrub_enc (
        .data_i(field_o[row]),
        .code_o(scrub_code[row*CodeWidth+:CodeWidth])
    );
  end

  // Scrubber
  assign scrub_read = (phase_i[5] || phase_i[LastPhase]) && scrub_enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_word_q <= '0;
      scrub_addr_q <= '0;
    end else if (active_i && scrub_read) begin
      scrub_addr_q <= scrub_word_q;
      scrub_word_q <= (32'(scrub_word_q) == DEPTH - 1) ? '0 : scrub_word_q + AddrWidth'(1);
    end
  end

  // The read data of the macros does not hold, so a phase 7 read is issued again in every
  // waiting clock that follows, and its word comes back at phase 0. Only the scrubber reads
  // at phase 7.
  assign scrub_again = !(|phase_i) && rd_en_q && scrub_enable_i;

  // A scrubber read comes back at phase 6 or 0, where the write port is the scrubber's
  assign scrub_data_o  = (phase_i[6] || phase_i[0]) && rd_en_q;
  assign scrub_write_o = scrub_data_o && scrub_enable_i && active_i;
  assign scrub_addr_o  = scrub_addr_q;

  // Read port
  always_comb begin
    rd_en   = 1'b0;
    rd_addr = '0;
    if (active_i) begin
      if (rd_en_i) begin
        rd_en   = 1'b1;
        rd_addr = rd_addr_i;
      end
      if ((phase_i[5] || phase_i[LastPhase]) && scrub_enable_i) begin
        rd_en   = 1'b1;
        rd_addr = scrub_word_q;
      end
      if (scrub_again) begin
        rd_en   = 1'b1;
        rd_addr = scrub_addr_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_en;
    end
  end

  assign rd_valid_o = rd_en_q;

  // Write port: init sweep, then the bank, then the scrubber
  rdg_secded_enc #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(field_code)
  );

  always_comb begin
    wr_en_o   = 1'b0;
    wr_addr   = '0;
    wr_data_o = {BANK_ROWS{field_code}};
    wr_mask_o = '0;
    if (!init_done_i) begin
      // An all-zero field is a valid code word
      wr_en_o   = 32'(init_word_i) < DEPTH;
      wr_addr   = AddrWidth'(init_word_i);
      wr_data_o = '0;
      wr_mask_o = '1;
    end else if (wr_en_i) begin
      wr_en_o   = 1'b1;
      wr_addr   = wr_addr_i;
      wr_mask_o = BANK_ROWS'(1) << wr_row_i;
    end else if (scrub_write_o) begin
      wr_en_o   = 1'b1;
      wr_addr   = scrub_addr_q;
      wr_data_o = scrub_code;
      wr_mask_o = '1;
    end
  end

  rdg_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (Width),
      .FIELD_WIDTH(CodeWidth),
      .MACRO      (1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en_o),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_flipped_i),
      .wr_mask_i(wr_mask_o)
  );

  // The scrubber has its phases to itself
  `RDG_ASSERT(a_scrub_read_alone, active_i && scrub_read |-> !rd_en_i, clk_i, rst_ni)
  `RDG_ASSERT(a_scrub_again_alone, active_i && scrub_again |-> !rd_en_i && !wr_en_i, clk_i,
              rst_ni)
  `RDG_ASSERT(a_scrub_write_alone, scrub_write_o |-> !wr_en_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_read_enable_known, rd_en, clk_i, rst_ni)

endmodule
