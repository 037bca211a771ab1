// Queue manager sizes and the error-injection request
package rdg_qm_pkg;

  import rdg_pkg::*;

  localparam int unsigned NUM_BANKS = NUM_BANK_GROUPS * NUM_OUTPUTS;

  // Link field: next pointer of one row, pointer field: head and tail of one row
  localparam int unsigned LINK_DATA_W = ADDR_W;
  localparam int unsigned LINK_CODE_W = LINK_DATA_W + secded_check_bits(LINK_DATA_W);
  localparam int unsigned PTR_DATA_W = 2 * ADDR_W;
  localparam int unsigned PTR_CODE_W = PTR_DATA_W + secded_check_bits(PTR_DATA_W);

  // Init sweep covers the deeper of the two memories
  localparam int unsigned INIT_WORDS = (XP_DEPTH > XP_QUEUES) ? XP_DEPTH : XP_QUEUES;

  localparam int unsigned INJECT_BANK_W = 8;
  localparam int unsigned INJECT_BIT_W = 8;

  // Error injection: flips bit_index (and the bit above it for a double error) in every
  // field of the next write to the chosen memory of bank b * NUM_OUTPUTS + o
  typedef struct packed {
    logic                     arm;
    logic                     pointer_ram;
    logic                     double_error;
    logic [INJECT_BANK_W-1:0] bank;
    logic [INJECT_BIT_W-1:0]  bit_index;
  } qm_inject_t;

endpackage
