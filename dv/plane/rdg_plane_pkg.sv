// Two-plane chip tests: plane switch-over, chosen by +test=NAME

package rdg_plane_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  localparam int PLANE_X = 0;
  localparam int PLANE_Y = 1;

  `include "rdg_plane_env.svh"
  `include "rdg_plane_bench.svh"

  class rdg_plane_test;
    rdg_plane_env planes[2];
    rdg_plane_bench bench;
    rdg_cfg plan;
    rdg_rand rng;
    string name;
    bit [NUM_PORTS-1:0] enables = '1;
    int switch_window = 64;
    int switch_timeout = 3000;
    int forced_offset[NUM_INPUTS];
    int switches_done;
    int switch_slots_max;
    bit excused[int unsigned];

    function new(virtual rdg_chip_if vif_x, virtual rdg_chip_if vif_y, longint unsigned seed);
      planes[PLANE_X] = new(vif_x, seed, PLANE_X);
      planes[PLANE_Y] = new(vif_y, seed + 7777, PLANE_Y);
      bench = new(planes[PLANE_X], planes[PLANE_Y], seed);
      rng = new(seed * 13 + 5);
      plan = new();
      for (int group = 0; group < NUM_GROUPS; group++) begin
        plan.drain_time[group] = 64;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = 8;
          plan.mc_limit[group][row] = 8;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = XP_DEPTH;
        plan.subport_mode[port] = rng.below(2);
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 32;
      end
      for (int row = 0; row < NUM_INPUTS; row++) forced_offset[row] = -1;
    endfunction

    // Each plane has links of its own
    function void set_delays(int round_trip_low, int round_trip_high);
      foreach (planes[plane])
        for (int row = 0; row < NUM_INPUTS; row++) begin
          int round_trip = rng.range(round_trip_low, round_trip_high);
          int header_delay = rng.range(0, round_trip - 2);
          planes[plane].cfg.header_delay[row] = header_delay;
          planes[plane].cfg.credit_delay[row] = round_trip - 2 - header_delay;
        end
    endfunction

    // Flow
    task bring_up_plane(int plane);
      rdg_plane_env env = planes[plane];
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
    endtask

    task bring_up();
      fork
        planes[PLANE_X].reset_chip();
        planes[PLANE_Y].reset_chip();
      join
      fork
        bring_up_plane(PLANE_X);
        bring_up_plane(PLANE_Y);
      join
    endtask

    task wait_slots(int count);
      planes[PLANE_X].wait_slots(count);
    endtask

    function void sources(bit on);
      planes[PLANE_X].sources_on = on;
      planes[PLANE_Y].sources_on = on;
    endfunction

    // Every input switches at its own slot within the window, and the
    // switch-over ends when every egress reader has moved to the new plane
    task switch_over(int to);
      int start = bench.now();
      int last_slot = start;
      if (bench.target == to && bench.switch_done()) return;
      bench.target = to;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int offset = forced_offset[row] >= 0 ? forced_offset[row] : rng.below(switch_window);
        if (bench.active[row] == to) continue;
        bench.schedule_switch(to, row, start + 2 + offset);
      end
      while (!bench.switch_done() && bench.now() - start < switch_timeout) wait_slots(1);
      if (!bench.switch_done()) begin
        tb_error($sformatf("switch-over to %s not complete after %0d slots", planes[to].label, switch_timeout));
        for (int port = 0; port < NUM_PORTS; port++)
          if (bench.reading[port] != to)
            tb_info($sformatf("port %0d still reads %s, %0d cells held there", port, planes[bench.reading[port]].label,
                              planes[bench.reading[port]].egress[port].held()));
        return;
      end
      switches_done++;
      if (bench.now() - start > switch_slots_max) switch_slots_max = bench.now() - start;
    endtask

    task finish(int timeout_slots = 6000);
      int start = bench.now();
      sources(0);
      while (!(planes[PLANE_X].model.drained() && planes[PLANE_Y].model.drained() && bench.lines_idle()) &&
             bench.now() - start < timeout_slots)
        wait_slots(1);
      if (!(planes[PLANE_X].model.drained() && planes[PLANE_Y].model.drained() && bench.lines_idle()))
        tb_error($sformatf("traffic did not drain in %0d slots", timeout_slots));
      wait_slots(8);
      foreach (planes[plane]) begin
        tb_info($sformatf("%s:", planes[plane].label));
        planes[plane].model.final_check();
        check_plane_regs(plane);
        planes[plane].check_counters();
        planes[plane].report();
      end
      bench.final_check(excused);
      bench.report();
      tb_info($sformatf("%0d switch-overs, the longest %0d slots from its start to the last egress read switched",
                        switches_done, switch_slots_max));
      if (bench.drained_checks == 0 && !bench.follow_prediction) tb_error("no drained bit was checked");
      if (error_count == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED with %0d errors", error_count);
        $fatal(1, "%0d errors", error_count);
      end
    endtask

    // PLANE_LEFT_LO and _HI, PLANE_DRAINED and IRQ_STATUS.PLANE_DRAINED
    // against our prediction, read while nothing changes
    task check_plane_regs(int plane);
      rdg_plane_env env = planes[plane];
      logic [31:0] data;
      bit known;
      bit [NUM_INPUTS-1:0] expected_left = bench.left_bits(plane, known);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.read(group, REG_PLANE_LEFT_LO, data);
        if (known && data !== 32'(expected_left))
          tb_error($sformatf("%s instance %0d PLANE_LEFT_LO reads %h, expected %h", env.label, group, data, 32'(expected_left)));
        env.apb.read(group, REG_PLANE_LEFT_HI, data);
        if (data !== 32'h0)
          tb_error($sformatf("%s instance %0d PLANE_LEFT_HI reads %h, expected 0", env.label, group, data));
        env.apb.read(group, REG_PLANE_DRAINED, data);
        for (int index = 0; index < NUM_OUTPUTS; index++) begin
          int expected = bench.drained_now[plane][group * NUM_OUTPUTS + index];
          if (expected >= 0 && data[index] !== 1'(expected))
            tb_error($sformatf("%s instance %0d PLANE_DRAINED reads %h, bit %0d expected %0d", env.label, group, data,
                               index, expected));
        end
        env.apb.read(group, REG_IRQ_STATUS, data);
        if (!bench.rise_unsure[plane][group] && data[IRQ_PLANE_DRAINED] !== (bench.drained_rises[plane][group] > 0))
          tb_error($sformatf("%s instance %0d IRQ_STATUS.PLANE_DRAINED reads %b after %0d rises of the drained AND",
                             env.label, group, data[IRQ_PLANE_DRAINED], bench.drained_rises[plane][group]));
      end
    endtask

    // Reset of one plane released in a phase 0 clock, so that both planes
    // keep one slot count, and a register read in the first clock after it
    task reset_plane(int plane, output logic [31:0] first_read);
      rdg_plane_env env = planes[plane];
      bit error;
      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1;
      env.reset_release_cycle = env.next_cycle_in_phase(0);
      while (env.reset_release_cycle < env.cycle + 20) env.reset_release_cycle += SLOT_CYCLES;
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      env.apb.access(0, 1, REG_PLANE_DRAINED, 0, 0, first_read, error);
      if (error) tb_error($sformatf("%s: PLANE_DRAINED read in the first clock after reset gave pslverr", env.label));
      if (first_read[NUM_OUTPUTS-1:0] !== '1)
        tb_error($sformatf("%s: PLANE_DRAINED reads %h in the first clock after reset, reset value all ones",
                           env.label, first_read));
    endtask

    // Tests
    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      foreach (planes[plane]) planes[plane].drive_idle();
      fork
        bench.run();
      join_none
      if ($test$plusargs("follow_prediction")) bench.follow_prediction = 1;
      case (name)
        "plane2_switch20": test_switches(20);
        "plane2_idle_input": test_idle_input();
        "plane2_marker_crc": test_marker_crc();
        "plane2_neighbours": test_neighbours();
        "plane2_mc_all": test_mc_all();
        "plane2_shaper_credit": test_shaper_credit();
        "plane2_mode_resize": test_mode_resize();
        "plane2_share_recall": test_share_recall();
        "plane2_strobe_phase": test_strobe_phase();
        "plane2_reset_standby": test_reset_standby();
        "plane2_reset_old": test_reset_old();
        "plane2_disable_silent": test_disable_silent();
        "plane2_fence": test_fence();
        "plane2_disable_abort": test_disable_abort();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish();
    endtask

    task warm_up(int slots = 60);
      sources(1);
      wait_slots(slots);
    endtask

    task test_switches(int count);
      set_delays(2, 16);
      bring_up();
      warm_up();
      for (int index = 0; index < count; index++) begin
        switch_over(1 - bench.target);
        wait_slots(rng.range(5, 40));
      end
    endtask

    // One input idle through the first switch-over sends during the switch
    // back, where it switches last
    task test_idle_input();
      int quiet = rng.below(NUM_INPUTS);
      set_delays(2, 12);
      bring_up();
      warm_up();
      bench.source_on[quiet] = 0;
      while (!planes[bench.active[quiet]].ingress[quiet].idle()) wait_slots(1);
      switch_over(PLANE_Y);
      bench.source_on[quiet] = 1;
      forced_offset[quiet] = switch_window - 1;
      wait_slots(10);
      bench.forget_drained(PLANE_Y);
      switch_over(PLANE_X);
      forced_offset[quiet] = -1;
      tb_info($sformatf("input %0d left plane Y in slot %0d", quiet, bench.left_set_slot[PLANE_Y][quiet]));
      for (int port = 0; port < NUM_PORTS; port++)
        if (bench.first_drained_slot[PLANE_Y][port] < bench.left_set_slot[PLANE_Y][quiet])
          tb_error($sformatf("port %0d of plane Y drained in slot %0d, before the markers of input %0d", port,
                             bench.first_drained_slot[PLANE_Y][port], quiet));
    endtask

    // A marker with a CRC error on the standby plane and on the old plane
    // during a switch-over counts and resyncs as any header CRC error
    task test_marker_crc();
      int victims[2];
      int repeats = 2 * NUM_DOMAINS;
      int period = plan.refresh_period[0];
      int round_trip = 0;
      set_delays(2, 10);
      // A CRC error resyncs its row in all four instances, which freezes
      // every domain of the input at once. The drain time must cover the
      // revokes of all of them (W + R - 3 with n = NUM_DOMAINS), or a domain
      // can be granted before its revoke has reached the interface.
      foreach (planes[plane])
        for (int row = 0; row < NUM_INPUTS; row++)
          if (planes[plane].cfg.round_trip(row) > round_trip) round_trip = planes[plane].cfg.round_trip(row);
      for (int group = 0; group < NUM_GROUPS; group++)
        plan.drain_time[group] = repeats + (repeats + period - 2) / (period - 1) + (round_trip > 3 ? round_trip - 3 : 0);
      bring_up();
      warm_up();
      victims[0] = rng.below(NUM_INPUTS);
      victims[1] = (victims[0] + 1 + rng.below(NUM_INPUTS - 1)) % NUM_INPUTS;
      planes[PLANE_Y].ingress[victims[0]].marker_crc_errors = 1;
      wait_slots(300);
      fork
        switch_over(PLANE_Y);
        begin
          wait_slots(switch_window + 4);
          planes[PLANE_X].ingress[victims[1]].marker_crc_errors = 1;
        end
      join
      wait_slots(300);
      if (planes[PLANE_Y].ingress[victims[0]].bad_markers_sent + planes[PLANE_X].ingress[victims[1]].bad_markers_sent != 2)
        tb_error("the two markers with a CRC error were not both sent");
      switch_over(PLANE_X);
    endtask

    // Every input sends a cell in the slot before its switch, so a cell and
    // a marker of one input meet in neighbouring slots on both planes
    task test_neighbours();
      int cell_before[2];
      set_delays(2, 8);
      bring_up();
      bench.load_ppm = 1000000;
      bench.mean_burst = 4;
      warm_up(100);
      for (int index = 0; index < 4; index++) begin
        int to = 1 - bench.target;
        int start = bench.now();
        fork
          switch_over(to);
          count_neighbours(1 - to, start, cell_before[index % 2]);
        join
      end
      tb_info($sformatf("inputs with a cell in the slot before their marker: %0d and %0d of %0d per switch pair",
                        cell_before[0], cell_before[1], 2 * NUM_INPUTS));
      if (cell_before[0] + cell_before[1] < 4 * NUM_INPUTS * 9 / 10)
        tb_error("fewer than 90% of the switches had a cell in the slot before the marker");
    endtask

    task count_neighbours(int from, int start, inout int count);
      bit seen[NUM_INPUTS];
      int done = 0;
      while (done < NUM_INPUTS && bench.now() - start < switch_window + 40) begin
        @(posedge planes[from].vif.clk);
        if (planes[from].phase != PH_HEADER) continue;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          rdg_cell item = planes[from].model.arrival_cell[planes[from].slot % RING][row];
          rdg_cell previous = planes[from].model.arrival_cell[(planes[from].slot + RING - 1) % RING][row];
          if (seen[row] || item == null || !item.marker) continue;
          seen[row] = 1;
          done++;
          if (previous != null && !previous.marker && previous.fault == "" && previous.core_slot == planes[from].slot - 1) count++;
        end
      end
    endtask

    // Multicast to every output of a group queued at each switch
    task test_mc_all();
      set_delays(2, 12);
      bring_up();
      bench.multicast_ppm = 1000000;
      bench.broadcast_ppm = 1000000;
      bench.load_ppm = 600000;
      warm_up(100);
      for (int index = 0; index < 4; index++) begin
        switch_over(1 - bench.target);
        wait_slots(20);
      end
    endtask

    // One output held by its port bucket and one with no egress credit
    // through each of two switch-overs. The unicast backlog of the shaped
    // output is bounded (port mode, limit 8, cells only from the batches
    // below), so that its old column empties at a quarter cell a slot within
    // the switch-over's time-out.
    task test_shaper_credit();
      int shaped = rng.below(NUM_PORTS);
      int starved = (shaped + 1 + rng.below(NUM_PORTS - 1)) % NUM_PORTS;
      int held_slots = switch_window + 150;
      plan.subport_mode[shaped] = 0;
      plan.uc_limit[shaped] = 8;
      set_delays(2, 12);
      bring_up();
      foreach (planes[plane]) begin
        planes[plane].shape_regs.set(shaped, PORT_BUCKET, 1, 16384, 2);
        planes[plane].shape_regs.commit();
      end
      bench.dest_mask[shaped] = 0;
      warm_up(100);
      for (int round = 0; round < 2; round++) begin
        int from = bench.target;
        int release_slot = -1;
        int held_at_release[2];

        // both columns of the old plane hold cells when the switch-over starts
        foreach (planes[plane]) planes[plane].egress[starved].stalled = 1;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          planes[from].ingress[row].enqueue_unicast(shaped, 0, row % NUM_CLASSES, 8);
          planes[from].ingress[row].enqueue_unicast(starved, 0, row % NUM_CLASSES, 4);
        end
        wait_slots(30);
        bench.forget_drained(from);
        fork
          switch_over(1 - from);
          begin
            wait_slots(held_slots);
            release_slot = bench.now();
            held_at_release[0] = planes[from].model.port_queued[shaped];
            held_at_release[1] = planes[from].model.port_queued[starved];
            foreach (planes[plane]) planes[plane].egress[starved].stalled = 0;
          end
        join
        tb_info($sformatf("%s: shaped port %0d and port %0d without egress credit hold %0d and %0d cells in slot %0d",
                          planes[from].label, shaped, starved, held_at_release[0], held_at_release[1], release_slot));
        if (held_at_release[0] == 0) tb_error($sformatf("port %0d is not held by its port bucket", shaped));
        if (held_at_release[1] == 0) tb_error($sformatf("port %0d is not held by its egress credit", starved));
        check_drained_slot(from, shaped, release_slot, "shaped");
        check_drained_slot(from, starved, release_slot, "egress credit back");
      end
      foreach (planes[plane]) begin
        planes[plane].shape_regs.set(shaped, PORT_BUCKET, 0, 16384, 2);
        planes[plane].shape_regs.commit();
      end
      bench.dest_mask[shaped] = 1;
    endtask

    // A held output of the old plane shows drained on the idle header of
    // the slot after the one our prediction gives, and not while it is held
    function void check_drained_slot(int plane, int port, int held_until, string what);
      int predicted = bench.first_drained_slot[plane][port];
      int seen = bench.first_drained_header[plane][port];
      tb_info($sformatf("%s port %0d (%s): drained in slot %0d, first drained idle header in slot %0d",
                        planes[plane].label, port, what, predicted, seen));
      if (predicted < 0) tb_error($sformatf("%s port %0d (%s) never predicted drained", planes[plane].label, port, what));
      else if (seen != predicted + 1)
        tb_error($sformatf("%s port %0d (%s): first drained idle header in slot %0d, predicted for slot %0d",
                           planes[plane].label, port, what, seen, predicted + 1));
      if (predicted >= 0 && predicted < held_until)
        tb_error($sformatf("%s port %0d (%s) drained in slot %0d, while held until slot %0d", planes[plane].label,
                           port, what, predicted, held_until));
    endfunction

    // A sub-port mode change and a multicast resize on both planes while
    // their inputs switch
    task test_mode_resize();
      int port = rng.below(NUM_PORTS);
      int row = rng.below(NUM_INPUTS);
      set_delays(2, 10);
      bring_up();
      warm_up(100);
      fork
        switch_over(1 - bench.target);
        begin
          wait_slots(switch_window / 2);
          foreach (planes[plane]) begin
            planes[plane].drain_request(port / NUM_OUTPUTS, DRAIN_MODE, port, !planes[plane].cfg.subport_mode[port]);
            for (int group = 0; group < NUM_GROUPS; group++) planes[plane].drain_request(group, DRAIN_RESIZE, row, 12);
          end
          fork
            planes[PLANE_X].wait_drains_idle(3000);
            planes[PLANE_Y].wait_drains_idle(3000);
          join
        end
      join
      for (int group = 0; group < NUM_GROUPS; group++) plan.mc_area[group][row] = 12;
      plan.subport_mode[port] = !plan.subport_mode[port];
      switch_over(1 - bench.target);
    endtask

    // Dynamic sharing with recall on both planes
    task test_share_recall();
      for (int port = 0; port < NUM_PORTS; port++) plan.subport_mode[port] = 1;
      set_delays(2, 12);
      bring_up();
      foreach (planes[plane]) begin
        for (int port = 0; port < NUM_PORTS; port++) planes[plane].set_share(port, 1, 2, 2);
        planes[plane].set_recall_idle(6);
      end
      bench.mean_burst = 6;
      warm_up(100);
      for (int index = 0; index < 4; index++) begin
        switch_over(1 - bench.target);
        wait_slots(40);
      end
      foreach (planes[plane]) planes[plane].check_share_counters();
    endtask

    // A strobe edge out of phase in the middle of a switch-over, seen by both planes
    task test_strobe_phase();
      set_delays(2, 12);
      bring_up();
      warm_up(100);
      fork
        switch_over(1 - bench.target);
        begin
          int at;
          wait_slots(switch_window / 2);
          @(posedge planes[PLANE_X].vif.clk);
          at = planes[PLANE_X].next_cycle_in_phase(1 + rng.below(SLOT_CYCLES - 1));
          foreach (planes[plane]) planes[plane].strobe_pulse(at);
        end
      join
      switch_over(1 - bench.target);
    endtask

    // Reset of the standby plane in mid-traffic, then a switch-over to it
    task test_reset_standby();
      logic [31:0] first_read;
      set_delays(2, 12);
      bring_up();
      warm_up(100);
      reset_plane(PLANE_Y, first_read);
      bring_up_plane(PLANE_Y);
      wait_slots(50);
      switch_over(PLANE_Y);
      switch_over(PLANE_X);
    endtask

    // Reset of the old plane once every input has left it, with cells still
    // in it: those are lost and no other
    task test_reset_old();
      logic [31:0] first_read;
      int lost_before;
      set_delays(2, 12);
      bring_up();
      plan.eg_limit[0][0] = 32;
      warm_up(150);
      bench.target = PLANE_Y;
      for (int row = 0; row < NUM_INPUTS; row++) bench.schedule_switch(PLANE_Y, row, bench.now() + 2 + rng.below(8));
      wait_slots(10 + 16);
      lost_before = planes[PLANE_X].model.lost;
      if (planes[PLANE_X].model.queued_total() == 0) tb_error("plane X holds no cell at its reset");
      reset_plane(PLANE_X, first_read);
      tb_info($sformatf("plane X reset with %0d copies lost", planes[PLANE_X].model.lost - lost_before));
      if (planes[PLANE_X].model.lost == lost_before) tb_error("no copy lost with the reset of the old plane");
      bring_up_plane(PLANE_X);
      switch_over(PLANE_Y);
      wait_slots(40);
      switch_over(PLANE_X);
    endtask

    task disable_port(int plane, int port, bit enable);
      bench.copies_in_doubt[port] = 1;
      for (int group = 0; group < NUM_GROUPS; group++) planes[plane].drain_request(group, DRAIN_ENABLE, port, enable);
    endtask

    // An input that went silent holds plane X's drained bits down until it
    // is disabled there, which completes with its row empty
    task test_disable_silent();
      int quiet = rng.below(NUM_INPUTS);
      int start;
      set_delays(2, 10);
      bring_up();
      bench.dest_mask[quiet] = 0;
      warm_up(100);
      bench.source_on[quiet] = 0;
      while (!planes[bench.active[quiet]].ingress[quiet].idle()) wait_slots(1);
      bench.silent[quiet] = 1;
      start = bench.now();
      fork
        switch_over(PLANE_Y);
        begin
          wait_slots(switch_window + 40);
          for (int port = 0; port < NUM_PORTS; port++)
            if (bench.reading[port] != PLANE_X) tb_error($sformatf("port %0d left plane X while input %0d was silent", port, quiet));
          disable_port(PLANE_X, quiet, 0);
          planes[PLANE_X].wait_drains_idle(3000);
          if (planes[PLANE_X].cfg.port_enable[quiet]) tb_error($sformatf("input %0d still enabled on plane X", quiet));
        end
      join
      tb_info($sformatf("input %0d silent, switch-over done %0d slots after its start", quiet, bench.now() - start));
      // back to plane X with the input awake again
      bench.silent[quiet] = 0;
      bench.source_on[quiet] = 1;
      disable_port(PLANE_X, quiet, 1);
      planes[PLANE_X].wait_drains_idle(3000);
      planes[PLANE_X].wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
      bench.dest_mask[quiet] = 1;
      wait_slots(40);
      switch_over(PLANE_X);
    endtask

    // A silent input is disabled on the old plane in the middle of a
    // switch-over, while its row holds cells there behind an output of each
    // instance without egress credit. Every instance aborts the disable at
    // its time-out with the input still enabled, so the input holds the
    // plane's drained bits back until it answers again, and the switch-over
    // then completes without loss.
    task test_disable_abort();
      int row = rng.below(NUM_INPUTS);
      int held[NUM_GROUPS];
      int aborts_before[NUM_GROUPS];
      int timeout_slots = 150;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int output_number = rng.below(NUM_OUTPUTS);
        int port = group * NUM_OUTPUTS + output_number;
        if (port == row) port = group * NUM_OUTPUTS + (output_number + 1) % NUM_OUTPUTS;
        held[group] = port;
        plan.subport_mode[port] = 0;
        plan.eg_limit[port][0] = 4;
      end
      set_delays(2, 10);
      bring_up();
      for (int group = 0; group < NUM_GROUPS; group++) planes[PLANE_Y].regs.set_drain_timeout(group, timeout_slots);
      bench.dest_mask[row] = 0;
      warm_up(100);
      switch_over(PLANE_Y);

      // the row's cells wait in plane Y
      bench.source_on[row] = 0;
      foreach (held[group]) begin
        planes[PLANE_Y].egress[held[group]].stalled = 1;
        planes[PLANE_Y].ingress[row].enqueue_unicast(held[group], 0, 1, 12);
      end
      wait_slots(40);
      foreach (held[group])
        if (planes[PLANE_Y].model.drains[group].queues_empty(held[group], row, 0))
          tb_error($sformatf("no cell of input %0d held at port %0d of plane Y", row, held[group]));
      bench.silent[row] = 1;

      fork
        switch_over(PLANE_X);
        begin
          wait_slots(4);
          for (int group = 0; group < NUM_GROUPS; group++) aborts_before[group] = planes[PLANE_Y].model.drains[group].aborts;
          disable_port(PLANE_Y, row, 0);
          wait_slots(plan.drain_time[0] + timeout_slots + 20);
          planes[PLANE_Y].wait_drains_idle(3000);
          check_abort(PLANE_Y, row, aborts_before);
          for (int port = 0; port < NUM_PORTS; port++)
            if (bench.reading[port] != PLANE_Y)
              tb_error($sformatf("port %0d left plane Y while input %0d was silent and enabled there", port, row));
          bench.silent[row] = 0;
          foreach (held[group]) planes[PLANE_Y].egress[held[group]].stalled = 0;
        end
      join
      bench.source_on[row] = 1;
      bench.dest_mask[row] = 1;
    endtask

    // Each instance aborted one disable of the port and kept it enabled, as
    // the model has it and as DRAIN_STATUS and PORT_EN_LO read
    task check_abort(int plane, int port, int aborts_before[NUM_GROUPS]);
      rdg_plane_env env = planes[plane];
      logic [31:0] data;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int aborts = env.model.drains[group].aborts - aborts_before[group];
        tb_info($sformatf("%s instance %0d: %0d aborted drains of port %0d", env.label, group, aborts, port));
        if (aborts != 1)
          tb_error($sformatf("%s instance %0d: %0d drains aborted by the time-out, expected 1", env.label, group, aborts));
        if (!env.cfg.enabled_in(group, port))
          tb_error($sformatf("%s instance %0d applied the disable of port %0d", env.label, group, port));
        env.read_drain_status(group, data);
        if (data[1] !== 1'b1)
          tb_error($sformatf("%s instance %0d DRAIN_STATUS reads %h, the last request not aborted", env.label, group, data));
        env.apb.read(group, REG_PORT_EN_LO, data);
        if (data[port] !== 1'b1)
          tb_error($sformatf("%s instance %0d PORT_EN_LO reads %h, port %0d disabled", env.label, group, data, port));
      end
    endtask

    // A double error fences crosspoints of one bank of plane X with cells in
    // them; the fenced crosspoints count as empty, so the switch-over to Y
    // completes, and the recovery drain of X loses exactly their cells
    task test_fence();
      rdg_plane_env env = planes[PLANE_X];
      int port = rng.below(NUM_PORTS);
      int group = port / NUM_OUTPUTS;
      int output_number = port % NUM_OUTPUTS;
      int row = rng.below(NUM_INPUTS);
      rdg_bank_fence fence;
      int lost;
      plan.subport_mode[port] = 0;
      plan.uc_limit[port] = 16;
      plan.eg_limit[port][0] = 2;
      set_delays(2, 6);
      bring_up();
      bench.dest_mask[port] = 0;
      warm_up(40);
      env.cfg.drain_ppm[port][0] = 0;
      env.ingress[row].enqueue_unicast(port, 0, 1, 10);
      wait_slots(80);

      fence = new(env, port, row);
      fence.inject(1, 0);
      // a fenced crosspoint takes no multicast copy, and its queued copies
      // go with the recovery drain
      for (int other = 0; other < NUM_INPUTS; other++) if (fence.fenced(other)) bench.row_copies_in_doubt[other][port] = 1;
      begin
        int held = 0;
        for (int other = 0; other < NUM_INPUTS; other++)
          if (env.model.fenced[env.model.xp_index(port, other)]) held += env.slices.live_in(group, other, output_number);
        tb_info($sformatf("fence %h on port %0d of plane X, %0d cells held there", fence.fences, port, held));
        if (held == 0) tb_error("the fenced crosspoints hold no cell");
      end

      switch_over(PLANE_Y);

      fence.recover(3000, lost);
      tb_info($sformatf("%0d cells lost with the fenced crosspoints", lost));
      bench.dest_mask[port] = 1;
      wait_slots(40);
      switch_over(PLANE_X);
    endtask
  endclass

  task automatic run_test(virtual rdg_chip_if vif_x, virtual rdg_chip_if vif_y, longint unsigned seed, string name);
    rdg_plane_test test = new(vif_x, vif_y, seed);
    test.run(name);
  endtask
endpackage
