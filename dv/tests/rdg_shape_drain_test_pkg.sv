// Chip-level tests of rate shaping under drains, multicast and busy
// neighbours, chosen by +test=NAME

package rdg_shape_drain_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  class rdg_shape_drain_test extends rdg_mc_test_pkg::rdg_mc_test;
    string figures[$];

    // Seen per core slot on every output: a departure, and a
    // destination eligible by every rule but the buckets
    bit [NUM_PORTS-1:0] departed[int];
    bit [NUM_PORTS-1:0] waiting[int];
    int delivered_seen[NUM_PORTS];

    // the disable of drain_row, per instance
    int drain_row = 9;
    int check_slot[NUM_GROUPS];
    int pass_slot[NUM_GROUPS];
    bit aborted[NUM_GROUPS];

    // bucket settings written, per port and bucket
    bit shape_enable[NUM_PORTS][NUM_BUCKETS];
    int shape_rate[NUM_PORTS][NUM_BUCKETS];
    int shape_depth[NUM_PORTS][NUM_BUCKETS];

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      rng = new(seed * 13 + 7);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        check_slot[group] = -1;
        pass_slot[group] = -1;
      end
      for (int port = 0; port < NUM_PORTS; port++)
        for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
          shape_rate[port][bucket] = SHAPE_RATE_MAX;
          shape_depth[port][bucket] = 1;
        end
    endfunction

    function void figure(string text);
      figures.push_back(text);
    endfunction

    function void measure();
      foreach (figures[index]) $display("FIGURE %s: %s", name, figures[index]);
    endfunction

    // Buckets
    // The rate and depth that the arithmetic uses: 0 counts as 1
    function int rate_of(int port, int bucket = PORT_BUCKET);
      return shape_rate[port][bucket] == 0 ? 1 : shape_rate[port][bucket];
    endfunction

    function int depth_of(int port, int bucket = PORT_BUCKET);
      return shape_depth[port][bucket] == 0 ? 1 : shape_depth[port][bucket];
    endfunction

    task write_shape(int port, int bucket, bit enable, int rate, int depth);
      logic [31:0] data;
      env.shape_regs.set(port, bucket, enable, rate, depth);
      env.apb.read(port / NUM_OUTPUTS, env.shape_regs.offset(port, bucket), data);
      if (data !== shape_word(enable, rate, depth))
        tb_error($sformatf("instance %0d SHAPE[%0d][%0d] reads %h after a write of %h", port / NUM_OUTPUTS,
                           port % NUM_OUTPUTS, bucket, data, shape_word(enable, rate, depth)));
      shape_enable[port][bucket] = enable;
      shape_rate[port][bucket] = rate;
      shape_depth[port][bucket] = depth;
    endtask

    // The commit is written in the slot after the call, so the settings are
    // live two slots after it
    task commit_shapes(int group, output int live_slot);
      bit [NUM_GROUPS-1:0] groups = '0;
      groups[group] = 1'b1;
      live_slot = env.slot + 2;
      env.shape_regs.commit(groups);
    endtask

    int shape_live[NUM_GROUPS];

    task commit_all();
      for (int group = 0; group < NUM_GROUPS; group++) commit_shapes(group, shape_live[group]);
    endtask

    task read_shaped(int port, output int value, output int read_slot);
      logic [31:0] data;
      read_slot = env.slot;
      env.apb.read(port / NUM_OUTPUTS, REG_CNT_SHAPED + 4 * (port % NUM_OUTPUTS), data);
      value = data;
    endtask

    // Watch
    // At phase 7 the model has taken in the decisions of the slot before,
    // and its queues and egress credit are what the next phase 0 sample sees.
    function bit eligible_but_buckets(int port);
      int group = port / NUM_OUTPUTS;
      if (!env.cfg.enabled_in(group, port) || env.model.flush_on[port]) return 0;
      for (int dest = 0; dest < NUM_AREAS; dest++) begin
        if (dest != MC_AREA_INDEX && dest > 0 && !env.cfg.subport_mode[port]) continue;
        if (!env.model.area_has_credit(port, dest)) continue;
        for (int cls = 0; cls < NUM_CLASSES; cls++) if (env.model.dest_count[port][dest][cls] > 0) return 1;
      end
      return 0;
    endfunction

    task watch();
      forever begin
        @(posedge env.vif.clk);
        if (env.phase != 7) continue;
        for (int port = 0; port < NUM_PORTS; port++) begin
          departed[env.slot - 1][port] = env.model.delivered_port[port] != delivered_seen[port];
          delivered_seen[port] = env.model.delivered_port[port];
          waiting[env.slot][port] = eligible_but_buckets(port);
        end
        for (int group = 0; group < NUM_GROUPS; group++) begin
          rdg_drain_model drain = env.model.drains[group];
          if (!drain.running || drain.direct || drain.job.port != drain_row || drain.job.op != DRAIN_ENABLE ||
              drain.job.value[0])
            continue;
          if (check_slot[group] < 0) check_slot[group] = drain.check_start;
          if (pass_slot[group] < 0 && drain.step == STEP_APPLY) pass_slot[group] = drain.apply_slot - 2;
          if (drain.aborted) aborted[group] = 1;
        end
      end
    endtask

    function int departures(int port, int first, int last);
      int count = 0;
      for (int slot = first; slot <= last; slot++) if (departed.exists(slot) && departed[slot][port]) count++;
      return count;
    endfunction

    function string departure_list(int port, int first, int last);
      string text = "";
      for (int slot = first; slot <= last; slot++)
        if (departed.exists(slot) && departed[slot][port]) text = {text, $sformatf(" %0d", slot)};
      return text;
    endfunction

    // From its enable a bucket counts as holding D cells, so in the W slots
    // after it no more than D + W R / 65,536 cells can leave
    function void check_since_enable(int port, int enable_slot, int last);
      int served = departures(port, enable_slot, last);
      int allowed = depth_of(port) + int'((longint'(last - enable_slot + 1) * rate_of(port)) / 65536);
      if (served > allowed) begin
        tb_error($sformatf("port %0d left %0d cells in slots %0d to %0d after its bucket was enabled at R = %0d, D = %0d, at most %0d allowed",
                           port, served, enable_slot, last, rate_of(port), depth_of(port), allowed));
        tb_info($sformatf("departures of port %0d:%s", port, departure_list(port, enable_slot, last)));
      end
    endfunction

    function int last_departure(int port);
      int found = -1;
      foreach (departed[slot]) if (departed[slot][port]) found = slot;
      return found;
    endfunction

    // Slots of the window in which the port was held by its buckets alone
    function int held_slots(int port, int first, int last);
      int count = 0;
      for (int slot = first; slot <= last; slot++)
        if (waiting.exists(slot) && departed.exists(slot) && waiting[slot][port] && !departed[slot][port]) count++;
      return count;
    endfunction

    function int backlog_gaps(int port, int first, int last);
      int count = 0;
      for (int slot = first; slot <= last; slot++) if (!waiting.exists(slot) || !waiting[slot][port]) count++;
      return count;
    endfunction

    // A backlogged port limited by its bucket alone leaves W R / 65,536
    // cells in W slots, give or take what the bucket holds at either end
    function void check_rate(int port, int first, int last, string what);
      int window = last - first + 1;
      int served = departures(port, first, last);
      real expected = real'(window) * rate_of(port) / 65536.0;
      int slack = depth_of(port) + 1;
      figure($sformatf("%s port %0d at R = %0d, D = %0d: %0d cells in %0d slots, the rate gives %.1f", what, port,
                       shape_rate[port][PORT_BUCKET], depth_of(port), served, window, expected));
      if (backlog_gaps(port, first, last) > 0)
        tb_error($sformatf("port %0d had nothing eligible in %0d slots of the window, so its rate was not measured", port,
                           backlog_gaps(port, first, last)));
      if (served < expected - slack || served > expected + slack)
        tb_error($sformatf("port %0d left %0d cells in %0d slots at R = %0d, D = %0d, expected %.1f within %0d", port,
                           served, window, shape_rate[port][PORT_BUCKET], depth_of(port), expected, slack));
    endfunction

    // CNT_SHAPED of a port over a window against the held slots seen; a read
    // may fall either side of one slot's count at each end
    function void check_shaped_count(int port, int count_before, int slot_before, int count_after, int slot_after);
      int held = held_slots(port, slot_before, slot_after - 1);
      int counted = count_after - count_before;
      figure($sformatf("CNT_SHAPED of port %0d rose by %0d in slots %0d to %0d, %0d slots held by the buckets alone", port,
                       counted, slot_before, slot_after, held));
      if (counted < held - 2 || counted > held + 2)
        tb_error($sformatf("CNT_SHAPED of port %0d rose by %0d, expected %0d held slots within 2", port, counted, held));
      if (!shape_enable[port][PORT_BUCKET] && counted != 0)
        tb_error($sformatf("CNT_SHAPED of port %0d rose by %0d with every bucket disabled", port, counted));
    endfunction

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
        "shape_drain_disable": if ($test$plusargs("rate0_drain")) test_rate0_drain(); else test_drain(0);
        "shape_drain_timeout": test_drain(1);
        "shape_mc_group": test_mc_group();
        "shape_neighbours_perm": test_neighbours();
        default: $fatal(1, "unknown test %s", name);
      endcase
      settle();
      env.wait_drained(drain_timeout);
      env.shape_regs.check_shaped(name);
      finish();
    endtask

    // A disable of port drain_row while its row holds cells at a slowly
    // shaped output of each instance, and its own output holds cells behind
    // a slower bucket. When an abort is expected, DRAIN_TIMEOUT is below the
    // drain time. Otherwise ports 2 and 3 run twin flows whose buckets go
    // from R = 65,535 to rate 0 and rate 1.
    int shaped_port[NUM_GROUPS] = '{1, 5, 10, 13};
    int shaped_rate[NUM_GROUPS] = '{2048, 4096, 3000, 2500};
    int shaped_depth[NUM_GROUPS] = '{1, 1, 4, 2};
    int cells_per_port = 32;
    int short_timeout = 100;
    int twin_ports[2] = '{2, 3};
    int twin_rows[2] = '{0, 4};
    int shaped_from[NUM_GROUPS];
    bit [NUM_GROUPS-1:0] timed_groups = '1;

    task test_drain(bit expect_abort);
      int own_port = drain_row;
      int twin_start, switch_slot;
      set_modes("port");
      set_delays(2, 6);
      for (int group = 0; group < NUM_GROUPS; group++) plan.drain_time[group] = 150;
      // a small egress limit, so that the fill below holds the crosspoint
      plan.eg_limit[shaped_port[1]][0] = 4;
      env.cfg.header_delay[twin_rows[1]] = env.cfg.header_delay[twin_rows[0]];
      env.cfg.credit_delay[twin_rows[1]] = env.cfg.credit_delay[twin_rows[0]];
      bring_up();

      for (int group = 0; group < NUM_GROUPS; group++)
        write_shape(shaped_port[group], PORT_BUCKET, 1, shaped_rate[group], shaped_depth[group]);
      write_shape(own_port, PORT_BUCKET, 1, 256, 1);
      if (!expect_abort) foreach (twin_ports[index]) write_shape(twin_ports[index], PORT_BUCKET, 1, 65535, 1);
      commit_all();
      shaped_from = shape_live;

      if (!expect_abort) begin
        foreach (twin_rows[index]) begin
          env.ingress[twin_rows[index]].source = SOURCE_PERMUTATION;
          env.ingress[twin_rows[index]].load_ppm = 1000000;
          env.ingress[twin_rows[index]].dest_port = twin_ports[index];
          env.ingress[twin_rows[index]].class_low = 1;
          env.ingress[twin_rows[index]].class_high = 1;
        end
        twin_start = env.slot;
        env.sources_on = 1;
      end
      foreach (shaped_port[group]) env.ingress[drain_row].enqueue_unicast(shaped_port[group], 0, 2, cells_per_port);
      env.ingress[3].enqueue_unicast(own_port, 0, 1, 6);
      env.ingress[12].enqueue_unicast(own_port, 0, 1, 6);
      env.wait_slots(cells_per_port * NUM_GROUPS + 20);
      if (env.ingress[drain_row].queued != 0)
        tb_error($sformatf("input %0d still holds %0d cells when the disable is asked for", drain_row,
                           env.ingress[drain_row].queued));

      if (!expect_abort) begin
        write_shape(twin_ports[0], PORT_BUCKET, 1, 0, 1);
        write_shape(twin_ports[1], PORT_BUCKET, 1, 1, 1);
        commit_shapes(twin_ports[0] / NUM_OUTPUTS, switch_slot);
      end else begin
        for (int group = 0; group < NUM_GROUPS; group++) env.regs.set_drain_timeout(group, short_timeout);
      end

      request_all(DRAIN_ENABLE, drain_row, 0);
      env.wait_drains_idle(drain_wait);
      if (!expect_abort) begin
        check_twins(twin_start, switch_slot, env.slot - 2);
        foreach (twin_rows[index]) env.ingress[twin_rows[index]].source = SOURCE_NONE;
        env.sources_on = 0;
        foreach (twin_ports[index]) write_shape(twin_ports[index], PORT_BUCKET, 0, 0, 1);
        commit_all();
      end
      if (expect_abort) begin
        after_abort();
        env.wait_drained(drain_timeout);
        drain_times(1);
      end else begin
        drain_times(0);
        after_disable();
      end
    endtask

    // Every instance drained row drain_row within the time of the
    // specification, or aborted at the time-out set below it
    function void drain_times(bit expect_abort);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int port = shaped_port[group];
        int first = check_slot[group];
        int count, bound;
        if (!timed_groups[group]) continue;
        if (first < 0) begin
          tb_error($sformatf("instance %0d: the disable of port %0d never reached its empty check", group, drain_row));
          continue;
        end
        count = departures(port, first, env.slot);
        check_since_enable(port, shaped_from[group], first - 1);
        figure($sformatf("instance %0d: port %0d left %0d cells of row %0d between the enable of its bucket in slot %0d and S1",
                         group, port, departures(port, shaped_from[group], first - 1), drain_row, shaped_from[group]));
        bound = first + (65536 * count + rate_of(port) - 1) / rate_of(port) + 1;
        if (count == 0) tb_error($sformatf("instance %0d: no cell of row %0d was left at port %0d at the empty check", group,
                                           drain_row, port));
        if (expect_abort) begin
          figure($sformatf("instance %0d: port %0d at R = %0d holds %0d cells of row %0d at S1 = %0d, so the drain takes until %0d; time-out %0d, aborted %0d",
                           group, port, rate_of(port), count, drain_row, first, bound, short_timeout, aborted[group]));
          if (first + short_timeout >= bound)
            tb_error($sformatf("instance %0d: the time-out of %0d slots is not below the drain time of %0d", group,
                               short_timeout, bound - first));
          if (!aborted[group]) tb_error($sformatf("instance %0d: the drain was not aborted", group));
          if (pass_slot[group] >= 0)
            tb_error($sformatf("instance %0d: the empty check passed in slot %0d", group, pass_slot[group]));
        end else begin
          figure($sformatf("instance %0d: port %0d at R = %0d, D = %0d, %0d cells of row %0d at S1 = %0d: last cell in slot %0d, check passed in %0d, bound %0d",
                           group, port, rate_of(port), depth_of(port), count, drain_row, first, last_departure(port),
                           pass_slot[group], bound));
          if (pass_slot[group] < 0) tb_error($sformatf("instance %0d: the empty check never passed", group));
          else if (pass_slot[group] > bound)
            tb_error($sformatf("instance %0d: the empty check passed in slot %0d, after the bound %0d", group,
                               pass_slot[group], bound));
          if (aborted[group]) tb_error($sformatf("instance %0d: the drain was aborted", group));
        end
      end
    endfunction

    // The twins carry the same flow, so they must decide alike. At
    // R = 65,535 a backlogged bucket of depth 1 loses one unit a pick, so the
    // first pick at the new rate leaves it as many units short of a token as
    // there were picks before it. At rate 1 it then takes one more cell after
    // a gap that long, and at a true rate of 0 none.
    function void check_twins(int first, int switch_slot, int last);
      int differ = 0;
      int gap_start = -1;
      int gap_end = -1;
      int run_length = 0;
      int picks_after;
      for (int slot = first; slot <= last; slot++)
        if (departed.exists(slot) && departed[slot][twin_ports[0]] != departed[slot][twin_ports[1]]) differ++;
      if (differ > 0) tb_error($sformatf("ports %0d (rate 0) and %0d (rate 1) decided differently in %0d slots",
                                         twin_ports[0], twin_ports[1], differ));
      for (int slot = switch_slot; slot <= last && gap_end < 0; slot++) begin
        if (gap_start < 0 && !departed[slot][twin_ports[0]]) gap_start = slot;
        if (gap_start >= 0 && departed[slot][twin_ports[0]]) gap_end = slot;
      end
      if (gap_start < 0) begin
        tb_error($sformatf("port %0d at rate 0 never paused after the switch", twin_ports[0]));
        return;
      end
      for (int slot = gap_start - 1; slot >= first && departed[slot][twin_ports[0]]; slot--) run_length++;
      picks_after = departures(twin_ports[0], gap_start, last);
      figure($sformatf("rate 0 and rate 1 twins: %0d differing slots in %0d; a run of %0d picks, a gap of slots %0d to %0d, %0d picks from the gap to slot %0d",
                       differ, last - first + 1, run_length, gap_start, gap_end - 1, picks_after, last));
      if (backlog_gaps(twin_ports[0], switch_slot, last) > 0)
        tb_error($sformatf("port %0d had nothing eligible in %0d slots after the switch", twin_ports[0],
                           backlog_gaps(twin_ports[0], switch_slot, last)));
      if (picks_after != 1)
        tb_error($sformatf("port %0d at rate 0 took %0d cells from its gap on, expected exactly 1", twin_ports[0], picks_after));
      else if (gap_end - gap_start != run_length - 1)
        tb_error($sformatf("port %0d at rate 0 waited %0d slots after a run of %0d picks, expected %0d", twin_ports[0],
                           gap_end - gap_start, run_length, run_length - 1));
    endfunction

    // Rate 0 at the drain's own scale, outside the test list because it runs
    // some 66,000 slots: of two cells of row drain_row at port 5 behind a
    // bucket of rate 0 and depth 1, the second waits 65,534 slots, and the
    // drain must pass its check within S1 + 65,537.
    task test_rate0_drain();
      int group = shaped_port[1] / NUM_OUTPUTS;
      int long_wait = 70000;
      set_modes("port");
      set_delays(2, 6);
      for (int other = 0; other < NUM_GROUPS; other++) plan.drain_time[other] = 150;
      bring_up();
      write_shape(shaped_port[1], PORT_BUCKET, 1, 0, 1);
      commit_all();
      shaped_from = shape_live;
      timed_groups = '0;
      timed_groups[group] = 1'b1;
      for (int other = 0; other < NUM_GROUPS; other++) env.regs.set_drain_timeout(other, long_wait);
      env.watchdog_slots = long_wait;
      env.ingress[drain_row].enqueue_unicast(shaped_port[1], 0, 2, 2);
      env.wait_slots(30);
      request_all(DRAIN_ENABLE, drain_row, 0);
      while (!env.drains_idle() && env.slot < shaped_from[group] + long_wait) env.wait_slots(500);
      env.wait_drains_idle(drain_wait);
      drain_times(0);
    endtask

    // Row drain_row and column drain_row hold nothing after the disable; the
    // port comes back and a crosspoint of the row fills to its limit
    task after_disable();
      logic [31:0] data;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.read(group, REG_PORT_EN_LO, data);
        if (data[drain_row] !== 1'b0) tb_error($sformatf("instance %0d PORT_EN_LO reads %h after the disable", group, data));
        for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
          if (env.slices.live_in(group, drain_row, output_number) != 0)
            tb_error($sformatf("instance %0d crosspoint (row %0d, output %0d) holds %0d live locations after the disable",
                               group, drain_row, output_number, env.slices.live_in(group, drain_row, output_number)));
      end
      for (int row = 0; row < NUM_INPUTS; row++)
        if (env.slices.live_in(owner_of(drain_row), row, drain_row % NUM_OUTPUTS) != 0)
          tb_error($sformatf("crosspoint (row %0d, port %0d) holds live locations after the flush", row, drain_row));
      if (env.cfg.port_enable[drain_row]) tb_error($sformatf("port %0d still enabled after its drains", drain_row));
      figure($sformatf("port %0d disabled in every instance; %0d cells of its own output flushed", drain_row,
                       env.model.discarded));
      request_all(DRAIN_ENABLE, drain_row, 1);
      env.wait_drains_idle(drain_wait);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      fill_crosspoint(drain_row, shaped_port[1]);
    endtask

    // The old setting stays, the row is granted again and carries traffic
    task after_abort();
      logic [31:0] data;
      int delivered_before[2];
      int ports[2] = '{6, 2};
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.read(group, REG_PORT_EN_LO, data);
        if (data[drain_row] !== 1'b1) tb_error($sformatf("instance %0d PORT_EN_LO reads %h after the abort", group, data));
        env.read_drain_status(group, data);
        if (data[1] !== 1'b1) tb_error($sformatf("instance %0d DRAIN_STATUS reads %h, ABORTED clear", group, data));
        env.apb.read(group, REG_IRQ_STATUS, data);
        if (data[IRQ_DRAIN_ABORT] !== 1'b1) tb_error($sformatf("instance %0d IRQ_STATUS reads %h, DRAIN_ABORT clear", group, data));
        env.apb.read(group, REG_COUNTERS + 4 * CNT_DRAIN_ABORT, data);
        if (data !== 32'd1) tb_error($sformatf("instance %0d CNT_DRAIN_ABORT reads %0d, expected 1", group, data));
      end
      env.wait_granted(grant_slots);
      for (int domain = 0; domain < NUM_DOMAINS; domain++)
        if (env.cfg.domain_live(drain_row, domain) && !env.cfg.domain_unused(domain) && !env.model.granted[drain_row][domain])
          tb_error($sformatf("input %0d domain %0d not granted after the abort", drain_row, domain));
      foreach (ports[index]) begin
        delivered_before[index] = env.model.delivered_port[ports[index]];
        env.ingress[drain_row].enqueue_unicast(ports[index], 0, 3, 16);
      end
      env.wait_slots(150);
      foreach (ports[index]) begin
        int served = env.model.delivered_port[ports[index]] - delivered_before[index];
        figure($sformatf("after the abort, port %0d delivered %0d of 16 cells of row %0d in 150 slots", ports[index], served,
                         drain_row));
        if (served != 16) tb_error($sformatf("port %0d delivered %0d of 16 cells after the abort", ports[index], served));
      end
    endtask

    // Multicast to every output of group 1 from rows 0 to 7, output 1 shaped;
    // two rows of unicast onto each other output and one onto the shaped one
    task test_mc_group();
      int group = 1;
      int shaped = group * NUM_OUTPUTS + 1;
      int rate = 8192;
      int depth = 2;
      int window = 1500;
      int first, last;
      int count_before[NUM_OUTPUTS], count_after[NUM_OUTPUTS];
      int slot_before[NUM_OUTPUTS], slot_after[NUM_OUTPUTS];
      int mc_served[NUM_OUTPUTS];
      int unicast_row = 8;
      set_modes("port");
      set_delays(2, 8);
      for (int other = 0; other < NUM_GROUPS; other++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[other][row] = other == group ? 8 : 0;
          plan.mc_limit[other][row] = 8;
        end
      bring_up();
      write_shape(shaped, PORT_BUCKET, 1, rate, depth);
      commit_all();

      for (int row = 0; row < 8; row++) begin
        feed_group[row] = group;
        feed_bitmap[row] = '0;
        feed_bitmap[row][NUM_OUTPUTS-1:0] = '1;
      end
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++) begin
        int port = group * NUM_OUTPUTS + output_number;
        int rows = port == shaped ? 1 : 2;
        for (int count = 0; count < rows; count++) begin
          env.ingress[unicast_row].source = SOURCE_PERMUTATION;
          env.ingress[unicast_row].load_ppm = 1000000;
          env.ingress[unicast_row].dest_port = port;
          env.ingress[unicast_row].class_low = 2;
          env.ingress[unicast_row].class_high = 2;
          unicast_row++;
        end
      end
      env.sources_on = 1;
      for (int row = 0; row < 8; row++) feeding[row] = 1;
      env.wait_slots(300);

      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        read_shaped(group * NUM_OUTPUTS + output_number, count_before[output_number], slot_before[output_number]);
      first = env.slot;
      env.model.busy_start = first;
      env.model.busy_end = first + window;
      env.wait_slots(window);
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        read_shaped(group * NUM_OUTPUTS + output_number, count_after[output_number], slot_after[output_number]);
      last = first + window - 1;
      stop_feeding();
      env.sources_on = 0;

      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++) begin
        int port = group * NUM_OUTPUTS + output_number;
        mc_served[output_number] = 0;
        for (int row = 0; row < 8; row++) mc_served[output_number] += env.model.window_departures[port][row];
        check_shaped_count(port, count_before[output_number], slot_before[output_number], count_after[output_number],
                           slot_after[output_number]);
      end
      check_rate(shaped, first, last, "shaped");
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++) begin
        int port = group * NUM_OUTPUTS + output_number;
        int busy = env.model.busy_slots[port];
        if (port == shaped) continue;
        figure($sformatf("port %0d beside the shaped port: busy in %.3f%% of %0d slots, %0d multicast copies against %0d at port %0d",
                         port, 100.0 * busy / window, window, mc_served[output_number], mc_served[shaped % NUM_OUTPUTS],
                         shaped));
        if (longint'(busy) * 1000 < longint'(window) * 995)
          tb_error($sformatf("port %0d busy in %0d of %0d slots beside the shaped port, below 99.5%%", port, busy, window));
        // copies of one address stay at most the pool apart
        if (mc_served[output_number] < mc_served[shaped % NUM_OUTPUTS] - 8 ||
            mc_served[output_number] > mc_served[shaped % NUM_OUTPUTS] + 8 * 8 + 8)
          tb_error($sformatf("port %0d served %0d multicast copies of the group, port %0d %0d", port,
                             mc_served[output_number], shaped, mc_served[shaped % NUM_OUTPUTS]));
      end
      if (mc_served[shaped % NUM_OUTPUTS] == 0) tb_error("the shaped port served no multicast copy in the window");
    endtask

    // Every input to a port of another instance at round trip 2 and limit 2,
    // as in review_perm_rtt2. In each instance output 0 has its buckets
    // disabled, output 1 runs at the top rate and outputs 2 and 3 are shaped.
    int neighbour_rate[NUM_GROUPS][2] = '{'{16384, 40000}, '{3000, 65535}, '{32768, 0}, '{49152, 20000}};
    int neighbour_depth[NUM_GROUPS][2] = '{'{1, 8}, '{4, 1}, '{2, 4}, '{1, 16}};

    task test_neighbours();
      int window = 3000;
      int order[NUM_PORTS];
      bit crossing;
      int first, last;
      int count_before[NUM_PORTS], count_after[NUM_PORTS];
      int slot_before[NUM_PORTS], slot_after[NUM_PORTS];
      int worst[2] = '{1 << 30, 1 << 30};
      int worst_port[2] = '{-1, -1};
      set_modes("port");
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.cfg.header_delay[row] = 0;
        env.cfg.credit_delay[row] = 0;
      end
      for (int port = 0; port < NUM_PORTS; port++) order[port] = port;
      do begin
        for (int index = NUM_PORTS - 1; index > 0; index--) begin
          int other = rng.below(index + 1);
          int keep = order[index];
          order[index] = order[other];
          order[other] = keep;
        end
        crossing = 1;
        for (int row = 0; row < NUM_INPUTS; row++) if (order[row] / NUM_OUTPUTS == row / NUM_OUTPUTS) crossing = 0;
      end while (!crossing);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].source = SOURCE_PERMUTATION;
        env.ingress[row].load_ppm = 1000000;
        env.ingress[row].dest_port = order[row];
        env.ingress[row].dest_subport = 0;
        env.ingress[row].class_low = 1;
        env.ingress[row].class_high = 1;
        plan.uc_limit[order[row]] = 2;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[order[row]][area] = 255;
      end
      // refresh turns hold a credit back, so they stay out of the window
      for (int group = 0; group < NUM_GROUPS; group++) plan.refresh_period[group] = 65535;
      bring_up();
      for (int group = 0; group < NUM_GROUPS; group++) begin
        write_shape(group * NUM_OUTPUTS + 1, PORT_BUCKET, 1, SHAPE_RATE_MAX, 1);
        for (int index = 0; index < 2; index++)
          write_shape(group * NUM_OUTPUTS + 2 + index, PORT_BUCKET, 1, neighbour_rate[group][index],
                      neighbour_depth[group][index]);
      end
      commit_all();

      env.sources_on = 1;
      env.wait_slots(100);
      for (int port = 0; port < NUM_PORTS; port++) read_shaped(port, count_before[port], slot_before[port]);
      first = env.slot;
      env.model.busy_start = first;
      env.model.busy_end = first + window;
      env.wait_slots(window);
      for (int port = 0; port < NUM_PORTS; port++) read_shaped(port, count_after[port], slot_after[port]);
      last = first + window - 1;
      env.sources_on = 0;

      for (int port = 0; port < NUM_PORTS; port++) begin
        int kind = port % NUM_OUTPUTS;
        check_shaped_count(port, count_before[port], slot_before[port], count_after[port], slot_after[port]);
        if (kind >= 2) begin
          check_rate(port, first, last, "neighbour");
          continue;
        end
        if (env.model.busy_slots[port] < worst[kind]) begin
          worst[kind] = env.model.busy_slots[port];
          worst_port[kind] = port;
        end
        if (kind == 1 && count_after[port] != count_before[port])
          tb_error($sformatf("CNT_SHAPED of port %0d at the top rate rose by %0d", port, count_after[port] - count_before[port]));
      end
      figure($sformatf("every input to a port of another instance, round trip 2, credit limit 2; window %0d slots", window));
      for (int kind = 0; kind < 2; kind++) begin
        figure($sformatf("least busy %s port %0d at %.3f%% (target 99.50%%)", kind ? "top-rate" : "unshaped", worst_port[kind],
                         100.0 * worst[kind] / window));
        if (longint'(worst[kind]) * 1000 < longint'(window) * 995)
          tb_error($sformatf("port %0d busy in %0d of %0d slots beside shaped neighbours, below 99.5%%", worst_port[kind],
                             worst[kind], window));
      end

      // the rate-0 bucket would hold its backlog for good
      for (int port = 0; port < NUM_PORTS; port++) if (port % NUM_OUTPUTS != 0) write_shape(port, PORT_BUCKET, 0, 0, 1);
      commit_all();
    endtask
  endclass

  function automatic bit owns(string name);
    case (name)
      "shape_drain_disable", "shape_drain_timeout", "shape_mc_group", "shape_neighbours_perm": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_test(virtual rdg_chip_if vif, longint unsigned seed, string name);
    rdg_shape_drain_test test = new(vif, seed);
    test.run(name);
  endtask
endpackage
