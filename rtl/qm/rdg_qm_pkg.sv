// Queue manager field widths
package rdg_qm_pkg;

  import rdg_pkg::*;

  // Link field: next pointer of one row, pointer field: head and tail of one row
  localparam int unsigned LINK_DATA_W = ADDR_W;
  localparam int unsigned LINK_CODE_W = LINK_DATA_W + secded_check_bits(LINK_DATA_W);
  localparam int unsigned PTR_DATA_W = 2 * ADDR_W;
  localparam int unsigned PTR_CODE_W = PTR_DATA_W + secded_check_bits(PTR_DATA_W);

  // Init sweep covers the deeper of the two memories
  localparam int unsigned INIT_WORDS = (XP_DEPTH > XP_QUEUES) ? XP_DEPTH : XP_QUEUES;
  localparam int unsigned INIT_W = $clog2(INIT_WORDS + 1);

endpackage
