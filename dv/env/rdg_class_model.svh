// Class scheduler of each output and destination, its settings and its share windows

typedef struct {
  int first_slot;
  int predicted[NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int seen[NUM_PORTS][NUM_AREAS][NUM_CLASSES];
} class_window_t;

// One output and destination
class rdg_class_sched;
  bit [NUM_CLASSES-1:0] strict;
  int min_bw[NUM_CLASSES];

  // M, service owed to the minimum in 1/256 of a cell, and V, the value of
  // the weighted round robin
  int owed[NUM_CLASSES];
  int value[NUM_CLASSES];

  function new();
    reset();
  endfunction

  function void reset();
    strict = '1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      min_bw[cls] = 0;
      owed[cls] = 0;
      value[cls] = 0;
    end
  endfunction

  function int weight(int cls);
    return min_bw[cls] + 1;
  endfunction

  // 1 a class behind its minimum, 2 a strict class, 3 the weighted classes
  function int step_of(bit [NUM_CLASSES-1:0] eligible);
    for (int cls = 0; cls < NUM_CLASSES; cls++) if (eligible[cls] && owed[cls] > 0) return 1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) if (eligible[cls] && strict[cls]) return 2;
    return 3;
  endfunction

  function int pick(bit [NUM_CLASSES-1:0] eligible);
    int best = -1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) if (eligible[cls] && owed[cls] > 0) return cls;
    for (int cls = 0; cls < NUM_CLASSES; cls++) if (eligible[cls] && strict[cls]) return cls;
    for (int cls = 0; cls < NUM_CLASSES; cls++)
      if (eligible[cls] && (best < 0 || value[cls] > value[best])) best = cls;
    return best;
  endfunction

  function int clip(int number, int low, int high);
    if (number < low) return low;
    if (number > high) return high;
    return number;
  endfunction

  // The step is taken from the values before the update. After a weighted pick V of every
  // eligible class is clamped to minus the eligible weight sum and the sum plus its own weight.
  function void advance(int cls, bit [NUM_CLASSES-1:0] eligible);
    int weight_sum = 0;
    bit weighted = step_of(eligible) == 3;
    for (int index = 0; index < NUM_CLASSES; index++) if (eligible[index]) weight_sum += weight(index);
    for (int index = 0; index < NUM_CLASSES; index++) begin
      int owed_next = owed[index];
      int value_next = value[index];
      if (eligible[index]) begin
        owed_next += min_bw[index];
        value_next += weight(index);
      end
      if (index == cls) begin
        owed_next -= 256;
        value_next -= weight_sum;
      end
      owed[index] = clip(owed_next, -1024, 1023);
      if (weighted) value[index] = clip(value_next, -4096, 4095);
      if (weighted && eligible[index]) value[index] = clip(value[index], -weight_sum, weight_sum + weight(index));
    end
  endfunction
endclass

// Crosspoint round robin of one output, destination and class. A corrupt
// context has a field with bad parity.
class rdg_xp_context;
  int start_row;
  bit valid;
  int current[NUM_INPUTS];
  int pointer;
  bit corrupt;

  // eligible rows and weights of the last decision, for the bound
  int last_rows[$];
  int last_weights[$];

  function new(int dest, int cls);
    start_row = (NUM_INPUTS * (4 * cls + dest) / 32) % NUM_INPUTS;
    for (int row = 0; row < NUM_INPUTS; row++) current[row] = 0;
    invalidate();
  endfunction

  // A clear also starts the count of the bound again
  function void invalidate();
    valid = 0;
    pointer = start_row;
    corrupt = 0;
    last_rows.delete();
    last_weights.delete();
  endfunction

  // A context that is not valid, or whose read fails its parity, counts as
  // zeros
  function int value_of(int row);
    return valid && !corrupt ? current[row] : 0;
  endfunction

  function bit parity_read();
    return valid && corrupt;
  endfunction

  // Largest key v + w, ties to the first row from the start row; after a
  // parity error the first eligible row from the pointer
  function int pick(bit eligible[NUM_INPUTS], int weight[NUM_INPUTS]);
    int best_row = -1;
    int best;
    for (int offset = 0; offset < NUM_INPUTS; offset++) begin
      int row = ((parity_read() ? pointer : start_row) + offset) % NUM_INPUTS;
      if (!eligible[row]) continue;
      if (parity_read()) return row;
      if (best_row < 0 || value_of(row) + weight[row] > best) begin
        best = value_of(row) + weight[row];
        best_row = row;
      end
    end
    return best_row;
  endfunction

  // Write back after the decision that served row; 1 when the read failed
  // its parity, whose winner came from the pointer and pays as any other
  function bit advance(int row, bit eligible[NUM_INPUTS], int weight[NUM_INPUTS]);
    int weight_sum = 0;
    int next[NUM_INPUTS];
    bit parity = parity_read();
    if (parity) pointer = (row + 1) % NUM_INPUTS;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      next[index] = value_of(index);
      if (!eligible[index]) continue;
      next[index] += weight[index];
      weight_sum += weight[index];
    end
    next[row] -= weight_sum;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (eligible[index] && next[index] > weight_sum) next[index] = weight_sum;
      if (eligible[index] && next[index] < -weight_sum) next[index] = -weight_sum;
      current[index] = next[index];
    end
    valid = 1;
    corrupt = 0;
    return parity;
  endfunction

  // The eligible set or a weight of it changed since the last decision, or
  // the context was cleared since
  function bit set_changed(int rows[$], int weight[NUM_INPUTS]);
    bit changed = rows.size() != last_rows.size() || !valid;
    if (!changed)
      foreach (rows[position])
        if (rows[position] != last_rows[position] || weight[rows[position]] != last_weights[position]) changed = 1;
    last_rows.delete();
    last_weights.delete();
    foreach (rows[position]) begin
      last_rows.push_back(rows[position]);
      last_weights.push_back(weight[rows[position]]);
    end
    return changed;
  endfunction
