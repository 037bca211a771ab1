// Multicast address manager sizes, phases and departure record
package rdg_mcam_pkg;

  import rdg_pkg::*;

  localparam int unsigned MC_ADDR_W = (MC_AREA_MAX > 1) ? $clog2(MC_AREA_MAX) : 1;
  localparam int unsigned MC_COUNT_W = $clog2(MC_AREA_MAX + 1);

  // Phases of the pool
  localparam int unsigned PH_RELEASE = 4;
  localparam int unsigned PH_FREE_GROUPS = 5;
  localparam int unsigned PH_FREE_SCAN = 6;
  localparam int unsigned PH_REINIT = 3;
  localparam int unsigned PH_BACKLOG_SELECT = 5;
  localparam int unsigned PH_BACKLOG_COMPARE = 6;

  // The RTL compares every backlog count with its bits in builds of up to this many bits
  // (the formal, chip-test and layout sizes)
  localparam int unsigned COUNT_CHECK_BITS = 4096;

  // The free-address search looks at groups of 16 addresses first
  localparam int unsigned FREE_GROUP_W = (MC_AREA_MAX < 16) ? MC_AREA_MAX : 16;
  localparam int unsigned FREE_GROUPS = MC_AREA_MAX / FREE_GROUP_W;
  localparam int unsigned FREE_GROUP_ADDR_W = (FREE_GROUP_W > 1) ? $clog2(FREE_GROUP_W) : 1;
  localparam int unsigned FREE_GROUP_SEL_W = (FREE_GROUPS > 1) ? $clog2(FREE_GROUPS) : 1;

  // Multicast departure of one output, as the pool sees it
  typedef struct packed {
    logic                 valid;
    logic [INPUT_W-1:0]   row;
    logic [MC_ADDR_W-1:0] addr;
  } mc_departure_t;

endpackage
