// Pointer and link memories of a queue bank, with the error injector between their write
// ports and the RAMs

module rdg_qm_memories
  import rdg_pkg::*;
  import rdg_qm_pkg::*;
#(
    parameter  int unsigned BANK_INDEX   = 0,
    localparam int unsigned PtrAddrWidth = $clog2(XP_QUEUES)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic    [ SLOT_CYCLES-1:0]                  phase_i,
    input  logic                                        active_i,
    input  logic                                        scrub_enable_i,
    input  logic                                        init_done_i,
    input  logic    [      INIT_W-1:0]                  init_word_i,
    input  inject_t                                     inject_i,
    output logic                                        inject_done_o,
    input  logic                                        ptr_rd_en_i,
    input  logic    [PtrAddrWidth-1:0]                  ptr_rd_addr_i,
    input  logic                                        ptr_wr_en_i,
    input  logic    [PtrAddrWidth-1:0]                  ptr_wr_addr_i,
    input  logic    [  BANK_ROW_W-1:0]                  ptr_wr_row_i,
    input  logic    [  PTR_DATA_W-1:0]                  ptr_wr_data_i,
    output logic                                        ptr_rd_valid_o,
    output logic    [   BANK_ROWS-1:0][ PTR_DATA_W-1:0] ptr_field_o,
    output logic    [   BANK_ROWS-1:0]                  ptr_single_o,
    output logic    [   BANK_ROWS-1:0]                  ptr_double_o,
    output logic                                        ptr_scrub_data_o,
    output logic                                        ptr_scrub_write_o,
    output logic    [PtrAddrWidth-1:0]                  ptr_scrub_addr_o,
    input  logic                                        link_rd_en_i,
    input  logic    [      ADDR_W-1:0]                  link_rd_addr_i,
    input  logic                                        link_wr_en_i,
    input  logic    [      ADDR_W-1:0]                  link_wr_addr_i,
    input  logic    [  BANK_ROW_W-1:0]                  link_wr_row_i,
    input  logic    [ LINK_DATA_W-1:0]                  link_wr_data_i,
    output logic                                        link_rd_valid_o,
    output logic    [   BANK_ROWS-1:0][LINK_DATA_W-1:0] link_field_o,
    output logic    [   BANK_ROWS-1:0]                  link_single_o,
    output logic    [   BANK_ROWS-1:0]                  link_double_o,
    output logic                                        link_scrub_data_o,
    output logic                                        link_scrub_write_o,
    output logic    [      ADDR_W-1:0]                  link_scrub_addr_o
);

  localparam int unsigned LinkWidth = BANK_ROWS * LINK_CODE_W;
  localparam int unsigned PtrWidth = BANK_ROWS * PTR_CODE_W;

  logic                 ptr_port_en;
  logic [BANK_ROWS-1:0] ptr_port_mask;
  logic [ PtrWidth-1:0] ptr_port_data;
  logic [ PtrWidth-1:0] ptr_port_flipped;
  logic                 link_port_en;
  logic [BANK_ROWS-1:0] link_port_mask;
  logic [LinkWidth-1:0] link_port_data;
  logic [LinkWidth-1:0] link_port_flipped;

  rdg_qm_mem #(
      .DEPTH     (XP_QUEUES),
      .DATA_WIDTH(PTR_DATA_W)
  ) u_ptr_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .active_i      (active_i),
      .scrub_enable_i(scrub_enable_i),
      .init_done_i   (init_done_i),
      .init_word_i   (init_word_i),
      .rd_en_i       (ptr_rd_en_i),
      .rd_addr_i     (ptr_rd_addr_i),
      .wr_en_i       (ptr_wr_en_i),
      .wr_addr_i     (ptr_wr_addr_i),
      .wr_row_i      (ptr_wr_row_i),
      .wr_data_i     (ptr_wr_data_i),
      .wr_en_o       (ptr_port_en),
      .wr_mask_o     (ptr_port_mask),
      .wr_data_o     (ptr_port_data),
      .wr_flipped_i  (ptr_port_flipped),
      .rd_valid_o    (ptr_rd_valid_o),
      .field_o       (ptr_field_o),
      .single_o      (ptr_single_o),
      .double_o      (ptr_double_o),
      .scrub_data_o  (ptr_scrub_data_o),
      .scrub_write_o (ptr_scrub_write_o),
      .scrub_addr_o  (ptr_scrub_addr_o)
  );

  rdg_qm_mem #(
      .DEPTH     (XP_DEPTH),
      .DATA_WIDTH(LINK_DATA_W)
  ) u_link_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .active_i      (active_i),
      .scrub_enable_i(scrub_enable_i),
      .init_done_i   (init_done_i),
      .init_word_i   (init_word_i),
      .rd_en_i       (link_rd_en_i),
      .rd_addr_i     (link_rd_addr_i),
      .wr_en_i       (link_wr_en_i),
      .wr_addr_i     (link_wr_addr_i),
      .wr_row_i      (link_wr_row_i),
      .wr_data_i     (link_wr_data_i),
      .wr_en_o       (link_port_en),
      .wr_mask_o     (link_port_mask),
      .wr_data_o     (link_port_data),
      .wr_flipped_i  (link_port_flipped),
      .rd_valid_o    (link_rd_valid_o),
      .field_o       (link_field_o),
      .single_o      (link_single_o),
      .double_o      (link_double_o),
      .scrub_data_o  (link_scrub_data_o),
      .scrub_write_o (link_scrub_write_o),
      .scrub_addr_o  (link_scrub_addr_o)
  );

  rdg_qm_inject #(
      .BANK_INDEX(BANK_INDEX)
  ) u_inject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inject_i      (inject_i),
      .inject_done_o (inject_done_o),
      .link_wr_en_i  (link_port_en),
      .link_wr_mask_i(link_port_mask),
      .link_wr_data_i(link_port_data),
      .link_wr_data_o(link_port_flipped),
      .ptr_wr_en_i   (ptr_port_en),
      .ptr_wr_mask_i (ptr_port_mask),
      .ptr_wr_data_i (ptr_port_data),
      .ptr_wr_data_o (ptr_port_flipped)
  );

endmodule
