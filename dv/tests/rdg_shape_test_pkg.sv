// Chip-level tests of output rate shaping, chosen by +test=NAME
//
// Other shaping tests can use the same pieces: env.shape_regs.set(port,
// bucket, enable, rate, depth) writes SHAPE[o][b] of a global port and the
// model's shadow, env.shape_regs.commit() makes the shadows live from the
// next slot in the chip and in the model, and env.shape_regs.check_shaped()
// reads CNT_SHAPED of every output against the model. env.model.shape keeps
// every bucket as the model sees it (held(), conforms(), shaped[]).

package rdg_shape_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;
  import rdg_chip_test_pkg::*;
  import rdg_class_test_pkg::*;

  function automatic bit owns(string name);
    return name inside {"shape_port_rates", "shape_subport_turns", "shape_depth1", "shape_class_shares",
                        "shape_commit", "shape_reset_mid"};
  endfunction

  class rdg_shape_test extends rdg_class_test;
    rdg_shape_regs shape_regs;
    rdg_shape_model shape;
    int shape_measure_start;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      shape_regs = env.shape_regs;
      shape = env.model.shape;
    endfunction

    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
        feed();
      join_none
      case (name)
        "shape_port_rates": test_port_rates();
        "shape_subport_turns": test_subport_turns();
        "shape_depth1": test_depth1();
        "shape_class_shares": test_class_shares();
        "shape_commit": test_commit();
        "shape_reset_mid": test_reset_mid();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish_shaped();
    endtask

    task finish_shaped();
      env.wait_drained(drain_timeout);
      env.model.final_check();
      env.check_counters();
      shape_regs.check_shaped(name);
      env.report();
      tb_info($sformatf("%s: %0d departures against non-conforming buckets, %0d idle slots with an open destination",
                        name, shape.nonconform_departures, idle_open_total()));
      tb_info($sformatf("%s: shaping cover points without a hit in this run:%s", name, shape.cover_missing()));
      if (error_count == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED with %0d errors", error_count);
        $fatal(1, "%0d errors", error_count);
      end
    endtask

    function int idle_open_total();
      int count = 0;
      for (int port = 0; port < NUM_PORTS; port++) count += shape.idle_open[port];
      return count;
    endfunction

    // Set-up
    // Every output fed by the four rows of its group through the closed
    // loop of the class tests, egress credit never short, round trip 2
    task start_fed(string modes, int depth, int mc_depth);
      set_modes(modes);
      set_delays(2, 2);
      if (mc_depth > 0)
        for (int group = 0; group < NUM_GROUPS; group++)
          for (int row = 0; row < NUM_INPUTS; row++) begin
            plan.mc_area[group][row] = 8;
            plan.mc_limit[group][row] = 8;
          end
      bring_up();
      feed_quads();
      feed_subports = '1;
      feed_depth = '{default: 0};
      feed_depth[0] = depth;
      feed_mc_depth = '{default: 0};
      feed_mc_depth[0] = mc_depth;
      if (mc_depth > 0)
        for (int row = 0; row < NUM_INPUTS; row++) feed_mc_bitmap[row][row / NUM_OUTPUTS] = '1;
      feeding = 1;
    endtask

    task measure_window(int warm_slots, int length);
      env.wait_slots(warm_slots);
      shape_measure_start = env.slot + 2;
      shape.measure(shape_measure_start, shape_measure_start + length);
      env.model.busy_start = shape_measure_start;
      env.model.busy_end = shape_measure_start + length;
      env.wait_slots(length + 4);
    endtask

    // Shaping off again, so that the queues drain at full rate
    task stop_shaping();
      shape_regs.disable_all();
      shape_regs.commit();
      feeding = 0;
    endtask

    // Checks of the measured slots
    function bit backlogged(int port, int dest);
      return shape.window_starved[port][dest] == 0;
    endfunction

    // Departures of an output whose port bucket is its only limit: the
    // model's count, and the bounds of the bucket arithmetic. A backlogged
    // bucket ends the window with less than D + 1 cells.
    function void check_port_bucket(int port, string test_name);
      shape_setting_t setting = shape.setting(port, PORT_BUCKET);
      int length = shape.measure_end - shape.measure_start;
      int seen = shape.window_decisions[port];
      int predicted = shape.window_predicted[port];
      longint most = shape.bound(port, PORT_BUCKET);
      longint least = most - setting.depth - 1;
      if (most > length) most = length;
      if (least > length) least = length;
      if (!setting.enable) begin
        most = length;
        least = length;
      end
      tb_info($sformatf("%s: port %0d %s departures %0d model %0d (bucket allows %0d to %0d of %0d slots)",
                        test_name, port, setting.enable ? $sformatf("R=%0d D=%0d", setting.rate, setting.depth)
                                                        : "unshaped", seen, predicted, least, most, length));
      if (seen != predicted)
        tb_error($sformatf("port %0d: %0d departures in the measured slots, model %0d", port, seen, predicted));
      if (!backlogged(port, 0)) begin
        tb_error($sformatf("port %0d ran out of cells in %0d measured slots, so the bucket was not its only limit",
                           port, shape.window_starved[port][0]));
        return;
      end
      if (seen > most || seen < least)
        tb_error($sformatf("port %0d: %0d departures, bucket arithmetic allows %0d to %0d", port, seen, least, most));
    endfunction

    // A bucket that limits a backlogged destination and never reaches its
    // clamp is charged exactly what its arithmetic allows, less what it
    // holds at the end (D + 1 cells at most)
    function void check_bucket_exact(int port, int bucket, string test_name);
      shape_setting_t setting = shape.setting(port, bucket);
      longint most = shape.bound(port, bucket);
      longint least = most - setting.depth - 1;
      tb_info($sformatf("%s: port %0d bucket %0d R=%0d D=%0d charged %0d (arithmetic allows %0d to %0d)", test_name,
                        port, bucket, setting.rate, setting.depth, shape.window_charged[port][bucket], least, most));
      if (shape.window_charged[port][bucket] > most || shape.window_charged[port][bucket] < least)
        tb_error($sformatf("port %0d bucket %0d: %0d cells charged, arithmetic allows %0d to %0d", port, bucket,
                           shape.window_charged[port][bucket], least, most));
    endfunction

    // Cells charged to every enabled bucket stay within its arithmetic
    function void check_bucket_bounds(int port);
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        longint most;
        if (!shape.window_enabled[port][bucket]) continue;
        most = shape.bound(port, bucket);
        if (shape.window_charged[port][bucket] > most)
          tb_error($sformatf("port %0d bucket %0d: %0d cells charged in the measured slots, at most %0d allowed", port,
                             bucket, shape.window_charged[port][bucket], most));
      end
    endfunction

    // Tests

    // Port mode, every output saturated, the port buckets at several rates
    // and depths; the last output unshaped
    task test_port_rates();
      int rates[5] = '{65536, 49152, 32768, 16000, 1};
      int depths[3] = '{1, 2, 255};
      start_fed("port", 4, 0);
      for (int port = 0; port < NUM_PORTS - 1; port++)
        shape_regs.set(port, PORT_BUCKET, 1, rates[port % 5], depths[port / 5]);
      shape_regs.commit();
      measure_window(1500, measure_slots);
      for (int port = 0; port < NUM_PORTS; port++) check_port_bucket(port, name);
      stop_shaping();
    endtask

    // Depth 1 at R = 65,535, 49,152, 16,000 and 65,536, one of each per
    // group, on outputs that change from group to group
    task test_depth1();
      int rates[4] = '{65535, 49152, 16000, 65536};
      start_fed("port", 4, 0);
      for (int port = 0; port < NUM_PORTS; port++)
        shape_regs.set(port, PORT_BUCKET, 1, rates[(port + port / NUM_OUTPUTS) % 4], 1);
      shape_regs.commit();
      measure_window(400, measure_slots);
      for (int port = 0; port < NUM_PORTS; port++) begin
        check_port_bucket(port, name);
        if (shape.setting(port, PORT_BUCKET).rate == SHAPE_RATE_MAX && shape.window_decisions[port] != measure_slots)
          tb_error($sformatf("port %0d at R=65536 picked in %0d of %0d slots", port, shape.window_decisions[port],
                             measure_slots));
      end
      stop_shaping();
    endtask

    // Sub-port mode with all four sub-ports and multicast backlogged. Groups
    // 0 and 1 shape the port alone at R = 32,768 and 16,384, so the turns
    // run SP0, MC, SP1, MC, ... over the decisions that the bucket allows.
    // Groups 2 and 3 add sub-port buckets whose rates add up to more than
    // the port's, and both levels must hold. Sub-port 0 gets less there
    // than its turns would give it (1/32 against 1/16 of the slots, and
    // 1/64 against 1/32), so its own bucket limits it, while the port
    // bucket limits the output.
    task test_subport_turns();
      int port_rate[NUM_GROUPS] = '{32768, 16384, 32768, 16384};
      int port_depth[NUM_GROUPS] = '{1, 2, 4, 4};
      int subport_rates[2][NUM_SUBPORTS] = '{'{2048, 4096, 16384, 32768}, '{1024, 8192, 2048, 16384}};
      real worst = 0.0;
      start_fed("subport", 2, 4);
      for (int port = 0; port < NUM_PORTS; port++) begin
        int group = port / NUM_OUTPUTS;
        shape_regs.set(port, PORT_BUCKET, 1, port_rate[group], port_depth[group]);
        if (group >= 2)
          for (int subport = 0; subport < NUM_SUBPORTS; subport++)
            shape_regs.set(port, 1 + subport, 1, subport_rates[group - 2][subport], 2);
      end
      shape_regs.commit();
      measure_window(600, measure_slots);
      for (int port = 0; port < NUM_PORTS; port++) begin
        int group = port / NUM_OUTPUTS;
        string line = "";
        for (int dest = 0; dest < NUM_AREAS; dest++) begin
          line = {line, $sformatf(" %s %0d", dest == MC_AREA_INDEX ? "MC" : $sformatf("SP%0d", dest),
                                  shape.window_dest[port][dest])};
          if (!backlogged(port, dest))
            tb_error($sformatf("port %0d destination %0d ran out of cells in %0d measured slots", port, dest,
                               shape.window_starved[port][dest]));
        end
        tb_info($sformatf("%s: port %0d R=%0d departures %0d model %0d:%s", name, port, port_rate[group],
                          shape.window_decisions[port], shape.window_predicted[port], line));
        if (shape.window_decisions[port] != shape.window_predicted[port])
          tb_error($sformatf("port %0d: %0d departures in the measured slots, model %0d", port,
                             shape.window_decisions[port], shape.window_predicted[port]));
        check_bucket_bounds(port);
        if (group >= 2) begin
          check_bucket_exact(port, PORT_BUCKET, name);
          check_bucket_exact(port, 1, name);
          continue;
        end

        // the port bucket alone: turn order and shares of the slots
        if (shape.window_order_errors[port] != 0)
          tb_error($sformatf("port %0d: %0d decisions out of the turn order", port, shape.window_order_errors[port]));
        for (int dest = 0; dest < NUM_AREAS; dest++) begin
          real expected = real'(measure_slots) * port_rate[group] / 65536.0 / (dest == MC_AREA_INDEX ? 2 : 8);
          real deviation = shape.window_dest[port][dest] - expected;
          if (deviation < 0) deviation = -deviation;
          deviation = deviation / expected;
          if (deviation > worst) worst = deviation;
          if (deviation > 0.02)
            tb_error($sformatf("port %0d destination %0d: %0d departures, expected %.1f", port, dest,
                               shape.window_dest[port][dest], expected));
        end
      end
      tb_info($sformatf("%s: largest destination share deviation at R=32768 and 16384: %.2f%% (limit 2%%)", name,
                        100.0 * worst));
      stop_shaping();
    endtask

    // Class 0 strict floods every output beside weighted classes 1 to 3
    // with minimums, as in the class tests, with the port bucket shaping
    // the output. The class shares are shares of the shaped service.
    task test_class_shares();
      int rates[4] = '{49152, 32768, 16384, 40000};
      int depths[4] = '{1, 4, 16, 2};
      int start;
      class_mode = 8'b1111_0001;
      class_min_bw = '{0, 26, 51, 13, 0, 0, 0, 0};
      set_modes("port");
      set_delays(2, 2);
      bring_up();
      program_classes();
      feed_quads();
      feed_subports = 4'b0001;
      feed_depth = '{3, 3, 3, 3, 0, 0, 0, 0};
      feeding = 1;
      for (int port = 0; port < NUM_PORTS; port++)
        shape_regs.set(port, PORT_BUCKET, 1, rates[(port + port / NUM_OUTPUTS) % 4], depths[port % 4]);
      shape_regs.commit();
      env.wait_slots(400);
      start = env.slot + 2;
      env.model.classes.measure(start, start + measure_slots, window_slots);
      shape.measure(start, start + measure_slots);
      env.model.busy_start = start;
      env.model.busy_end = start + measure_slots;
      env.wait_slots(measure_slots + 4);
      worst_class = 0.0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        check_port_bucket(port, name);
        check_class_shares(port, 0, port < 4);
        check_windows(port, 0, port == 0);
      end
      tb_info($sformatf("%s: largest class share deviation over all ports: %.2f%% of the specified share (limit 2%%)",
                        name, 100.0 * worst_class));
      check_all_queue_shares(1, 0);
      report_bound();
      stop_shaping();
    endtask

    // Settings committed under traffic: enables, disables, rate and depth
    // changes of port and sub-port buckets, special values and partial
    // writes. The model takes each commit at the slot boundary after the
    // COMMIT write, so a commit that acts a slot early or late shows as a
    // decision that differs from the model's.
    task test_commit();
      start_fed("half", 2, 2);
      env.wait_slots(200);

      // the first round enables sub-port buckets of port-mode outputs,
      // which no cell is charged to, so that their clamp cuts
      for (int port = 0; port < NUM_PORTS; port++)
        if (!env.cfg.subport_mode[port])
          shape_regs.set(port, 1 + rng.below(NUM_SUBPORTS), 1, port % 2 ? 30000 : 65536, port % 2 ? 3 : 0);
      shape_regs.commit();
      env.wait_slots(100);

      for (int round = 0; round < 12; round++) begin
        bit [NUM_GROUPS-1:0] groups = round < 4 ? '1 : NUM_GROUPS'(rng.range(1, (1 << NUM_GROUPS) - 1));
        int changed = 0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (!groups[port / NUM_OUTPUTS] || !rng.chance(600000)) continue;
          random_change(port, PORT_BUCKET, round);
          changed++;
          if (env.cfg.subport_mode[port] && rng.chance(700000)) random_change(port, 1 + rng.below(NUM_SUBPORTS), round);
        end
        shape_regs.check_shadows($sformatf("before commit %0d", round));
        shape_regs.commit(groups);
        tb_info($sformatf("%s: commit %0d of %0d changed outputs in groups %b", name, round, changed, groups));
        env.wait_slots(rng.range(120, 400));
      end
      stop_shaping();
      shape_regs.check_shadows("after the last commit");
    endtask

    // One change of a bucket's settings. Rates and depths come from the
    // edges (0, 1, 65,536, a write above it, 255), from a few steps and at
    // random; some writes touch one byte only.
    task random_change(int port, int bucket, int round);
      logic [31:0] word = shape.shadow[port][bucket];
      int rate_choices[8] = '{0, 1, 16384, 32768, 49152, 65535, 65536, 131071};
      int choice = rng.below(10);
      int rate = rng.chance(500000) ? rate_choices[rng.below(8)] : rng.range(2, 65535);
      int depth = rng.chance(500000) ? rng.below(4) : rng.range(4, 255);
      // a slow bucket gets a high rate after a round, so that its cells drain
      if (round % 3 == 2 && word[16:0] < 16384) rate = 65536 - rng.below(20000);
      case (choice)
        0: shape_regs.write(port, bucket, '0, 4'b0100);
        1: shape_regs.write(port, bucket, {8'(depth), 24'h0}, 4'b1000);
        2: shape_regs.write(port, bucket, {8'h00, 8'h10, 16'(rate)}, 4'b0011);
        3: shape_regs.write(port, bucket, {8'(depth), 8'h10, 16'(rate)}, 4'b0110);
        default: shape_regs.write(port, bucket, {8'(depth), 7'h00, 1'b1, 3'b000, 17'(rate)});
      endcase
    endtask

    // Every port bucket, and one sub-port bucket of each sub-port mode
    // output, at a random rate and depth
    task shape_random();
      for (int port = 0; port < NUM_PORTS; port++) begin
        shape_regs.set(port, PORT_BUCKET, 1, rng.range(8192, 40000), rng.range(1, 8));
        if (env.cfg.subport_mode[port]) shape_regs.set(port, 1 + rng.below(NUM_SUBPORTS), 1, rng.range(4096, 20000), 2);
      end
      shape_regs.commit();
    endtask

    // A shaped output disabled with cells queued behind a bucket of rate 0
    // flushes them; then a reset in mid-traffic with buckets enabled, an
    // access in the first clock after it, and traffic under the reset
    // values, which must be unshaped. The other outputs are unshaped during
    // the disable, because its empty check waits for the cells of the row
    // in every column, at the rates of their buckets.
    task test_reset_mid();
      int port = 6;
      int group = port / NUM_OUTPUTS;
      int output_index;
      int bucket;
      logic [31:0] data;
      bit error;
      set_modes("random");
      set_delays(2, 8);
      for (int index = 0; index < NUM_GROUPS; index++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[index][row] = 8;
          plan.mc_limit[index][row] = 8;
        end
      bring_up();
      set_sources(SOURCE_UNIFORM, 700000, 0, 3);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].multicast_ppm = 200000;
      shape_random();
      env.sources_on = 1;
      env.wait_slots(500);

      // cells held behind a bucket of rate 0, then the port is disabled
      shape_regs.disable_all();
      shape_regs.set(port, PORT_BUCKET, 1, 0, 1);
      shape_regs.commit();
      for (int row = 0; row < 4; row++) env.ingress[row].enqueue_unicast(port, 0, 1, 4);
      env.wait_slots(60);
      tb_info($sformatf("%s: port %0d holds %0d cells behind its bucket before the disable", name, port,
                        env.model.port_queued[port]));
      if (env.model.port_queued[port] == 0) tb_error($sformatf("port %0d holds no cell to flush", port));
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask[port] = 1'b0;
      for (int index = 0; index < NUM_GROUPS; index++) env.drain_request(index, DRAIN_ENABLE, port, 0);
      env.wait_drains_idle(3000);
      if (env.cfg.port_enable[port]) tb_error($sformatf("port %0d still enabled after its drains", port));
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
      shape_random();
      env.wait_slots(300);

      // reset at a random phase, with an access in the first clock after it
      output_index = rng.below(NUM_OUTPUTS);
      bucket = rng.below(NUM_BUCKETS);
      env.sources_on = 0;
      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1 + rng.below(SLOT_CYCLES);
      env.reset_release_cycle = env.reset_assert_cycle + rng.range(1, 20);
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      env.apb.access(0, group, REG_SHAPE + 32 * output_index + 4 * bucket, 0, 0, data, error);
      if (data !== SHAPE_RESET || error)
        tb_error($sformatf("SHAPE[%0d][%0d] read in the first clock after reset gave %h, error %0d", output_index,
                           bucket, data, error));
      else tb_info($sformatf("%s: SHAPE[%0d][%0d] reads %h in the first clock after reset", name, output_index, bucket,
                             data));
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = '1;

      env.regs.wait_init_done();
      shape_regs.check_shadows("after reset");
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
      shape_regs.check_shadows("after the bring-up");
      traffic(1500);
    endtask
  endclass
endpackage
