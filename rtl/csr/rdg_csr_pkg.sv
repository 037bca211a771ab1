// Register map and configuration types
package rdg_csr_pkg;

  import rdg_pkg::*;

  // The map serves the register block and its testbench, and neither reads all of it.
  // verilator lint_off UNUSEDPARAM

  localparam logic [31:0] ID_VALUE = 32'h5244_4701;

  // Global registers
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CONFIG = 16'h004;
  localparam logic [15:0] REG_STATUS = 16'h008;
  localparam logic [15:0] REG_COMMIT = 16'h00C;
  localparam logic [15:0] REG_PORT_EN_LO = 16'h010;
  localparam logic [15:0] REG_PORT_EN_HI = 16'h014;
  localparam logic [15:0] REG_SUBPORT_MODE = 16'h018;
  localparam logic [15:0] REG_REFRESH_PERIOD = 16'h01C;
  localparam logic [15:0] REG_DRAIN_TIME = 16'h020;
  localparam logic [15:0] REG_DRAIN_TIMEOUT = 16'h024;
  localparam logic [15:0] REG_DRAIN_REQ = 16'h028;
  localparam logic [15:0] REG_DRAIN_STATUS = 16'h02C;
  localparam logic [15:0] REG_SCRUB_CTRL = 16'h030;
  localparam logic [15:0] REG_ERR_INJECT = 16'h034;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h040;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h044;
  localparam logic [15:0] REG_IRQ_TEST = 16'h048;
  localparam logic [15:0] REG_VIOLATION_CAPTURE = 16'h050;
  localparam logic [15:0] REG_RAM_ERROR_CAPTURE = 16'h054;
  localparam logic [15:0] REG_RECALL_IDLE = 16'h058;
  localparam logic [15:0] REG_PLANE_LEFT_LO = 16'h060;
  localparam logic [15:0] REG_PLANE_LEFT_HI = 16'h064;
  localparam logic [15:0] REG_PLANE_DRAINED = 16'h068;

  // Tables
  localparam logic [15:0] REG_COUNTERS = 16'h100;
  localparam logic [15:0] REG_CNT_SHAPED = 16'h180;
  localparam logic [15:0] REG_CNT_MARKED = 16'h1C0;
  localparam logic [15:0] REG_CNT_CRC_INPUT = 16'h200;
  localparam logic [15:0] REG_MC_AREA = 16'h300;
  localparam logic [15:0] REG_MC_LIMIT = 16'h400;
  localparam logic [15:0] REG_UC_LIMIT = 16'h500;
  localparam logic [15:0] REG_EG_LIMIT = 16'h580;
  localparam logic [15:0] REG_CLASS = 16'h600;
  localparam logic [15:0] REG_MARK = 16'h700;
  localparam logic [15:0] REG_SHARE = 16'h740;
  localparam logic [15:0] REG_SHARE_LIVE = 16'h780;
  localparam logic [15:0] REG_FENCE = 16'h800;
  localparam logic [15:0] REG_SHAPE = 16'h900;
  localparam logic [15:0] REG_CNT_LOAN = 16'hB00;
  localparam logic [15:0] REG_CNT_TAKE = 16'hB40;
  localparam logic [15:0] REG_CNT_RECALL = 16'hB80;
  localparam logic [15:0] REG_WRR_WEIGHT = 16'h1000;

  // Reset values and field masks
  localparam logic [15:0] REFRESH_PERIOD_RESET = 16'd1024;
  localparam logic [19:0] DRAIN_TIME_RESET = 20'd1024;
  localparam logic [23:0] DRAIN_TIMEOUT_RESET = 24'h01_0000;
  localparam logic [31:0] DRAIN_REQ_MASK = 32'h00FF_3F07;
  localparam logic [31:0] ERR_INJECT_MASK = 32'h00FF_FF0F;
  localparam logic [31:0] SHAPE_RESET = 32'h0101_0000;
  localparam share_cfg_t SHARE_RESET = '{enable: 1'b0, guarantee: GUARANTEE_W'(1), shift: '0};

  // SHAPE word: one 32-byte block per output, one word per bucket
  typedef struct packed {
    logic [SHAPE_DEPTH_W-1:0] depth;
    logic [2:0]               reserved_high;
    logic                     enable;
    logic [2:0]               reserved_low;
    logic [SHAPE_RATE_W-1:0]  rate;
  } shape_word_t;

  localparam int unsigned SHAPE_BLOCK_BYTES = 32;

  // Counters in address order
  typedef enum int unsigned {
    CNT_CRC_ERROR,
    CNT_DISABLED_INPUT,
    CNT_DISABLED_OUTPUT,
    CNT_MALFORMED,
    CNT_VIOLATION,
    CNT_FENCE_DROP,
    CNT_ECF_ERROR,
    CNT_EGRESS_OVERFLOW,
    CNT_RAM_SINGLE,
    CNT_RAM_DOUBLE,
    CNT_XCH_SINGLE,
    CNT_XCH_DOUBLE,
    CNT_SLOT_PHASE,
    CNT_MC_EMPTY,
    CNT_CELLS_LOST,
    CNT_DRAIN_ABORT,
    CNT_ARRIVALS,
    CNT_DEPARTURES,
    CNT_CONTEXT_PARITY,
    NUM_COUNTERS
  } counter_e;

  // DRAIN_REQ and DRAIN_STATUS words
  typedef struct packed {
    logic [7:0] reserved_high;
    logic [7:0] value;
    logic [1:0] reserved_port;
    logic [5:0] port;
    logic [4:0] reserved_op;
    logic [2:0] op;
  } drain_req_word_t;

  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [14:0] reserved_high;
    logic        resync_pending;
    logic [7:0]  queued;
    logic [5:0]  reserved_low;
    logic        aborted;
    logic        busy;
  } drain_status_word_t;

  // Table decode. A row or output index is exactly as wide as its table, whose length is
  // a power of two, and the counter table is padded to its index, so no index passes an
  // end. The hit says whether the word lies in the table.
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS);

  // Each decode looks at part of the address only.
  // verilator lint_off UNUSEDSIGNAL

  function automatic logic counter_hit(logic [15:2] a);
    return a[15:8] == REG_COUNTERS[15:8] && 32'(a[7:2]) < 32'(NUM_COUNTERS);
  endfunction

  function automatic logic row_hit(logic [15:2] a, logic [15:0] base);
    return a[15:8] == base[15:8] && 32'(a[7:2]) < NUM_INPUTS;
  endfunction

  function automatic logic uc_limit_hit(logic [15:2] a);
    return a[15:7] == REG_UC_LIMIT[15:7] && 32'(a[6:2]) < NUM_OUTPUTS;
  endfunction

  // A table of one word per local output in a 64-byte block
  function automatic logic output_hit(logic [15:2] a, logic [15:0] base);
    return a[15:6] == base[15:6] && 32'(a[5:2]) < NUM_OUTPUTS;
  endfunction

  function automatic logic pair_hit(logic [15:2] a, logic [15:0] base);
    return a[15:7] == base[15:7] && 32'(a[6:3]) < NUM_OUTPUTS;
  endfunction

  function automatic logic [INPUT_W-1:0] row_index(logic [15:2] a);
    return a[INPUT_W+1:2];
  endfunction

  function automatic logic [OUTPUT_W-1:0] word_output(logic [15:2] a);
    return a[OUTPUT_W+1:2];
  endfunction

  function automatic logic [OUTPUT_W-1:0] pair_output(logic [15:2] a);
    return a[OUTPUT_W+2:3];
  endfunction

  function automatic logic [COUNTER_INDEX_W-1:0] counter_index(logic [15:2] a);
    return a[COUNTER_INDEX_W+1:2];
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Byte merges
  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] result;
    for (int unsigned b = 0; b < 4; b++) begin
      result[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return result;
  endfunction

  function automatic logic [7:0] limit_byte(logic [7:0] old_value, logic [7:0] new_value,
                                            logic strobe);
    if (!strobe) begin
      return old_value;
    end
    return (new_value == '0) ? 8'd1 : new_value;
  endfunction

  // SHARE word: [0] enable, [13:8] guarantee, [17:16] shift
  function automatic logic [31:0] share_word(share_cfg_t cfg);
    logic [31:0] word;
    word = '0;
    word[0] = cfg.enable;
    word[13:8] = 6'(cfg.guarantee);
    word[17:16] = cfg.shift;
    return word;
  endfunction

  // A write merges its strobes first and then clamps the guarantee to 1 to GUARANTEE_MAX.
  // The reserved bits of the merged word are dropped.
  // verilator lint_off UNUSEDSIGNAL
  function automatic share_cfg_t share_store(share_cfg_t old_value, logic [31:0] new_value,
                                             logic [3:0] strobe);
    logic [31:0] word;
    share_cfg_t  cfg;
    word = merge(share_word(old_value), new_value, strobe);
    cfg.enable = word[0];
    cfg.shift = word[17:16];
    if (word[13:8] == '0) begin
      cfg.guarantee = GUARANTEE_W'(1);
    end else if (32'(word[13:8]) > GUARANTEE_MAX) begin
      cfg.guarantee = GUARANTEE_W'(GUARANTEE_MAX);
    end else begin
      cfg.guarantee = GUARANTEE_W'(word[13:8]);
    end
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTER_INC_W = 16;
  localparam int unsigned CELLS_LOST_W = 16;

  // Interrupt bits
  typedef enum int unsigned {
    IRQ_CRC_ERROR,
    IRQ_ECF_ERROR,
    IRQ_VIOLATION,
    IRQ_EGRESS_OVERFLOW,
    IRQ_RAM_DOUBLE,
    IRQ_XCH_DOUBLE,
    IRQ_SLOT_PHASE,
    IRQ_DRAIN_DONE,
    IRQ_DRAIN_ABORT,
    IRQ_CONTEXT_PARITY,
    IRQ_PLANE_DRAINED,
    NUM_IRQS
  } irq_e;

  // verilator lint_on UNUSEDPARAM

endpackage
