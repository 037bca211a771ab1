// Cover points of the chip-level test plan
//
// Every bin below must be hit by the coverage runs. Verilator fills every
// bin of a cross and ignores binsof, so combinations that cannot happen are
// never left to a cross: they are folded into one value with named bins.

typedef enum int {
  REASON_ACCEPT,
  REASON_DISABLED_INPUT,
  REASON_CRC,
  REASON_MALFORMED,
  REASON_DISABLED_OUTPUT,
  REASON_VIOLATION,
  REASON_MC_EMPTY,
  REASON_NOT_GRANTED
} arrival_reason_e;

// Drain requests as software sees them: the operation and its outcome
typedef enum int {
  DRAIN_OP_MODE,
  DRAIN_OP_RESIZE,
  DRAIN_OP_DISABLE,
  DRAIN_OP_ENABLE,
  DRAIN_OP_RESYNC,
  DRAIN_OP_HARDWARE,
  DRAIN_OP_UNKNOWN
} drain_op_e;

typedef enum int {
  OUTCOME_DONE,
  OUTCOME_ABORTED,
  OUTCOME_REFUSED,
  OUTCOME_DIRECT
} drain_outcome_e;

typedef enum int {
  CORNER_LIMIT1_RTT64,
  CORNER_MC_ALL_ONE_BLOCKED,
  CORNER_CRC_BESIDE_MC,
  CORNER_DISABLED_BESIDE_MC,
  CORNER_UC_AREA_FULL,
  CORNER_MC_POOL_EMPTY,
  CORNER_QUEUE_ZERO_ONE_ZERO,
  CORNER_FENCE,
  CORNER_FENCE_RECOVERED
} corner_e;

// Shaping buckets at the sample, at the update and at a commit
typedef enum int {
  SHAPE_HELD_WITH_CELLS,
  SHAPE_SUBPORT_BLOCKS,
  SHAPE_MC_HELD,
  SHAPE_CHARGE_AT_DEPTH,
  SHAPE_CLAMP_CUT,
  SHAPE_FLUSH_HELD,
  SHAPE_ENABLE_COMMIT,
  SHAPE_DISABLE_COMMIT,
  SHAPE_SETTING_COMMIT,
  SHAPE_RATE_ZERO,
  SHAPE_RATE_TOP,
  SHAPE_DEPTH_ZERO,
  SHAPE_SHAPED_SLOT,
  SHAPE_RESET_ENABLED
} shape_event_e;

// Marks checked by the scoreboard with marking on, and commits that change MARK
typedef enum int {
  MARK_UC_CONTENTION,
  MARK_UC_BACKLOG,
  MARK_UC_BOTH,
  MARK_MC_BACKLOG,
  MARK_MC_CONTENTION,
  MARK_CLASS_MASKED,
  MARK_LAST_BLOCKS,
  MARK_THRESHOLD_EQUAL,
  MARK_COMMIT,
  MARK_CLEAR
} mark_event_e;

// Dynamic sharing: the outcomes of a departure, resets and grants with
// loans out, and every path of a recall mark
typedef enum int {
  SHARE_LEND,
  SHARE_TAKE,
  SHARE_NEITHER,
  SHARE_APPLY_WITH_LOANS,
  SHARE_GRANT_WITH_LOANS,
  SHARE_LOOK_MARKS,
  SHARE_MARK_ARRIVAL,
  SHARE_MARK_REVOKE,
  SHARE_MARK_GRANT,
  SHARE_MARK_APPLY,
  SHARE_RECALL_START,
  SHARE_RECALL_DROPPED,
  SHARE_RECALL_GRANT
} share_event_e;

// Rising edges of the slot strobe. An edge out of phase samples its phase
// (1 to 7), so the other kinds start at 8.
typedef enum int {
  STROBE_WAITING = 8,
  STROBE_FIRST_PHASE_0,
  STROBE_FIRST_OTHER_PHASE,
  STROBE_HELD,
  STROBE_TRAIN
} strobe_event_e;

