// Pins of the chip top, as seen by the testbench

interface rdg_chip_if (
  input logic clk
);
  import rdg_pkg::*;

  logic rst_n;
  logic slot_sync;

  // header channels
  logic [NUM_INPUTS-1:0] hdr_valid;
  cell_header_t [NUM_INPUTS-1:0] hdr;
  egress_field_t [NUM_INPUTS-1:0] egress_field;

  // commands and egress headers
  store_cmd_t [NUM_GROUPS*NUM_INPUTS-1:0] store_cmd;
  retrieve_cmd_t [NUM_PORTS-1:0] retrieve_cmd;
  logic [NUM_PORTS-1:0] egress_valid;
  egress_header_t [NUM_PORTS-1:0] egress_hdr;

  // APB4
  logic [17:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
endinterface
