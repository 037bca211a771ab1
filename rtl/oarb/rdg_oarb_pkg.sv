// Output arbiter constants and tree records

package rdg_oarb_pkg;

  import rdg_pkg::*;

  // Destinations: sub-ports 0 to 3, then multicast, numbered as the egress areas
  localparam int unsigned NUM_DESTS = NUM_AREAS;
  localparam int unsigned MC_DEST = MC_AREA_INDEX;

  // Turns SP0, MC, SP1, MC, SP2, MC, SP3, MC
  localparam int unsigned NUM_TURNS = 2 * NUM_SUBPORTS;
  localparam int unsigned TURN_W = $clog2(NUM_TURNS);

  // Crosspoint tree of four-way nodes
  localparam int unsigned TREE_RADIX = 4;
  localparam int unsigned TREE_LEVELS = $clog2(NUM_INPUTS) / 2;

  // Weight sums and crosspoint values
  // A stored value lies within plus or minus the largest weight sum. A key adds a weight to a
  // value, and the node key appends the tie-break bit below it.
  localparam int unsigned SUM_W = $clog2(NUM_INPUTS * ((1 << WEIGHT_W) - 1) + 1);
  localparam int unsigned VALUE_W = SUM_W + 1;
  localparam int unsigned RAISED_W = VALUE_W + 1;
  localparam int unsigned KEY_W = RAISED_W + 1;

  typedef logic signed [VALUE_W-1:0] wrr_value_t;
  typedef logic signed [RAISED_W-1:0] wrr_raised_t;
  typedef logic signed [KEY_W-1:0] wrr_key_t;

  // Crosspoint contexts, one per destination and class, at address 8 d + c
  localparam int unsigned NUM_CONTEXTS = NUM_DESTS * NUM_CLASSES;
  localparam int unsigned DEST_W = $clog2(NUM_DESTS);
  localparam int unsigned CONTEXT_W = DEST_W + CLASS_W;
  localparam int unsigned CONTEXT_DEPTH = NUM_DESTS << CLASS_W;

  // Context word: one field of four rows and a parity bit per group of four rows
  localparam int unsigned FIELD_ROWS = 4;
  localparam int unsigned NUM_FIELDS = NUM_INPUTS / FIELD_ROWS;
  localparam int unsigned FIELD_W = FIELD_ROWS * VALUE_W + 1;
  localparam int unsigned CONTEXT_WORD_W = NUM_FIELDS * FIELD_W;

  // Start rows of the contexts, which also start their tie-break orders
  function automatic logic [CONTEXT_DEPTH-1:0][INPUT_W-1:0] start_rows();
    logic [CONTEXT_DEPTH-1:0][INPUT_W-1:0] rows;
    rows = '0;
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        rows[dest*NUM_CLASSES+cls] =
            INPUT_W'((NUM_INPUTS * (NUM_SUBPORTS * cls + dest)) / (NUM_SUBPORTS * NUM_CLASSES));
      end
    end
    return rows;
  endfunction

  localparam logic [CONTEXT_DEPTH-1:0][INPUT_W-1:0] START_ROWS = start_rows();

  // Class scheduler
  // The owed service M counts in 1/256 of a cell and V is the value of the weighted classes,
  // whose weight is the minimum plus one.
  localparam int unsigned MIN_BW_W = 8;
  localparam int unsigned CELL_UNITS = 1 << MIN_BW_W;
  localparam int unsigned CLASS_WEIGHT_W = MIN_BW_W + 1;
  localparam int unsigned CLASS_SUM_W = $clog2(NUM_CLASSES * CELL_UNITS + 1);
  localparam int unsigned OWED_W = 11;
  localparam int OWED_FLOOR = -1024;
  localparam int OWED_CEILING = 1023;
  localparam int unsigned CLASS_VALUE_W = 13;
  localparam int CLASS_VALUE_MAX = (1 << (CLASS_VALUE_W - 1)) - 1;
  localparam int CLASS_VALUE_MIN = -(1 << (CLASS_VALUE_W - 1));
  localparam int unsigned NUM_PAIRS = NUM_CLASSES * (NUM_CLASSES - 1) / 2;

  typedef logic signed [OWED_W-1:0] owed_t;
  typedef logic signed [CLASS_VALUE_W-1:0] class_value_t;

  // Best candidate of a subtree, its sharing flags and the eligible weight below it
  typedef struct packed {
    logic               valid;
    wrr_key_t           key;
    logic [INPUT_W-1:0] row;
    share_flags_t       flags;
    logic [SUM_W-1:0]   weight_sum;
  } wrr_node_t;

endpackage