endclass

// Settings of every output, shadow and live, and the schedulers
class rdg_class_model;
  rdg_class_sched sched[NUM_PORTS][NUM_AREAS];
  bit [NUM_CLASSES-1:0] shadow_mode[NUM_PORTS];
  int shadow_min_bw[NUM_PORTS][NUM_CLASSES];
  bit [NUM_CLASSES-1:0] live_mode[NUM_PORTS];
  int live_min_bw[NUM_PORTS][NUM_CLASSES];
  int commit_slot[NUM_GROUPS];
  int core_slot;
  int trace_port = -1;

  // share windows
  int measure_start = -1;
  int measure_end = -1;
  int window_slots;
  class_window_t windows[$];
  int predicted_total[NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int seen_total[NUM_PORTS][NUM_AREAS][NUM_CLASSES];

  // decisions by the step that made them, over the whole run
  int step_count[4];

  // crosspoint round robin, the last settings seen of each output, and the
  // ERR_INJECT of the arbiter context memory
  rdg_xp_context contexts[NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int xp_peak;
  bit output_mode[NUM_PORTS];
  bit output_enabled[NUM_PORTS];
  bit inject_armed[NUM_PORTS];
  int inject_from[NUM_PORTS];
  int inject_bit[NUM_PORTS];
  int inject_done_slot[NUM_PORTS];
  int parity_errors;

  // service of each queue: departures in the measured slots, and the
  // decisions of its destination and class that passed it over while it
  // was eligible
  int row_seen[NUM_PORTS][NUM_AREAS][NUM_CLASSES][NUM_INPUTS];
  int passed_over[NUM_PORTS][NUM_AREAS][NUM_CLASSES][NUM_INPUTS];
  int passed_peak;
  int passed_peak_bound;
  string passed_peak_where = "";
  int bound_errors;
  bit bound_stated = 1;
  // the same wait counted across changes of the eligible set, and how many
  // decisions started the bound's count again
  int waited[NUM_PORTS][NUM_AREAS][NUM_CLASSES][NUM_INPUTS];
  int waited_peak;
  string waited_peak_where = "";
  int decisions_seen;
  int decisions_restarted;

  function new();
    for (int port = 0; port < NUM_PORTS; port++)
      for (int dest = 0; dest < NUM_AREAS; dest++) begin
        sched[port][dest] = new();
        for (int cls = 0; cls < NUM_CLASSES; cls++) contexts[port][dest][cls] = new(dest, cls);
      end
    void'($value$plusargs("class_trace=%d", trace_port));
    reset();
  endfunction

  function void reset();
    for (int group = 0; group < NUM_GROUPS; group++) commit_slot[group] = -1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      shadow_mode[port] = '1;
      live_mode[port] = '1;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        shadow_min_bw[port][cls] = 0;
        live_min_bw[port][cls] = 0;
      end
      for (int dest = 0; dest < NUM_AREAS; dest++) sched[port][dest].reset();
    end
    reset_rows();
  endfunction

  function void reset_rows();
    foreach (contexts[port, dest, cls]) begin
      contexts[port][dest][cls].invalidate();
    end
    foreach (passed_over[port, dest, cls, row]) begin
      passed_over[port][dest][cls][row] = 0;
      waited[port][dest][cls][row] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      output_mode[port] = 0;
      output_enabled[port] = 0;
      inject_armed[port] = 0;
      inject_done_slot[port] = -1;
    end
  endfunction

  // A sub-port mode or enable change of an output makes its contexts not
  // valid from the slot in which it applies
  function void output_settings(int port, bit subport_mode, bit enabled);
    if (subport_mode != output_mode[port] || enabled != output_enabled[port])
      for (int dest = 0; dest < NUM_AREAS; dest++)
        for (int cls = 0; cls < NUM_CLASSES; cls++) contexts[port][dest][cls].invalidate();
    output_mode[port] = subport_mode;
    output_enabled[port] = enabled;
  endfunction

  // ERR_INJECT with [3] written in phase 0 to 4 of slot t reaches the
  // context write of the first decision of the output from slot t, and in
  // phase 5 to 7 from slot t + 1
  function void arm_injection(int port, int bit_number, int slot, int phase);
    inject_armed[port] = 1;
    inject_from[port] = phase < 5 ? slot : slot + 1;
    inject_bit[port] = bit_number;
    inject_done_slot[port] = -1;
  endfunction

  function int context_word_bits();
    int field_bits = 1;
    while ((1 << (field_bits - 1)) <= NUM_INPUTS * 255) field_bits++;
    return (NUM_INPUTS / 4) * (4 * field_bits + 1);
  endfunction

  // A COMMIT moves the shadows of its instance to the live copies, and M of a class whose
  // mode or minimum changes is cut to at most zero
  function void start_slot(int slot);
    core_slot = slot;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (commit_slot[group] < 0 || slot < commit_slot[group]) continue;
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (shadow_mode[port][cls] == live_mode[port][cls] && shadow_min_bw[port][cls] == live_min_bw[port][cls])
            continue;
          for (int dest = 0; dest < NUM_AREAS; dest++)
            if (sched[port][dest].owed[cls] > 0) sched[port][dest].owed[cls] = 0;
        end
        live_mode[port] = shadow_mode[port];
        for (int cls = 0; cls < NUM_CLASSES; cls++) live_min_bw[port][cls] = shadow_min_bw[port][cls];
        for (int dest = 0; dest < NUM_AREAS; dest++) begin
          sched[port][dest].strict = live_mode[port];
          for (int cls = 0; cls < NUM_CLASSES; cls++) sched[port][dest].min_bw[cls] = live_min_bw[port][cls];
        end
      end
      commit_slot[group] = -1;
    end
    if (window_slots > 0 && slot >= measure_start && slot < measure_end && (slot - measure_start) % window_slots == 0) begin
      class_window_t window;
      window.first_slot = slot;
      foreach (window.predicted[port, dest, cls]) begin
        window.predicted[port][dest][cls] = 0;
        window.seen[port][dest][cls] = 0;
      end
      windows.push_back(window);
    end
  endfunction

  function bit measuring();
    return window_slots > 0 && core_slot >= measure_start && core_slot < measure_end && windows.size() > 0;
  endfunction

  function int pick(int port, int dest, bit [NUM_CLASSES-1:0] eligible);
    int cls = sched[port][dest].pick(eligible);
    if (cls >= 0 && measuring()) begin
      predicted_total[port][dest][cls]++;
      windows[windows.size() - 1].predicted[port][dest][cls]++;
    end
    return cls;
  endfunction

  // The state moves by the class that departed, predicted or not
  function void advance(int port, int dest, int cls, bit [NUM_CLASSES-1:0] eligible);
    if (port == trace_port) trace(port, dest, cls, eligible);
    step_count[sched[port][dest].step_of(eligible)]++;
    sched[port][dest].advance(cls, eligible);
    if (measuring()) begin
      seen_total[port][dest][cls]++;
      windows[windows.size() - 1].seen[port][dest][cls]++;
    end
  endfunction

  function void trace(int port, int dest, int cls, bit [NUM_CLASSES-1:0] eligible);
    rdg_class_sched state = sched[port][dest];
    string line = "";
    for (int index = 0; index < NUM_CLASSES; index++)
      line = {line, $sformatf(" %0d:%s%0d/%0d", index, eligible[index] ? "e" : "-", state.owed[index], state.value[index])};
    tb_info($sformatf("class trace port %0d destination %0d slot %0d: modes %b, step %0d picks %0d, departed %0d, M/V%s",
                      port, dest, core_slot, state.strict, state.step_of(eligible), state.pick(eligible), cls, line));
  endfunction

  function void measure(int start, int stop, int length);
    measure_start = start;
    measure_end = stop;
    window_slots = length;
    windows.delete();
    foreach (seen_total[port, dest, cls]) begin
      seen_total[port][dest][cls] = 0;
      predicted_total[port][dest][cls] = 0;
    end
    foreach (row_seen[port, dest, cls, row]) row_seen[port][dest][cls][row] = 0;
  endfunction

  function void eligible_mask(int rows[$], output bit eligible[NUM_INPUTS]);
    for (int row = 0; row < NUM_INPUTS; row++) eligible[row] = 0;
    foreach (rows[position]) eligible[rows[position]] = 1;
  endfunction

  // Crosspoint pick among the eligible rows of the decided class
  function int pick_row(int port, int dest, int cls, int rows[$], int weight[NUM_INPUTS]);
    bit eligible[NUM_INPUTS];
    eligible_mask(rows, eligible);
    return contexts[port][dest][cls].pick(eligible, weight);
  endfunction

  // The context of the decision moves by the row that departed, and an
  // injection that is armed corrupts its write. Returns 1 on a parity error.
  function bit advance_rows(int port, int dest, int cls, int row, int rows[$], int weight[NUM_INPUTS]);
    rdg_xp_context state = contexts[port][dest][cls];
    bit eligible[NUM_INPUTS];
    bit parity;
    eligible_mask(rows, eligible);
    if (!eligible[row]) tb_error($sformatf("port %0d destination %0d class %0d: row %0d departed while not eligible",
                                          port, dest, cls, row));
    parity = state.parity_read();
    note_service(port, dest, cls, row, rows, weight, parity);
    void'(state.advance(row, eligible, weight));
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (state.current[index] > xp_peak) xp_peak = state.current[index];
      if (-state.current[index] > xp_peak) xp_peak = -state.current[index];
    end
    if (parity) begin
      parity_errors++;
      tb_info($sformatf("port %0d destination %0d class %0d: context parity error, fallback pick row %0d", port, dest,
                        cls, row));
    end
    if (inject_armed[port] && core_slot >= inject_from[port]) begin
      inject_armed[port] = 0;
      inject_done_slot[port] = core_slot;
      if (inject_bit[port] < context_word_bits()) state.corrupt = 1;
      tb_info($sformatf("port %0d: context write of destination %0d class %0d takes the injected bit %0d%s", port,
                        dest, cls, inject_bit[port], state.corrupt ? "" : ", beyond the word"));
    end
    return parity;
  endfunction

  // Decisions of its context that an eligible row can lose in a row while
  // the eligible set and its weights stay the same
  function int service_bound(int row, int rows[$], int weight[NUM_INPUTS]);
    int weight_sum = 0;
    foreach (rows[position]) weight_sum += weight[rows[position]];
    return (weight_sum + weight[row] - 1) / weight[row] + (2 * (rows.size() - 1) * weight_sum) / weight[row];
  endfunction

  // The served row's wait ends, and every other eligible row waited one
  // more decision. A row that is not eligible has no wait. A new eligible
  // set, a new weight in it, a clear of the context or a parity error
  // starts every count again, the decision itself counting as the first.
  function void note_service(int port, int dest, int cls, int row, int rows[$], int weight[NUM_INPUTS], bit parity);
    bit eligible[NUM_INPUTS];
    bit restart = contexts[port][dest][cls].set_changed(rows, weight) || parity;
    eligible_mask(rows, eligible);
    if (measuring()) row_seen[port][dest][cls][row]++;
    decisions_seen++;
    if (restart) decisions_restarted++;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (!eligible[index] || index == row) begin
        waited[port][dest][cls][index] = 0;
        continue;
      end
      waited[port][dest][cls][index]++;
      if (waited[port][dest][cls][index] > waited_peak) begin
        waited_peak = waited[port][dest][cls][index];
        waited_peak_where = $sformatf("port %0d destination %0d class %0d row %0d in slot %0d", port, dest, cls,
                                      index, core_slot);
      end
    end
    for (int index = 0; index < NUM_INPUTS; index++) begin
      int bound;
      if (!eligible[index] || index == row || restart) passed_over[port][dest][cls][index] = 0;
      if (!eligible[index] || index == row) continue;
      passed_over[port][dest][cls][index]++;
      bound = service_bound(index, rows, weight);
      if (passed_over[port][dest][cls][index] > passed_peak) begin
        passed_peak = passed_over[port][dest][cls][index];
        passed_peak_bound = bound;
        passed_peak_where = $sformatf("port %0d destination %0d class %0d row %0d in slot %0d", port, dest, cls,
                                      index, core_slot);
      end
      if (passed_over[port][dest][cls][index] == bound + 1) begin
        bound_errors++;
        tb_error($sformatf("port %0d destination %0d class %0d: row %0d eligible and passed over by %0d decisions, bound %0d",
                           port, dest, cls, index, passed_over[port][dest][cls][index], bound));
      end
    end
  endfunction

  // Shares of a destination whose classes with a depth never run empty.
  // With a strict class among them, the lowest strict class takes what the
  // minimums of the others leave. Otherwise the weighted round robin splits
  // the decisions in proportion to w, and a class whose part of that falls
  // short of its minimum is held at the minimum while the others share the
  // rest.
  function void saturated_shares(bit [NUM_CLASSES-1:0] strict, int min_bw[NUM_CLASSES], int depth[NUM_CLASSES],
                                 output real share[NUM_CLASSES]);
    int first_strict = -1;
    int minimum_sum = 0;
    bit held[NUM_CLASSES];
    bit changed;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      share[cls] = 0.0;
      held[cls] = 0;
      if (depth[cls] == 0) continue;
      minimum_sum += min_bw[cls];
      if (strict[cls] && first_strict < 0) first_strict = cls;
    end
    if (minimum_sum > 256) $fatal(1, "minimums of %0d over 256 have no share rule here", minimum_sum);
    if (first_strict >= 0) begin
      share[first_strict] = 1.0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (depth[cls] == 0 || cls == first_strict) continue;
        share[cls] = min_bw[cls] / 256.0;
        share[first_strict] -= share[cls];
      end
      return;
    end
    do begin
      real free_share = 1.0;
      int free_weight = 0;
      changed = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (depth[cls] == 0) continue;
        if (held[cls]) free_share -= min_bw[cls] / 256.0;
        else free_weight += min_bw[cls] + 1;
      end
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (depth[cls] == 0) continue;
        if (held[cls]) share[cls] = min_bw[cls] / 256.0;
        else share[cls] = free_share * (min_bw[cls] + 1) / free_weight;
        if (!held[cls] && share[cls] < min_bw[cls] / 256.0) begin
          held[cls] = 1;
          changed = 1;
        end
      end
    end while (changed);
  endfunction
endclass

typedef class rdg_mark_regs;

// Class registers of the four instances, written through their shadows
class rdg_class_regs;
  rdg_apb apb;
  rdg_class_model classes;
  rdg_mark_regs committer;

  function new(rdg_apb apb, rdg_class_model classes, rdg_mark_regs committer = null);
    this.apb = apb;
    this.classes = classes;
    this.committer = committer;
  endfunction

  task write_output(int port, bit [NUM_CLASSES-1:0] mode, int min_bw[NUM_CLASSES]);
    int group = port / NUM_OUTPUTS;
    int output_index = port % NUM_OUTPUTS;
    logic [31:0] low = '0;
    logic [31:0] high = '0;
    for (int cls = 0; cls < 4; cls++) begin
      low[8*cls +: 8] = 8'(min_bw[cls]);
      high[8*cls +: 8] = 8'(min_bw[cls + 4]);
    end
    apb.write(group, REG_CLASS_MODE + 16 * output_index, 32'(mode));
    apb.write(group, REG_CLASS_MIN_BW + 16 * output_index, low);
    apb.write(group, REG_CLASS_MIN_BW + 16 * output_index + 4, high);
    classes.shadow_mode[port] = mode;
    for (int cls = 0; cls < NUM_CLASSES; cls++) classes.shadow_min_bw[port][cls] = min_bw[cls] & 255;
  endtask

  // Strict and weighted classes mixed on every output, with minimum shares
  // that add up to at most 3/4 of the service
  task write_mix(longint unsigned seed);
    rdg_rand rng = new(seed);
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit [NUM_CLASSES-1:0] mode;
      int min_bw[NUM_CLASSES];
      do mode = NUM_CLASSES'(rng.next()); while (mode == '0 || mode == '1);
      for (int cls = 0; cls < NUM_CLASSES; cls++) min_bw[cls] = rng.chance(250000) ? 0 : rng.range(1, 24);
      write_output(port, mode, min_bw);
    end
    commit();
  endtask

  // One COMMIT per instance, which moves the marking and shaping shadows too
  task commit();
    int live_slot[NUM_GROUPS];
    if (committer == null) begin
      tb_error("class registers without the environment's marking registers, so no COMMIT is written");
      return;
    end
    committer.commit_at('1, live_slot);
  endtask
endclass
