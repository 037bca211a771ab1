// Chip-level tests of congestion marking under drains, fences, commits,
// strobes out of phase and resets, chosen by +test=NAME

package rdg_mark_drain_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  // Marks and departures up to and including the decisions of one slot
  typedef struct {
    int model[NUM_PORTS];
    int pins[NUM_PORTS];
    int departed[NUM_PORTS];
  } tally_t;

  class rdg_mark_drain_test extends rdg_mc_test_pkg::rdg_mc_test;
    string figures[$];
    tally_t tally[int];
    int last_tallied = -1;

    // line card marks counted since the last reset
    int pins_base[NUM_PORTS];

    // Marks that the scoreboard leaves unchecked on an output whose
    // schedule is followed loosely, checked here for cells of one known
    // type and class
    bit loose_check[NUM_PORTS];
    bit loose_multicast[NUM_PORTS];
    int loose_class[NUM_PORTS];
    int loose_predicted[NUM_PORTS];
    int loose_checked;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      rng = new(seed * 17 + 5);
    endfunction

    function void figure(string text);
      figures.push_back(text);
    endfunction

    function void measure();
      super.measure();
      foreach (figures[index]) $display("FIGURE %s: %s", name, figures[index]);
    endfunction

    // Marks as CNT_MARKED must count them: the model's prediction for every
    // header it checks
    function int model_marked(int port);
      return env.model.marks.cnt_marked[port];
    endfunction

    function int pins_marked(int port);
      return env.egress[port].marks_received - pins_base[port];
    endfunction

    // Registers
    function logic [31:0] mark_word(int mask, int contention, int uc_backlog, int mc_backlog);
      return {8'(mc_backlog), 8'(uc_backlog), 8'(contention), 8'(mask)};
    endfunction

    task write_mark(int port, logic [31:0] word);
      logic [31:0] data;
      int group = port / NUM_OUTPUTS;
      int offset = REG_MARK + 4 * (port % NUM_OUTPUTS);
      env.mark_regs.write(port, word);
      env.apb.read(group, offset, data);
      if (data !== word)
        tb_error($sformatf("instance %0d MARK[%0d] reads %h after a write of %h", group, port % NUM_OUTPUTS, data, word));
    endtask

    task set_mark(int port, int mask, int contention, int uc_backlog, int mc_backlog);
      write_mark(port, mark_word(mask, contention, uc_backlog, mc_backlog));
    endtask

    // The COMMIT moves the class and shaping settings too
    task commit_marks(bit [NUM_GROUPS-1:0] groups, output int live_slot[NUM_GROUPS]);
      env.mark_regs.commit_at(groups, live_slot);
    endtask

    // A COMMIT that the test writes itself
    function void note_commit(int group, int live_slot);
      env.model.marks.commit_slot[group] = live_slot;
      env.model.shape.commit_slot[group] = live_slot;
      env.model.classes.commit_slot[group] = live_slot;
    endfunction

    task commit_all_marks();
      int live_slot[NUM_GROUPS];
      commit_marks('1, live_slot);
    endtask

    // Every MARK reads its shadow, and every CNT_MARKED the model's count
    // and the line cards' count; read while no cell is queued
    task check_marks(string when);
      logic [31:0] data;
      int total = 0;
      env.mark_regs.check_shadows(when);
      for (int port = 0; port < NUM_PORTS; port++) begin
        int group = port / NUM_OUTPUTS;
        env.apb.read(group, REG_CNT_MARKED + 4 * (port % NUM_OUTPUTS), data);
        total += data;
        if (data !== 32'(model_marked(port)))
          tb_error($sformatf("instance %0d CNT_MARKED[%0d] reads %0d %s, the model counts %0d", group,
                             port % NUM_OUTPUTS, data, when, model_marked(port)));
        if (pins_marked(port) != model_marked(port))
          tb_error($sformatf("port %0d: the line card saw %0d marked headers %s, the model counts %0d", port,
                             pins_marked(port), when, model_marked(port)));
      end
      figure($sformatf("CNT_MARKED over all outputs %s: %0d; the scoreboard checked %0d marks, left %0d to the test",
                       when, total, env.model.marks.checked, env.model.marks.unchecked));
      if (loose_checked > 0) figure($sformatf("%0d marks checked by the test where the schedule is followed loosely",
                                              loose_checked));
      figure({"marking cover points not hit:", env.model.marks.kinds_missing()});
    endtask

    // Tally
    // At phase 7 of slot s the model has taken in the decisions of slot
    // s - 1, and the line cards the headers that carried them.
    task watch();
      forever begin
        tally_t entry;
        @(posedge env.vif.clk);
        if (env.phase != 7 || env.slot - 1 == last_tallied) continue;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (loose_check[port]) check_loose(port, entry);
          entry.model[port] = loose_check[port] ? loose_predicted[port] : model_marked(port);
          entry.pins[port] = pins_marked(port);
          entry.departed[port] = env.model.delivered_port[port];
        end
        last_tallied = env.slot - 1;
        tally[last_tallied] = entry;
      end
    endtask

    // The measures of the slot's departure are still in the model at
    // phase 7, and its header reached the line card in phase 3
    function void check_loose(int port, tally_t entry);
      tally_t prior = tally_at(env.slot - 2);
      mark_measure_t measure = env.model.mark_measure[port];
      bit contended, backlogged, expected, seen;
      if (env.model.delivered_port[port] == prior.departed[port]) return;
      if (!measure.valid) begin
        tb_error($sformatf("port %0d: a departure of slot %0d without measures", port, env.slot - 1));
        return;
      end
      expected = env.model.marks.predict(port, loose_multicast[port], loose_class[port], measure, contended, backlogged);
      seen = pins_marked(port) != prior.pins[port];
      loose_checked++;
      if (expected) loose_predicted[port]++;
      if (seen != expected)
        tb_error($sformatf("port %0d: the header of the decision of slot %0d has mark %0d, expected %0d (contention %0d, backlog %0d%s; MARK %h)",
                           port, env.slot - 1, seen, expected, measure.contention, measure.backlog,
                           measure.last ? ", last" : "", env.model.marks.live[port]));
    endfunction

    function void start_loose_check(int port, bit multicast, int cls);
      tally_t now = tally_at(env.slot);
      loose_check[port] = 1;
      loose_multicast[port] = multicast;
      loose_class[port] = cls;
      loose_predicted[port] = now.model[port];
    endfunction

    // The tally of the nearest slot at or before the given one; a slot cut
    // short by a reset release has no phase 7
    function tally_t tally_at(int slot);
      tally_t empty;
      int key = slot;
      if (tally.exists(key)) return tally[key];
      if (tally.prev(key)) return tally[key];
      foreach (empty.model[port]) begin
        empty.model[port] = 0;
        empty.pins[port] = 0;
        empty.departed[port] = 0;
      end
      return empty;
    endfunction

    // Decisions of slots first to last
    function int model_marks_in(int port, int first, int last);
      tally_t from = tally_at(first - 1);
      tally_t to = tally_at(last);
      return to.model[port] - from.model[port];
    endfunction

    function int pin_marks_in(int port, int first, int last);
      tally_t from = tally_at(first - 1);
      tally_t to = tally_at(last);
      return to.pins[port] - from.pins[port];
    endfunction

    function int departures_in(int port, int first, int last);
      tally_t from = tally_at(first - 1);
      tally_t to = tally_at(last);
      return to.departed[port] - from.departed[port];
    endfunction

    // Marks of one window, from the model and at the pins
    function int window_marks(int port, int first, int last, string what);
      int marks = model_marks_in(port, first, last);
      int pins = pin_marks_in(port, first, last);
      int departures = departures_in(port, first, last);
      figure($sformatf("%s: port %0d, decisions of slots %0d to %0d: %0d departures, %0d marked (line card %0d)", what,
                       port, first, last, departures, marks, pins));
      if (pins != marks)
        tb_error($sformatf("port %0d: %0d marked headers in slots %0d to %0d at the line card, the model %0d", port, pins,
                           first, last, marks));
      return marks;
    endfunction

    function void expect_marks(int port, int first, int last, string what);
      if (window_marks(port, first, last, what) == 0)
        tb_error($sformatf("port %0d: no cell marked in slots %0d to %0d (%s)", port, first, last, what));
    endfunction

    function void expect_no_marks(int port, int first, int last, string what);
      int marks = window_marks(port, first, last, what);
      if (marks != 0)
        tb_error($sformatf("port %0d: %0d cells marked in slots %0d to %0d (%s), none expected", port, marks, first, last,
                           what));
      if (departures_in(port, first, last) == 0)
        tb_error($sformatf("port %0d: no departure in slots %0d to %0d (%s), so the absence of marks shows nothing", port,
                           first, last, what));
    endfunction

    // Slot of a running drain's step, once the model has reached it
    task wait_apply(int group, int started_before, output int check_slot, output int apply_slot);
      rdg_drain_model drain = env.model.drains[group];
      int start = env.slot;
      wait_running(group, started_before);
      check_slot = drain.check_start;
      while (drain.running && drain.step != STEP_APPLY && drain.step != STEP_HOLD && drain.step != STEP_GRANT &&
             env.slot - start < drain_wait)
        env.wait_slots(1);
      apply_slot = drain.apply_slot;
      if (!drain.running || drain.aborted || drain.direct)
        tb_error($sformatf("instance %0d: the drain did not reach its apply step", group));
    endtask

    // Tests
    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
        feed();
        watch();
      join_none
      case (name)
        "mark_mc_slow_output": test_mc_slow_output();
        "mark_mode_change": test_mode_change();
        "mark_resize": test_resize();
        "mark_disable_flush_mc": test_disable_flush();
        "mark_fence_reinit": test_fence_reinit();
        "mark_commit": test_commit();
        "commit_strobe_phase7": test_strobe_phase7();
        "mark_reset_mid": test_reset_mid();
        default: $fatal(1, "unknown test %s", name);
      endcase
      settle();
      env.wait_drained(drain_timeout);
      check_marks("at the end");
      finish();
    endtask

    // Multicast from two rows to every output of instance 1, output 1 slow:
    // first out of egress credit, then shaped to one cell in eight slots.
    // Only the multicast backlog condition is on, at K_m = 4. A row's pool
    // of L = 8 addresses fills behind the slow output, where a copy
    // measures about L - r (R - 1), 7 or 8 with R = 2, so every copy there
    // that is not last is marked. The other outputs take each copy in the
    // slot after it arrives, so theirs measure 1 and are last.
    task test_mc_slow_output();
      int group = 1;
      int slow = group * NUM_OUTPUTS + 1;
      int rows[2] = '{2, 10};
      int shape_live[NUM_GROUPS];
      int first, last;
      set_modes("port");
      set_delays(2, 2);
      for (int other = 0; other < NUM_GROUPS; other++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[other][row] = other == group ? 8 : 0;
          plan.mc_limit[other][row] = 8;
        end
      plan.eg_limit[slow][MC_AREA_INDEX] = 4;
      bring_up();
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
        set_mark(port, 1 << feed_class, 0, 0, 4);
      commit_all_marks();

      // the slow output runs out of egress credit, and the rows start one
      // after the other, so no other output meets two arrivals in a slot
      env.cfg.drain_ppm[slow][MC_AREA_INDEX] = 0;
      foreach (rows[index]) begin
        feed_group[rows[index]] = group;
        feed_bitmap[rows[index]] = '0;
        feed_bitmap[rows[index]][NUM_OUTPUTS-1:0] = '1;
        feeding[rows[index]] = 1;
        env.wait_slots(60);
      end
      first = env.slot;
      env.wait_slots(60);
      if (departures_in(slow, first, env.slot - 2) != 0)
        tb_error($sformatf("port %0d departed cells with its egress area full", slow));

      env.shape_regs.set(slow, PORT_BUCKET, 1, 8192, 1);
      commit_marks(1 << group, shape_live);
      env.cfg.drain_ppm[slow][MC_AREA_INDEX] = 1000000;
      env.wait_slots(40);
      first = env.slot;
      env.wait_slots(480);
      last = env.slot - 2;
      begin
        int departures = departures_in(slow, first, last);
        int marks = window_marks(slow, first, last, "slow output, shaped");
        if (departures < 40 || marks * 10 < departures * 9)
          tb_error($sformatf("port %0d: %0d of %0d copies marked behind its bucket, expected at least 9 in 10", slow,
                             marks, departures));
      end
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
        if (port != slow) expect_no_marks(port, 0, last, "fast output");
      begin
        rdg_mark_model marks = env.model.marks;
        int by_backlog = marks.flow_backlog(MARK_ANY, slow, MC_AREA_INDEX, feed_class);
        figure($sformatf("port %0d: %0d multicast copies of class %0d marked, %0d of them for the multicast backlog, %0d unmarked",
                         slow, marks.flow_marked(MARK_ANY, slow), feed_class, by_backlog, marks.flow_unmarked(MARK_ANY, slow)));
        if (by_backlog == 0 || by_backlog != marks.flow_marked(MARK_ANY, slow) ||
            marks.flow_contention(MARK_ANY, slow) != 0)
          tb_error($sformatf("port %0d: %0d copies marked, %0d of them by the multicast backlog, expected all", slow,
                             marks.flow_marked(MARK_ANY, slow), by_backlog));
      end
      stop_feeding();
      env.wait_slots(300);
      env.shape_regs.set(slow, PORT_BUCKET, 0, 8192, 1);
      commit_marks(1 << group, shape_live);
    endtask

    // One row floods sub-port 0 of port 9 behind a half-rate egress, so its
    // crosspoint holds about 24 - 0.5 cells at a limit of 24. K_u = 12 marks
    // it in port mode and nothing after the change to sub-port mode, where
    // the area and so the limit is 8. A rewrite to K_u = 4 marks it again.
    task test_mode_change();
      int port = 9;
      int group = owner_of(port);
      int row = 3;
      int started_before, check_slot, apply_slot, rewrite_live;
      int live_slot[NUM_GROUPS];
      int first;
      set_modes("port");
      set_delays(2, 2);
      plan.uc_limit[port] = 24;
      for (int area = 0; area < NUM_AREAS; area++) begin
        plan.eg_limit[port][area] = 4;
        env.cfg.drain_ppm[port][area] = 500000;
      end
      bring_up();
      set_mark(port, 1 << 2, 0, 12, 0);
      commit_all_marks();
      env.ingress[row].source = SOURCE_PERMUTATION;
      env.ingress[row].load_ppm = 1000000;
      env.ingress[row].dest_port = port;
      env.ingress[row].dest_subport = 0;
      env.ingress[row].class_low = 2;
      env.ingress[row].class_high = 2;
      // light traffic on the other ports
      for (int other = 0; other < NUM_INPUTS; other++) begin
        if (other == row) continue;
        env.ingress[other].source = SOURCE_UNIFORM;
        env.ingress[other].load_ppm = 200000;
        env.ingress[other].class_low = 0;
        env.ingress[other].class_high = 1;
        env.ingress[other].dest_mask = '1;
        env.ingress[other].dest_mask[port] = 1'b0;
      end
      env.sources_on = 1;
      first = env.slot;
      env.wait_slots(300);

      started_before = env.model.drains[group].started;
      request_all(DRAIN_MODE, port, 1);
      wait_apply(group, started_before, check_slot, apply_slot);
      env.wait_drains_idle(drain_wait);
      env.mark_regs.check_shadows("after the mode change");
      for (int other = 0; other < NUM_INPUTS; other++) env.ingress[other].requeue_dead();
      expect_marks(port, first + 50, apply_slot - 1, "port mode, K_u = 12");
      env.wait_slots(400);
      expect_no_marks(port, apply_slot, env.slot - 2, "sub-port mode, K_u = 12 above the area");

      set_mark(port, 1 << 2, 0, 4, 0);
      commit_marks(1 << group, live_slot);
      rewrite_live = live_slot[group];
      env.wait_slots(300);
      expect_marks(port, rewrite_live, env.slot - 2, "sub-port mode, K_u = 4");
      env.sources_on = 0;
    endtask

    // Row 6 multicasts to every output of instance 2, output 2 slow, with
    // K_m = 6. A resize of the row from 12 addresses to 4 leaves the
    // backlog at 4 at most, so K_m = 6 no longer marks; K_m = 3 does.
    task test_resize();
      int group = 2;
      int row = 6;
      int slow = group * NUM_OUTPUTS + 2;
      int started_before, check_slot, apply_slot;
      int live_slot[NUM_GROUPS];
      int first;
      set_modes("port");
      set_delays(2, 2);
      for (int other = 0; other < NUM_GROUPS; other++)
        for (int other_row = 0; other_row < NUM_INPUTS; other_row++) begin
          plan.mc_area[other][other_row] = 0;
          plan.mc_limit[other][other_row] = 12;
        end
      plan.mc_area[group][row] = 12;
      plan.eg_limit[slow][MC_AREA_INDEX] = 4;
      env.cfg.drain_ppm[slow][MC_AREA_INDEX] = 250000;
      bring_up();
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
        set_mark(port, (1 << feed_class) | (1 << 3), 0, 0, 6);
      commit_all_marks();
      feed_group[row] = group;
      feed_bitmap[row] = '0;
      feed_bitmap[row][NUM_OUTPUTS-1:0] = '1;
      feeding[row] = 1;
      // unicast beside it, to the same outputs, unmarked with K_u and C off
      for (int other = 12; other < 14; other++) begin
        env.ingress[other].source = SOURCE_UNIFORM;
        env.ingress[other].load_ppm = 300000;
        env.ingress[other].class_low = 3;
        env.ingress[other].class_high = 3;
        env.ingress[other].dest_mask = '0;
        env.ingress[other].dest_mask[group * NUM_OUTPUTS +: NUM_OUTPUTS] = '1;
      end
      env.sources_on = 1;
      first = env.slot;
      env.wait_slots(300);

      started_before = env.model.drains[group].started;
      env.drain_request(group, DRAIN_RESIZE, row, 4);
      wait_apply(group, started_before, check_slot, apply_slot);
      env.wait_drains_idle(drain_wait);
      env.mark_regs.check_shadows("after the resize");
      expect_marks(slow, first + 50, check_slot - 1, "12 addresses, K_m = 6");
      env.wait_slots(400);
      expect_no_marks(slow, apply_slot, env.slot - 2, "4 addresses, K_m = 6");
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
        set_mark(port, (1 << feed_class) | (1 << 3), 0, 0, 3);
      commit_marks(1 << group, live_slot);
      env.wait_slots(300);
      expect_marks(slow, live_slot[group], env.slot - 2, "4 addresses, K_m = 3");
      env.sources_on = 0;
      stop_feeding();
    endtask

    // Port 13 is disabled, and so flushed, while rows 2 and 8 hold copies
    // there behind a slow egress, then enabled again. The flush discards
    // leave as idle headers. After the enable the copies of the two rows
    // build up again from none, and a count that the discards had not
    // lowered would mark them early.
    task test_disable_flush();
      int port = 13;
      int group = owner_of(port);
      int rows[2] = '{2, 8};
      int started_before, check_slot, apply_slot;
      int discarded_before;
      int first, enable_slot;
      set_modes("port");
      set_delays(2, 2);
      for (int other = 0; other < NUM_GROUPS; other++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[other][row] = other == group ? 8 : 0;
          plan.mc_limit[other][row] = 6;
        end
      plan.eg_limit[port][MC_AREA_INDEX] = 2;
      env.cfg.drain_ppm[port][MC_AREA_INDEX] = 200000;
      bring_up();
      for (int other = group * NUM_OUTPUTS; other < (group + 1) * NUM_OUTPUTS; other++)
        set_mark(other, 1 << feed_class, 0, 0, 3);
      commit_all_marks();
      foreach (rows[index]) begin
        feed_group[rows[index]] = group;
        feed_bitmap[rows[index]] = '0;
        feed_bitmap[rows[index]][port % NUM_OUTPUTS] = 1'b1;
        feed_bitmap[rows[index]][(port + 1 + index) % NUM_OUTPUTS] = 1'b1;
        feeding[rows[index]] = 1;
      end
      first = env.slot;
      env.wait_slots(250);
      if (env.model.port_queued[port] < 5)
        tb_error($sformatf("port %0d holds %0d copies when its disable is asked for, expected at least 5", port,
                           env.model.port_queued[port]));
      figure($sformatf("port %0d holds %0d copies when its disable is asked for", port, env.model.port_queued[port]));

      discarded_before = env.model.discarded;
      started_before = env.model.drains[group].started;
      request_all(DRAIN_ENABLE, port, 0);
      wait_apply(group, started_before, check_slot, apply_slot);
      env.wait_drains_idle(drain_wait);
      expect_marks(port, first + 20, check_slot - 1, "slow output before the flush");
      figure($sformatf("%0d copies discarded by the flush of slots %0d to %0d", env.model.discarded - discarded_before,
                       check_slot, apply_slot - 1));
      if (env.model.discarded == discarded_before) tb_error($sformatf("the flush of port %0d discarded nothing", port));
      if (departures_in(port, check_slot, apply_slot - 1) != 0 || window_marks(port, check_slot, apply_slot - 1, "flush") != 0)
        tb_error($sformatf("port %0d sent cells while it was flushed", port));

      // Two copies of row 8 fill the stopped egress area, and two of row 2
      // wait behind them. The first of row 2 measures 2 and is not last, so
      // it stays clear at K_m = 3 unless its count still held the discards.
      stop_feeding();
      env.cfg.drain_ppm[port][MC_AREA_INDEX] = 0;
      request_all(DRAIN_ENABLE, port, 1);
      env.wait_drains_idle(drain_wait);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      enable_slot = env.slot;
      foreach (rows[index]) begin
        int row = rows[1 - index];
        repeat (2) env.ingress[row].enqueue(env.ingress[row].make_multicast(group, feed_bitmap[row], feed_class));
        env.wait_slots(20);
      end
      env.cfg.drain_ppm[port][MC_AREA_INDEX] = 1000000;
      env.wait_slots(20);
      if (departures_in(port, enable_slot, env.slot - 2) != 4)
        tb_error($sformatf("port %0d sent %0d copies after the enable, expected 4", port,
                           departures_in(port, enable_slot, env.slot - 2)));
      expect_no_marks(port, enable_slot, env.slot - 2, "first copies after the enable");

      // the backlog builds again behind the slow egress
      first = env.slot;
      env.cfg.drain_ppm[port][MC_AREA_INDEX] = 200000;
      foreach (rows[index]) feeding[rows[index]] = 1;
      env.wait_slots(300);
      expect_marks(port, first, env.slot - 2, "slow output after the enable");
      stop_feeding();
    endtask

    // Four rows contend in multicast class 1 at instance 2. Row 3 sends to
    // outputs 1 and 3, rows 6, 10 and 14 to every output, and output 1 is
    // slow, so all four are queued there. Output 1 marks at C = 4, which
    // needs row 3. A double error fences crosspoint (3, 1): it no longer
    // counts, although its queue holds cells, so output 1 stops marking,
    // and marks again at C = 3. A resync of port 9 reinitializes the
    // crosspoint, row 3 comes back and output 1 marks again at C = 4.
    task test_fence_reinit();
      int group = 2;
      int row = 3;
      int output_number = 1;
      int port = group * NUM_OUTPUTS + output_number;
      int others[3] = '{6, 10, 14};
      int lost_before, started_before, check_slot, apply_slot;
      int first, fenced_slot;
      int live_slot[NUM_GROUPS];
      set_modes("port");
      set_delays(2, 4);
      multicast_plan(group, row, 12);
      // a slow egress makes output 1 the output where the rows queue
      env.cfg.drain_ppm[port][MC_AREA_INDEX] = 500000;
      bring_up();
      for (int other = 0; other < NUM_GROUPS; other++) env.apb.write(other, REG_SCRUB_CTRL, 32'h0);
      set_mark(group * NUM_OUTPUTS + 0, 1 << feed_class, 3, 0, 0);
      set_mark(group * NUM_OUTPUTS + 1, 1 << feed_class, 4, 0, 0);
      set_mark(group * NUM_OUTPUTS + 2, 1 << feed_class, 3, 0, 0);
      set_mark(group * NUM_OUTPUTS + 3, 1 << feed_class, 0, 0, 0);
      commit_all_marks();
      feed_group[row] = group;
      feed_bitmap[row] = '0;
      feed_bitmap[row][output_number] = 1'b1;
      feed_bitmap[row][3] = 1'b1;
      feeding[row] = 1;
      foreach (others[index]) begin
        feed_group[others[index]] = group;
        feed_bitmap[others[index]] = '0;
        feed_bitmap[others[index]][NUM_OUTPUTS-1:0] = '1;
        feeding[others[index]] = 1;
      end
      first = env.slot;
      env.wait_slots(200);
      expect_marks(port, first + 50, env.slot - 2, "four rows before the fence");

      inject_link_double(group, row, output_number, 6);
      wait_fence(group, row, output_number, 0);
      // a refused dequeue moved the arbiter where the model cannot see it,
      // so the scoreboard follows the output loosely from here on
      start_loose_check(port, 1, feed_class);
      fenced_slot = env.slot;
      env.wait_slots(150);
      expect_no_marks(port, fenced_slot, env.slot - 2, "row 3 fenced, C = 4");

      // the three other rows are queued there all the while
      set_mark(port, 1 << feed_class, 3, 0, 0);
      commit_marks(1 << group, live_slot);
      env.wait_slots(150);
      expect_marks(port, live_slot[group], env.slot - 2, "row 3 fenced, C = 3");
      set_mark(port, 1 << feed_class, 4, 0, 0);
      commit_marks(1 << group, live_slot);

      lost_before = env.model.counter[group][CNT_CELLS_LOST];
      started_before = env.model.drains[group].started;
      env.drain_request(group, DRAIN_RESYNC, port, 0);
      wait_apply(group, started_before, check_slot, apply_slot);
      env.wait_drains_idle(drain_wait);
      lost_range(group, lost_before);
      env.model.sched_loose[port] = 0;
      env.wait_slots(300);
      expect_marks(port, apply_slot + 100, env.slot - 2, "after the reinit");
      stop_feeding();
      env.wait_drained(drain_timeout);
      expect_no_violation();
    endtask

    // Two rows flood each of eight ports at a credit limit of 8, so every
    // decision there measures N = 2 and A of 7 or 8, and the cell is not
    // last. Commits switch MARK between settings that mark every cell and
    // settings that mark none, written in several phases of a slot. The
    // decisions of the slot before the commit's slot follow the old
    // settings and those of its slot the new ones, although their headers
    // leave a slot later.
    localparam int NUM_SETTINGS = 8;

    function logic [31:0] setting(int index);
      case (index)
        0: return mark_word(0, 0, 0, 0);
        1: return mark_word(1 << 1, 2, 0, 0);
        2: return mark_word(8'hFD, 2, 4, 0);
        3: return mark_word(1 << 1, 3, 0, 0);
        4: return mark_word(1 << 1, 0, 4, 0);
        5: return mark_word(1 << 1, 0, 9, 0);
        6: return mark_word(8'hFF, 1, 0, 1);
        default: return mark_word(1 << 1, 2, 4, 0);
      endcase
    endfunction

    function bit setting_marks(int index);
      return index inside {1, 4, 6, 7};
    endfunction

    task test_commit();
      int ports[8] = '{0, 1, 4, 5, 8, 9, 12, 13};
      int current[NUM_PORTS];
      int switches = 0;
      set_modes("port");
      set_delays(2, 2);
      foreach (ports[index]) plan.uc_limit[ports[index]] = 8;
      bring_up();
      foreach (ports[index])
        for (int lane = 0; lane < 2; lane++) begin
          int row = 2 * index + lane;
          env.ingress[row].source = SOURCE_PERMUTATION;
          env.ingress[row].load_ppm = 1000000;
          env.ingress[row].dest_port = ports[index];
          env.ingress[row].dest_subport = 0;
          env.ingress[row].class_low = 1;
          env.ingress[row].class_high = 1;
        end
      for (int port = 0; port < NUM_PORTS; port++) current[port] = 0;
      env.sources_on = 1;
      env.wait_slots(100);

      for (int round = 0; round < 12; round++) begin
        int group = rng.below(NUM_GROUPS);
        int end_phase = round % 7;
        int next[NUM_PORTS];
        int access_slot, live;
        logic [31:0] data;
        bit error;
        foreach (ports[index]) begin
          int port = ports[index];
          next[port] = current[port];
          if (port / NUM_OUTPUTS != group) continue;
          do next[port] = rng.below(NUM_SETTINGS); while (setting_marks(next[port]) == setting_marks(current[port]));
          write_mark(port, setting(next[port]));
        end
        commit_at_phase(group, end_phase, access_slot);
        live = access_slot + 1;
        note_commit(group, live);
        env.wait_slots(12);
        foreach (ports[index]) begin
          int port = ports[index];
          if (port / NUM_OUTPUTS != group) continue;
          check_switch(port, live, setting_marks(current[port]), setting_marks(next[port]));
          current[port] = next[port];
          switches++;
        end
        env.wait_slots(20 + rng.below(20));
      end
      figure($sformatf("%0d settings switched at their commit slots", switches));
      env.sources_on = 0;
    endtask

    // A COMMIT whose access phase ends in the given phase (0 to 6) of a slot
    task commit_at_phase(int group, int end_phase, output int access_slot);
      env.apb.lock.get();
      do @(posedge env.vif.clk); while (env.phase != (end_phase + SLOT_CYCLES - 2) % SLOT_CYCLES);
      @(negedge env.vif.clk);
      env.vif.psel = 1'b1;
      env.vif.penable = 1'b0;
      env.vif.pwrite = 1'b1;
      env.vif.paddr = {2'(group), 16'(REG_COMMIT)};
      env.vif.pwdata = 32'h1;
      env.vif.pstrb = 4'hF;
      env.vif.pprot = '0;
      @(negedge env.vif.clk);
      env.vif.penable = 1'b1;
      @(posedge env.vif.clk);
      access_slot = env.slot;
      if (env.phase != end_phase)
        tb_error($sformatf("COMMIT access ended in phase %0d, meant for phase %0d", env.phase, end_phase));
      if (env.vif.pslverr === 1'b1) tb_error($sformatf("instance %0d: COMMIT write gave pslverr", group));
      @(negedge env.vif.clk);
      env.apb.idle();
      env.apb.accesses++;
      env.apb.lock.put();
    endtask

    function void check_switch(int port, int live, bit old_on, bit new_on);
      int earlier = model_marks_in(port, live - 1, live - 1);
      int later = model_marks_in(port, live, live);
      if (departures_in(port, live - 1, live - 1) != 1 || departures_in(port, live, live) != 1) begin
        tb_error($sformatf("port %0d: no departure around its commit slot %0d", port, live));
        return;
      end
      if (earlier != int'(old_on) || later != int'(new_on))
        tb_error($sformatf("port %0d: the model marks %0d and %0d cells in slots %0d and %0d, the settings give %0d and %0d",
                           port, earlier, later, live - 1, live, old_on, new_on));
      if (pin_marks_in(port, live - 1, live) != earlier + later)
        tb_error($sformatf("port %0d: the line card saw %0d marks in slots %0d and %0d, the model %0d", port,
                           pin_marks_in(port, live - 1, live), live - 1, live, earlier + later));
    endfunction

    // Classes 0 and 1 flood an output of instances 1 and 2. COMMITs of new
    // class modes (class 0 weighted, so strict class 1 wins) and of MARK
    // (C = 1) end in phases 2 and 5 of slot s, and a strobe comes in its
    // phase 7. Slot s goes on through seven waiting clocks, and the commit
    // takes place at the end of its phase 7: COMMIT reads 0 in the waiting
    // clocks, no decision up to slot s is marked, and every decision from
    // slot s + 1 on is.
    //
    // Without +strobe_traffic slot s is kept free of arrivals and
    // departures, with the two flooded outputs out of egress credit from a
    // few slots before it to the slot after it. With it, light traffic on
    // every other output and the floods keep going through the strobe, and
    // the scoreboard follows every header, command and credit across the
    // waiting clocks, so nothing may be lost.
    task test_strobe_phase7();
      int groups[2] = '{1, 2};
      int ports[2];
      bit traffic = $test$plusargs("strobe_traffic");
      int strobe_slot, edge_cycle;
      logic [31:0] data;
      bit error;
      int access_slot;
      int lost_before;
      set_modes("port");
      set_delays(2, 2);
      foreach (groups[index]) begin
        ports[index] = groups[index] * NUM_OUTPUTS + 2;
        plan.uc_limit[ports[index]] = 8;
        plan.eg_limit[ports[index]][0] = 4;
      end
      bring_up();
      foreach (ports[index])
        for (int cls = 0; cls < 2; cls++) begin
          int row = 4 * index + cls;
          env.ingress[row].source = SOURCE_PERMUTATION;
          env.ingress[row].load_ppm = 1000000;
          env.ingress[row].dest_port = ports[index];
          env.ingress[row].dest_subport = 0;
          env.ingress[row].class_low = cls;
          env.ingress[row].class_high = cls;
        end
      for (int row = 8; row < NUM_INPUTS && traffic; row++) begin
        env.ingress[row].source = SOURCE_UNIFORM;
        env.ingress[row].load_ppm = 400000;
        env.ingress[row].class_low = 0;
        env.ingress[row].class_high = 3;
        env.ingress[row].dest_mask = '1;
        foreach (ports[index]) env.ingress[row].dest_mask[ports[index]] = 1'b0;
      end
      env.sources_on = 1;
      env.wait_slots(200);

      foreach (ports[index]) begin
        int port = ports[index];
        int min_bw[NUM_CLASSES];
        rdg_class_regs class_regs = new(env.apb, env.model.classes, env.mark_regs);
        for (int cls = 0; cls < NUM_CLASSES; cls++) min_bw[cls] = 0;
        class_regs.write_output(port, 8'hFE, min_bw);
        set_mark(port, 8'h03, 1, 0, 0);
      end

      if (!traffic) begin
        foreach (ports[index]) env.cfg.drain_ppm[ports[index]][0] = 0;
        env.wait_slots(20);
      end
      lost_before = env.model.lost;

      // both COMMITs in slot s, the strobe in its phase 7
      strobe_slot = -1;
      if (!traffic)
        fork
          begin
            wait (strobe_slot >= 0);
            hold_headers(strobe_slot);
          end
        join_none
      commit_at_phase(groups[0], 2, access_slot);
      strobe_slot = access_slot;
      commit_at_phase(groups[1], 5, access_slot);
      if (access_slot != strobe_slot) tb_error("the two COMMIT writes fell in different slots");
      @(posedge env.vif.clk);
      edge_cycle = env.next_cycle_in_phase(7);
      env.strobe_pulse(edge_cycle);
      foreach (groups[index]) note_commit(groups[index], strobe_slot + 1);

      // the commit took place at the end of phase 7, before the wait
      do @(posedge env.vif.clk); while (env.cycle < edge_cycle + 1);
      if (env.slot != strobe_slot || env.phase != -1)
        tb_error($sformatf("the clock after the strobe is phase %0d of slot %0d, expected a waiting clock of slot %0d",
                           env.phase, env.slot, strobe_slot));
      foreach (groups[index]) begin
        env.apb.access(0, groups[index], REG_COMMIT, '0, 4'h0, data, error);
        if (data[0] !== 1'b0 || error)
          tb_error($sformatf("instance %0d COMMIT reads %h in a waiting clock after the boundary of slot %0d",
                             groups[index], data, strobe_slot));
      end
      if (env.phase != -1) tb_error("the COMMIT reads left the waiting clocks");

      // the egress reports of slot s + 1 give credit to the decision of s + 2
      while (!(env.slot == strobe_slot + 1 && env.phase == 1)) @(posedge env.vif.clk);
      foreach (ports[index]) env.cfg.drain_ppm[ports[index]][0] = 1000000;
      env.wait_slots(40);

      foreach (ports[index]) begin
        int port = ports[index];
        int first = traffic ? strobe_slot + 1 : strobe_slot + 2;
        int last = traffic ? strobe_slot + 3 : strobe_slot + 2;
        if (model_marks_in(port, strobe_slot - 20, strobe_slot) != 0)
          tb_error($sformatf("port %0d: a decision up to slot %0d, before the commit, is marked", port, strobe_slot));
        if (traffic && departures_in(port, strobe_slot - 20, strobe_slot) == 0)
          tb_error($sformatf("port %0d: no departure in the slots before the strobe", port));
        expect_marks(port, first, last, "first decisions after the commit");
        if (departures_in(port, strobe_slot + 1, env.slot - 2) != model_marks_in(port, strobe_slot + 1, env.slot - 2))
          tb_error($sformatf("port %0d: C = 1 left cells unmarked after the commit", port));
      end
      if (env.model.lost != lost_before)
        tb_error($sformatf("%0d copies lost across the strobe", env.model.lost - lost_before));
      begin
        int counts[NUM_GROUPS];
        for (int group = 0; group < NUM_GROUPS; group++) begin
          read_counter(group, CNT_SLOT_PHASE, counts[group]);
          if (counts[group] != 1)
            tb_error($sformatf("instance %0d counts %0d strobes out of phase, expected 1", group, counts[group]));
        end
        figure($sformatf("strobe in phase 7 of slot %0d: CNT_SLOT_PHASE %0d %0d %0d %0d", strobe_slot, counts[0],
                         counts[1], counts[2], counts[3]));
      end
      env.sources_on = 0;
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].source = SOURCE_NONE;
    endtask

    // The inputs send nothing in the header phase of the given slot: their
    // credits are held over phase 5 and given back before the snapshot
    task hold_headers(int slot);
      int held[NUM_INPUTS][NUM_DOMAINS];
      while (!(env.slot == slot && env.phase == 4)) @(posedge env.vif.clk);
      for (int row = 0; row < NUM_INPUTS; row++)
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          held[row][domain] = env.ingress[row].credit[domain];
          env.ingress[row].credit[domain] = 0;
        end
      while (env.phase != 6) @(posedge env.vif.clk);
      for (int row = 0; row < NUM_INPUTS; row++)
        for (int domain = 0; domain < NUM_DOMAINS; domain++) env.ingress[row].credit[domain] += held[row][domain];
    endtask

    task read_counter(int group, int index, output int value);
      logic [31:0] data;
      env.apb.read(group, REG_COUNTERS + 4 * index, data);
      value = data;
    endtask

    // Mixed traffic with every condition on, a reset in its middle and a
    // MARK read in the first clock after it, then marking set up again
    task test_reset_mid();
      logic [31:0] data;
      bit error;
      int first;
      set_modes("random");
      set_delays(2, 8);
      mixed_multicast(6, 6);
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 8;
      bring_up();
      for (int port = 0; port < NUM_PORTS; port++) set_mark(port, 8'hFF, 2, 4, 3);
      commit_all_marks();
      set_sources(SOURCE_UNIFORM, 800000, 0, 3);
      set_multicast_load(300000, 300000);
      env.sources_on = 1;
      first = env.slot;
      env.wait_slots(400);
      begin
        int marks = 0;
        for (int port = 0; port < NUM_PORTS; port++) marks += model_marks_in(port, first, env.slot - 2);
        figure($sformatf("%0d cells marked before the reset", marks));
        if (marks == 0) tb_error("no cell marked before the reset");
      end

      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1;
      env.reset_release_cycle = env.cycle + 9;
      env.sources_on = 0;
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      env.apb.access(0, 1, REG_MARK + 4 * 2, '0, 4'h0, data, error);
      if (data !== 32'h0 || error)
        tb_error($sformatf("MARK[2] of instance 1 read in the first clock after reset gave %h, error %0d", data, error));
      for (int port = 0; port < NUM_PORTS; port++) pins_base[port] = env.egress[port].marks_received;
      for (int port = 0; port < NUM_PORTS; port++) begin
        env.apb.read(port / NUM_OUTPUTS, REG_CNT_MARKED + 4 * (port % NUM_OUTPUTS), data);
        if (data !== 32'h0)
          tb_error($sformatf("instance %0d CNT_MARKED[%0d] reads %0d after reset", port / NUM_OUTPUTS,
                             port % NUM_OUTPUTS, data));
        env.apb.read(port / NUM_OUTPUTS, REG_MARK + 4 * (port % NUM_OUTPUTS), data);
        if (data !== 32'h0)
          tb_error($sformatf("instance %0d MARK[%0d] reads %h after reset", port / NUM_OUTPUTS, port % NUM_OUTPUTS, data));
      end
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + grant_slots);

      // traffic with marking off first, then on
      env.sources_on = 1;
      first = env.slot;
      env.wait_slots(200);
      for (int port = 0; port < NUM_PORTS; port++) begin
        int marks = model_marks_in(port, first, env.slot - 2);
        if (marks != 0) tb_error($sformatf("port %0d: %0d cells marked with MARK at its reset value", port, marks));
      end
      // class 3 masked out, so that its contended cells stay clear
      for (int port = 0; port < NUM_PORTS; port++) set_mark(port, 8'h07, 2, 4, 3);
      commit_all_marks();
      first = env.slot;
      env.wait_slots(400);
      begin
        int marks = 0;
        for (int port = 0; port < NUM_PORTS; port++) marks += model_marks_in(port, first, env.slot - 2);
        figure($sformatf("%0d cells marked after the reset", marks));
        if (marks == 0) tb_error("no cell marked after the reset");
      end
      env.sources_on = 0;
    endtask
  endclass

  function automatic bit owns(string name);
    case (name)
      "mark_mc_slow_output", "mark_mode_change", "mark_resize", "mark_disable_flush_mc", "mark_fence_reinit",
      "mark_commit", "commit_strobe_phase7", "mark_reset_mid": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_test(virtual rdg_chip_if vif, longint unsigned seed, string name);
    rdg_mark_drain_test test = new(vif, seed);
    test.run(name);
  endtask
endpackage