// Plane switch-over: every transition of a left and a drained bit, and the
// paths of the plane tests
typedef enum int {
  PLANE_LEFT_SET_MARKER,
  PLANE_LEFT_CLEAR_IDLE,
  PLANE_LEFT_CLEAR_CELL,
  PLANE_LEFT_CLEAR_OTHER_GROUP,
  PLANE_LEFT_CLEAR_MULTICAST,
  PLANE_LEFT_HELD_CRC,
  PLANE_LEFT_HELD_IGNORED,
  PLANE_LEFT_SET_DISABLED,
  PLANE_DRAINED_RISE,
  PLANE_DRAINED_FALL_LEFT,
  PLANE_DRAINED_HELD_ARRIVAL,
  PLANE_DRAINED_FENCED_EMPTY,
  PLANE_DRAINED_DISABLED_INPUT,
  PLANE_HELD_BY_SHAPER,
  PLANE_HELD_NO_CREDIT,
  PLANE_DRAINED_IN_FLUSH,
  PLANE_DRAINED_IN_DRAIN,
  PLANE_DRAINED_AFTER_STRETCH,
  PLANE_RESET_WITH_LEFT,
  PLANE_IRQ_RISE,
  PLANE_READ_CHECKED
} plane_event_e;

class rdg_coverage;
  covergroup grant_cg with function sample(int round_trip, int limit, bit subport_mode, bit resync);
    round_trip_cp: coverpoint round_trip {
      bins shortest = {2};
      bins short_range = {[3:8]};
      bins middle = {[9:32]};
      bins long_range = {[33:63]};
      bins longest = {64};
    }
    limit_cp: coverpoint limit {
      bins one = {1};
      bins few = {[2:7]};
      bins subport_area = {8};
      bins many = {[9:31]};
      bins port_area = {32};
    }
    mode_cp: coverpoint subport_mode;
    kind_cp: coverpoint resync;
  endgroup

  covergroup departure_cg with function sample(int dest, int cls, int latency, bit subport_mode);
    dest_cp: coverpoint dest {
      bins subport[] = {[0:3]};
      bins multicast = {4};
    }
    class_cp: coverpoint cls { bins classes[] = {[0:7]}; }
    latency_cp: coverpoint latency {
      bins two = {2};
      bins three = {3};
      bins queued = {[4:16]};
      bins long_wait = {[17:$]};
    }
    mode_cp: coverpoint subport_mode;
  endgroup

  // Every value is named, because an enum coverpoint gets the bins of its
  // int range in Verilator
  covergroup arrival_cg with function sample(arrival_reason_e reason, bit multicast);
    reason_cp: coverpoint reason {
      bins accept = {REASON_ACCEPT};
      bins disabled_input = {REASON_DISABLED_INPUT};
      bins crc = {REASON_CRC};
      bins malformed = {REASON_MALFORMED};
      bins disabled_output = {REASON_DISABLED_OUTPUT};
      bins violation = {REASON_VIOLATION};
      bins mc_empty = {REASON_MC_EMPTY};
      bins not_granted = {REASON_NOT_GRANTED};
    }
    type_cp: coverpoint multicast;
  endgroup

  covergroup event_cg with function sample(int kind);
    kind_cp: coverpoint kind {
      bins reset_in_traffic = {0};
      bins strobe_out_of_phase = {1};
      bins egress_blocked = {2};
      bins ingress_revoke = {3};
      bins credit_field_error = {4};
    }
  endgroup

  // Outcomes that cannot happen are left out: an enable and a refused
  // request never run, a resync skips the empty check and so never aborts
  // and always revokes, and a hardware resync is never refused.
  covergroup drain_cg with function sample(int request);
    request_cp: coverpoint request {
      bins mode_done = {DRAIN_OP_MODE * 4 + OUTCOME_DONE};
      bins mode_aborted = {DRAIN_OP_MODE * 4 + OUTCOME_ABORTED};
      bins mode_refused = {DRAIN_OP_MODE * 4 + OUTCOME_REFUSED};
      bins mode_direct = {DRAIN_OP_MODE * 4 + OUTCOME_DIRECT};
      bins resize_done = {DRAIN_OP_RESIZE * 4 + OUTCOME_DONE};
      bins resize_aborted = {DRAIN_OP_RESIZE * 4 + OUTCOME_ABORTED};
      bins resize_refused = {DRAIN_OP_RESIZE * 4 + OUTCOME_REFUSED};
      bins resize_direct = {DRAIN_OP_RESIZE * 4 + OUTCOME_DIRECT};
      bins disable_done = {DRAIN_OP_DISABLE * 4 + OUTCOME_DONE};
      bins disable_aborted = {DRAIN_OP_DISABLE * 4 + OUTCOME_ABORTED};
      bins disable_refused = {DRAIN_OP_DISABLE * 4 + OUTCOME_REFUSED};
      bins disable_direct = {DRAIN_OP_DISABLE * 4 + OUTCOME_DIRECT};
      bins enable_refused = {DRAIN_OP_ENABLE * 4 + OUTCOME_REFUSED};
      bins enable_direct = {DRAIN_OP_ENABLE * 4 + OUTCOME_DIRECT};
      bins resync_done = {DRAIN_OP_RESYNC * 4 + OUTCOME_DONE};
      bins resync_refused = {DRAIN_OP_RESYNC * 4 + OUTCOME_REFUSED};
      bins hardware_done = {DRAIN_OP_HARDWARE * 4 + OUTCOME_DONE};
      bins unknown_refused = {DRAIN_OP_UNKNOWN * 4 + OUTCOME_REFUSED};
    }
  endgroup

  // Decisions of the class scheduler: the class modes of the output, the
  // step that picked, and the minimum of the class picked
  covergroup class_cg with function sample(bit [7:0] modes, int step, int min_bw);
    mix_cp: coverpoint modes {
      bins all_strict = {8'hFF};
      bins all_weighted = {8'h00};
      bins mixed = {[8'h01:8'hFE]};
    }
    step_cp: coverpoint step {
      bins minimum = {1};
      bins strict = {2};
      bins weighted = {3};
    }
    min_cp: coverpoint min_bw {
      bins zero = {0};
      bins between = {[1:254]};
      bins full = {255};
    }
  endgroup

  // Interrupt status bits read back as the model expects them
  covergroup irq_cg with function sample(int cause);
    cause_cp: coverpoint cause {
      bins crc_error = {0};
      bins ecf_error = {1};
      bins violation = {2};
      bins egress_overflow = {3};
      bins ram_double = {4};
      bins xch_double = {5};
      bins slot_phase = {6};
      bins drain_done = {7};
      bins drain_abort = {8};
      bins context_parity = {9};
      bins plane_drained = {10};
    }
  endgroup

  covergroup corner_cg with function sample(int corner);
    corner_cp: coverpoint corner {
      bins limit1_rtt64 = {CORNER_LIMIT1_RTT64};
      bins mc_all_one_blocked = {CORNER_MC_ALL_ONE_BLOCKED};
      bins crc_beside_mc = {CORNER_CRC_BESIDE_MC};
      bins disabled_beside_mc = {CORNER_DISABLED_BESIDE_MC};
      bins uc_area_full = {CORNER_UC_AREA_FULL};
      bins mc_pool_empty = {CORNER_MC_POOL_EMPTY};
      bins queue_zero_one_zero = {CORNER_QUEUE_ZERO_ONE_ZERO};
      bins fence = {CORNER_FENCE};
      bins fence_recovered = {CORNER_FENCE_RECOVERED};
    }
  endgroup

  covergroup shape_cg with function sample(int kind);
    kind_cp: coverpoint kind {
      bins held_with_cells = {SHAPE_HELD_WITH_CELLS};
      bins subport_blocks = {SHAPE_SUBPORT_BLOCKS};
      bins mc_held = {SHAPE_MC_HELD};
      bins charge_at_depth = {SHAPE_CHARGE_AT_DEPTH};
      bins clamp_cut = {SHAPE_CLAMP_CUT};
      bins flush_held = {SHAPE_FLUSH_HELD};
      bins enable_commit = {SHAPE_ENABLE_COMMIT};
      bins disable_commit = {SHAPE_DISABLE_COMMIT};
      bins setting_commit = {SHAPE_SETTING_COMMIT};
      bins rate_zero = {SHAPE_RATE_ZERO};
      bins rate_top = {SHAPE_RATE_TOP};
      bins depth_zero = {SHAPE_DEPTH_ZERO};
      bins shaped_slot = {SHAPE_SHAPED_SLOT};
      bins reset_enabled = {SHAPE_RESET_ENABLED};
    }
  endgroup

  // A cell marked by one or both conditions, a condition met in a class
  // that the mask leaves out, a backlog held back by the last-cell rule,
  // a threshold equal to its measure, and an unmarked cell
  covergroup mark_cg with function sample(int kind);
    kind_cp: coverpoint kind {
      bins uc_contention = {MARK_UC_CONTENTION};
      bins uc_backlog = {MARK_UC_BACKLOG};
      bins uc_both = {MARK_UC_BOTH};
      bins mc_backlog = {MARK_MC_BACKLOG};
      bins mc_contention = {MARK_MC_CONTENTION};
      bins class_masked = {MARK_CLASS_MASKED};
      bins last_blocks = {MARK_LAST_BLOCKS};
      bins threshold_equal = {MARK_THRESHOLD_EQUAL};
      bins commit = {MARK_COMMIT};
      bins clear = {MARK_CLEAR};
    }
  endgroup

  // Edges as the environment drives them: out of phase in phases 1 to 7 and
  // in a waiting clock, the first after reset in phase 0 or in another
  // phase of the free-running counter, a strobe high for eight clocks, and
  // an edge less than eight clocks after an edge out of phase (a train)
  covergroup strobe_cg with function sample(int kind);
    kind_cp: coverpoint kind {
      bins out_of_phase[] = {[1:7]};
      bins waiting = {STROBE_WAITING};
      bins first_phase_0 = {STROBE_FIRST_PHASE_0};
      bins first_other_phase = {STROBE_FIRST_OTHER_PHASE};
      bins held = {STROBE_HELD};
      bins train = {STROBE_TRAIN};
    }
  endgroup

  covergroup share_cg with function sample(int kind);
    kind_cp: coverpoint kind {
      bins lend = {SHARE_LEND};
      bins take = {SHARE_TAKE};
      bins neither = {SHARE_NEITHER};
      bins apply_with_loans = {SHARE_APPLY_WITH_LOANS};
      bins grant_with_loans = {SHARE_GRANT_WITH_LOANS};
      bins look_marks = {SHARE_LOOK_MARKS};
      bins mark_arrival = {SHARE_MARK_ARRIVAL};
      bins mark_revoke = {SHARE_MARK_REVOKE};
      // No bins for a mark cleared by a grant or an apply: every grant and
      // apply at chip level follows a revoke of the same domains, which has
      // cleared the mark already
      bins recall_start = {SHARE_RECALL_START};
      bins recall_dropped = {SHARE_RECALL_DROPPED};
      bins recall_grant = {SHARE_RECALL_GRANT};
    }
  endgroup

  // An enable that arrives in phase 6 or 7 of a slot at whose end the walk
  // has chosen an enable grant at phase 5
  covergroup walk_cg with function sample(int phase);
    phase_cp: coverpoint phase {
      bins phase_6 = {6};
      bins phase_7 = {7};
    }
  endgroup

  covergroup plane_cg with function sample(int kind);
    kind_cp: coverpoint kind {
      bins left_set_marker = {PLANE_LEFT_SET_MARKER};
      bins left_clear_idle = {PLANE_LEFT_CLEAR_IDLE};
      bins left_clear_cell = {PLANE_LEFT_CLEAR_CELL};
      bins left_clear_other_group = {PLANE_LEFT_CLEAR_OTHER_GROUP};
      bins left_clear_multicast = {PLANE_LEFT_CLEAR_MULTICAST};
      bins left_held_crc = {PLANE_LEFT_HELD_CRC};
      bins left_held_ignored = {PLANE_LEFT_HELD_IGNORED};
      bins left_set_disabled = {PLANE_LEFT_SET_DISABLED};
      bins drained_rise = {PLANE_DRAINED_RISE};
      bins drained_fall_left = {PLANE_DRAINED_FALL_LEFT};
      bins drained_held_arrival = {PLANE_DRAINED_HELD_ARRIVAL};
      bins drained_fenced_empty = {PLANE_DRAINED_FENCED_EMPTY};
      bins drained_disabled_input = {PLANE_DRAINED_DISABLED_INPUT};
      bins held_by_shaper = {PLANE_HELD_BY_SHAPER};
      bins held_no_credit = {PLANE_HELD_NO_CREDIT};
      bins drained_in_flush = {PLANE_DRAINED_IN_FLUSH};
      bins drained_in_drain = {PLANE_DRAINED_IN_DRAIN};
      bins drained_after_stretch = {PLANE_DRAINED_AFTER_STRETCH};
      bins reset_with_left = {PLANE_RESET_WITH_LEFT};
      bins irq_rise = {PLANE_IRQ_RISE};
      bins read_checked = {PLANE_READ_CHECKED};
    }
  endgroup

  function new();
    walk_cg = new();
    plane_cg = new();
    share_cg = new();
    strobe_cg = new();
    mark_cg = new();
    grant_cg = new();
    shape_cg = new();
    departure_cg = new();
    arrival_cg = new();
    event_cg = new();
    drain_cg = new();
    class_cg = new();
    irq_cg = new();
    corner_cg = new();
  endfunction

  // Plane events are counted too, so that a run in the simulator can show
  // which bins it reached
  int unsigned plane_hits[plane_event_e];

  function void plane_event(plane_event_e kind);
    plane_cg.sample(kind);
    plane_hits[kind]++;
  endfunction

  function string plane_report();
    string text = "";
    plane_event_e kind = kind.first();
    forever begin
      text = {text, $sformatf(" %s=%0d", kind.name(), plane_hits.exists(kind) ? plane_hits[kind] : 0)};
      if (kind == kind.last()) break;
      kind = kind.next();
    end
    return text;
  endfunction

  function void drain_outcome(int op, int value, bit hardware, drain_outcome_e outcome);
    drain_cg.sample(4 * request_kind(op, value, hardware) + outcome);
  endfunction

  // One clock of the strobe: the edge that the tracker found, the phase of
  // the clock, whether an edge out of phase came less than eight clocks
  // earlier, and how many clocks the strobe has been high. An edge a few
  // clocks after one in phase 0 is not a train, because the phase 0 that it
  // moves would have come anyway.
  function void strobe_clock(strobe_edge_e kind, int phase, bit close, int high_clocks);
    case (kind)
      EDGE_FIRST: strobe_cg.sample(phase == 0 ? STROBE_FIRST_PHASE_0 : STROBE_FIRST_OTHER_PHASE);
      EDGE_OUT_OF_PHASE: strobe_cg.sample(phase < 0 ? STROBE_WAITING : phase);
      default: ;
    endcase
    if (kind != EDGE_NONE && close) strobe_cg.sample(STROBE_TRAIN);
    if (high_clocks == SLOT_CYCLES) strobe_cg.sample(STROBE_HELD);
  endfunction

  function drain_op_e request_kind(int op, int value, bit hardware);
    if (hardware) return DRAIN_OP_HARDWARE;
    case (op)
      DRAIN_MODE: return DRAIN_OP_MODE;
      DRAIN_RESIZE: return DRAIN_OP_RESIZE;
      DRAIN_ENABLE: return value[0] ? DRAIN_OP_ENABLE : DRAIN_OP_DISABLE;
      DRAIN_RESYNC: return DRAIN_OP_RESYNC;
      default: return DRAIN_OP_UNKNOWN;
    endcase
  endfunction
endclass
