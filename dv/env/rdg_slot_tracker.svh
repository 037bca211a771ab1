// Phase counter of the instances, followed clock by clock from the strobe

typedef enum {EDGE_NONE, EDGE_FIRST, EDGE_IN_PHASE, EDGE_OUT_OF_PHASE} strobe_edge_e;

class rdg_slot_tracker;
  // phase of the current clock, -1 in a waiting clock
  int phase = SLOT_CYCLES - 1;
  // clocks since the last rising edge while its phase 0 is still to come, else -1
  int edge_age = -1;
  bit level;
  bit aligning = 1;

  // The clock after one in the given phase, with no rising edge in between.
  // A pending edge turns phase 0 into waiting clocks until it is eight
  // clocks old, and then phase 0 comes whatever the phase before.
  static function void advance(ref int phase, ref int edge_age);
    if (edge_age >= 0) edge_age++;
    if (edge_age == SLOT_CYCLES) begin
      phase = 0;
      edge_age = -1;
    end else if (phase >= 0 && phase < SLOT_CYCLES - 1) begin
      phase++;
    end else if (edge_age >= 0) begin
      phase = -1;
    end else begin
      phase = 0;
    end
  endfunction

  // Phase of the next clock; the first clock after reset is phase 0
  function int next_clock(bit restart);
    if (restart) begin
      phase = 0;
      edge_age = -1;
      level = 1'b0;
      aligning = 1;
    end else begin
      advance(phase, edge_age);
    end
    return phase;
  endfunction

  // Strobe of the current clock, with the reset as the instance sees it at
  // the end of the clock
  function strobe_edge_e sample(bit strobe, bit in_reset);
    strobe_edge_e kind = EDGE_NONE;
    if (in_reset) begin
      level = 1'b0;
      edge_age = -1;
      aligning = 1;
      return EDGE_NONE;
    end
    if (strobe && !level) begin
      if (aligning) kind = EDGE_FIRST;
      else if (phase == 0) kind = EDGE_IN_PHASE;
      else kind = EDGE_OUT_OF_PHASE;
      aligning = 0;
      edge_age = 0;
    end
    level = strobe;
    return kind;
  endfunction

  // Clocks from the current one to the next in the wanted phase (-1 for a
  // waiting clock) with no further edge, or -1 when none comes. A reset
  // release release_ahead clocks on restarts the counter there.
  function int clocks_to(int wanted, int release_ahead = -1);
    int next_phase = phase;
    int age = edge_age;
    for (int ahead = 1; ahead <= 2 * SLOT_CYCLES; ahead++) begin
      if (ahead == release_ahead) begin
        next_phase = 0;
        age = -1;
      end else begin
        advance(next_phase, age);
      end
      if (next_phase == wanted) return ahead;
    end
    return -1;
  endfunction
endclass
