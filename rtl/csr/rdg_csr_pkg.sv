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

  // Tables
  localparam logic [15:0] REG_COUNTERS = 16'h100;
  localparam logic [15:0] REG_CNT_CRC_INPUT = 16'h200;
  localparam logic [15:0] REG_MC_AREA = 16'h300;
  localparam logic [15:0] REG_MC_LIMIT = 16'h400;
  localparam logic [15:0] REG_UC_LIMIT = 16'h500;
  localparam logic [15:0] REG_EG_LIMIT = 16'h580;
  localparam logic [15:0] REG_CLASS = 16'h600;
  localparam logic [15:0] REG_FENCE = 16'h800;
  localparam logic [15:0] REG_WRR_WEIGHT = 16'h1000;

  // Reset values and field masks
  localparam logic [15:0] REFRESH_PERIOD_RESET = 16'd1024;
  localparam logic [19:0] DRAIN_TIME_RESET = 20'd1024;
  localparam logic [23:0] DRAIN_TIMEOUT_RESET = 24'h01_0000;
  localparam logic [31:0] DRAIN_REQ_MASK = 32'h00FF_3F07;
  localparam logic [31:0] ERR_INJECT_MASK = 32'h00FF_FF07;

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
    NUM_COUNTERS
  } counter_e;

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
    NUM_IRQS
  } irq_e;

  // verilator lint_on UNUSEDPARAM

endpackage
