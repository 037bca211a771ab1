// Drain sequencer widths and states
package rdg_drain_pkg;

  import rdg_pkg::*;

  localparam int unsigned DRAIN_TIMEOUT_W = 24;
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_QUEUE_DEPTH + 1);
  localparam int unsigned DRAIN_SLOT_W = $clog2(DRAIN_QUEUE_DEPTH);

  // A request is judged when it starts: it changes nothing, applies at once, or drains
  typedef enum logic [1:0] {
    KIND_NOOP   = 2'd0,
    KIND_DIRECT = 2'd1,
    KIND_DRAIN  = 2'd2
  } drain_kind_e;

  // Every state lasts whole slots and changes at a slot boundary
  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_FINISH = 3'd1,
    ST_WAIT   = 3'd2,
    ST_CHECK  = 3'd3,
    ST_HOLD   = 3'd4,
    ST_APPLY  = 3'd5,
    ST_ABORT  = 3'd6,
    ST_GRANT  = 3'd7
  } drain_state_e;

  // Kinds of work that take turns on a free sequencer, in this order
  typedef enum logic [1:0] {
    TURN_QUEUED   = 2'd0,
    TURN_HARDWARE = 2'd1,
    TURN_RECALL   = 2'd2
  } drain_turn_e;

endpackage
