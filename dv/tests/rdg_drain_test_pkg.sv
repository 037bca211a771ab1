// Chip-level tests of the drain sequencer, chosen by +test=NAME

package rdg_drain_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  class rdg_drain_test extends rdg_chip_test_pkg::rdg_chip_test;
    int drain_wait = 3000;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
    endfunction

    // Helpers
    function int owner_of(int port);
      return port / NUM_OUTPUTS;
    endfunction

    // The pin loop runs beside the test from here
    task begin_test(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
      join_none
    endtask

    // Software writes a request to every instance that holds state of the
    // port: the owner for a mode change, all four for the others
    task request_all(int op, int port, int value);
      if (op == DRAIN_MODE) env.drain_request(owner_of(port), op, port, value);
      else for (int group = 0; group < NUM_GROUPS; group++) env.drain_request(group, op, port, value);
    endtask

    task settle();
      env.wait_drains_idle(drain_wait);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
    endtask

    // Slot in which the request that the instance runs now passes its wait
    task wait_running(int group, int count_before);
      int start = env.slot;
      while (env.model.drains[group].started == count_before && env.slot - start < 50) env.wait_slots(1);
      if (env.model.drains[group].started == count_before)
        tb_error($sformatf("instance %0d: the drain request did not start", group));
    endtask

    task wait_until(int target_slot);
      while (env.slot < target_slot) env.wait_slots(1);
    endtask

    function void keep_off(int port);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask[port] = 1'b0;
    endfunction

    function void mixed_multicast(int area, int limit);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = area;
          plan.mc_limit[group][row] = limit;
        end
    endfunction

    function void set_multicast_load(int multicast_ppm, int broadcast_ppm);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].multicast_ppm = multicast_ppm;
        env.ingress[row].broadcast_ppm = broadcast_ppm;
      end
    endfunction

    task read_register(int group, int offset, output logic [31:0] data);
      env.apb.read(group, offset, data);
    endtask

    // Every location of a crosspoint is free: no live location in the data
    // slices, and a fill to the limit of each area meets no violation
    task fill_crosspoint(int row, int port);
      int group = owner_of(port);
      int areas = env.cfg.subport_mode[port] ? NUM_SUBPORTS : 1;
      int limit = env.cfg.domain_limit(row, env.cfg.uc_domain_of(port, 0));
      int live;
      if (env.slices.live_in(group, row, port % NUM_OUTPUTS) != 0)
        tb_error($sformatf("crosspoint (row %0d, port %0d) holds %0d live locations before the fill", row, port,
                           env.slices.live_in(group, row, port % NUM_OUTPUTS)));
      for (int area = 0; area < areas; area++) env.cfg.drain_ppm[port][area] = 0;
      for (int area = 0; area < areas; area++)
        env.ingress[row].enqueue_unicast(port, area, 0, limit + env.cfg.eg_limit[port][area]);
      env.wait_slots(limit * areas + 4 * env.cfg.round_trip(row) + 40);
      live = env.slices.live_in(group, row, port % NUM_OUTPUTS);
      if (live != limit * areas)
        tb_error($sformatf("crosspoint (row %0d, port %0d) holds %0d cells, expected its limit %0d in %0d areas", row,
                           port, live, limit, areas));
      else tb_info($sformatf("crosspoint (row %0d, port %0d) filled to %0d locations", row, port, live));
      for (int area = 0; area < areas; area++) env.cfg.drain_ppm[port][area] = 1000000;
    endtask

    // Cells delivered to the given ports over a window, against their
    // offered load in cells a slot
    function void rates_start(ref int delivered[NUM_PORTS]);
      for (int port = 0; port < NUM_PORTS; port++) delivered[port] = -env.model.delivered_port[port];
    endfunction

    function void rates_check(bit [NUM_PORTS-1:0] ports, int window, int load_ppm, ref int delivered[NUM_PORTS]);
      longint offer = longint'(window) * load_ppm / 1000000;
      for (int port = 0; port < NUM_PORTS; port++) begin
        longint served = delivered[port] + env.model.delivered_port[port];
        if (!ports[port]) continue;
        if (served * 100 < offer * 99 || served * 100 > offer * 101)
          tb_error($sformatf("port %0d delivered %0d cells in %0d slots at an offered load of %.1f%%", port, served,
                             window, load_ppm / 10000.0));
        if (port == 0 || port == NUM_PORTS - 1)
          tb_info($sformatf("port %0d delivered %0d cells in %0d slots, offered %0d", port, served, window, offer));
      end
    endfunction

    // Tests
    task run(string name);
      begin_test(name);
      case (name)
        "drain_mode_load": test_mode_load();
        "drain_resize_mixed": test_resize_mixed();
        "drain_disable_mc": test_disable_mc();
        "drain_timeout": test_timeout(0);
        "drain_lost_revoke": test_lost_revoke();
        "drain_fence": test_fence();
        "drain_mode_mc_egress": test_mode_mc_egress();
        "drain_same_slot": test_same_slot();
        "drain_requests": test_requests();
        "drain_reset_mid": test_reset_mid();
        "drain_credit_1": test_grant_slot();
        "drain_credit_2": test_timeout(1);
        "drain_credit_3": test_lost_grant();
        "drain_credit_4": test_mode_lost_revoke();
        "drain_credit_5": test_short_drain_time();
        "drain_credit_6": test_reset_enable();
        "drain_meets_enable": test_meets_enable();
        default: $fatal(1, "unknown test %s", name);
      endcase
      settle();
      finish();
    endtask

    // A port goes from port to sub-port mode while every other port runs at
    // full load
    task test_mode_load();
      int port = 5;
      int feeder = -1;
      int delivered[NUM_PORTS];
      int window_start;
      bit [NUM_PORTS-1:0] neighbours = '1;
      neighbours[port] = 1'b0;
      set_modes("port");
      set_delays(2, 8);
      set_permutation();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int dest = env.ingress[row].dest_port;
        // a few credits above the round trip ride out the revoke repeats
        // that the drain sends ahead of the neighbours' updates
        plan.uc_limit[dest] = env.cfg.round_trip(row) + 4;
        if (dest == port) feeder = row;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[dest][area] = 255;
      end
      // a slow egress keeps cells in the drained column
      plan.uc_limit[port] = XP_DEPTH;
      for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 1;
      for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[port][area] = 500000;
      bring_up();
      set_sources(SOURCE_PERMUTATION, 1000000, 1, 1);
      env.sources_on = 1;
      env.wait_slots(300);
      rates_start(delivered);
      window_start = env.slot;
      request_all(DRAIN_MODE, port, 1);
      env.wait_drains_idle(drain_wait);
      env.wait_slots(1000);
      rates_check(neighbours, env.slot - window_start, 1000000, delivered);
      env.sources_on = 0;
      env.wait_drained(drain_timeout);
      if (!env.cfg.subport_mode[port]) tb_error("the mode change was not applied in the model");
      for (int row = 0; row < NUM_INPUTS; row++)
        if (env.slices.live_in(owner_of(port), row, port % NUM_OUTPUTS) != 0)
          tb_error($sformatf("crosspoint (row %0d, port %0d) holds live locations after the drain", row, port));
      fill_crosspoint(feeder, port);
      env.wait_drained(drain_timeout);
      // and back to port mode, with the crosspoint full once more
      request_all(DRAIN_MODE, port, 0);
      settle();
      fill_crosspoint(feeder, port);
    endtask

    // A row's multicast area shrinks in one instance and grows in another
    // under mixed unicast and multicast load; then it goes to zero and back
    task test_resize_mixed();
      int row = 6;
      set_modes("random");
      set_delays(2, 16);
      mixed_multicast(8, 8);
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 6;
      bring_up();
      set_sources(SOURCE_UNIFORM, 700000, 0, 3);
      set_multicast_load(350000, 200000);
      env.sources_on = 1;
      env.wait_slots(400);
      env.drain_request(1, DRAIN_RESIZE, row, 4);
      env.drain_request(2, DRAIN_RESIZE, row, 14);
      env.wait_drains_idle(drain_wait);
      env.wait_slots(300);
      env.drain_request(3, DRAIN_RESIZE, row, 0);
      env.wait_drains_idle(drain_wait);
      env.wait_slots(300);
      env.drain_request(3, DRAIN_RESIZE, row, MC_AREA_MAX);
      env.wait_drains_idle(drain_wait);
      env.wait_slots(400);
      env.sources_on = 0;
    endtask

    // Three ports go off and on again while the other inputs send multicast
    // that includes them
    task test_disable_mc();
      int ports[3] = '{2, 7, 12};
      set_modes("random");
      set_delays(2, 12);
      mixed_multicast(8, 8);
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 8;
      bring_up();
      set_sources(SOURCE_UNIFORM, 600000, 0, 2);
      set_multicast_load(500000, 400000);
      env.sources_on = 1;
      env.wait_slots(300);
      foreach (ports[index]) begin
        keep_off(ports[index]);
        request_all(DRAIN_ENABLE, ports[index], 0);
      end
      env.wait_drains_idle(drain_wait);
      foreach (ports[index])
        if (env.cfg.port_enable[ports[index]]) tb_error($sformatf("port %0d still enabled after its drains", ports[index]));
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
      env.wait_slots(400);
      foreach (ports[index]) request_all(DRAIN_ENABLE, ports[index], 1);
      env.wait_drains_idle(drain_wait);
      env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = '1;
      env.wait_slots(600);
      env.sources_on = 0;
    endtask

    // A mode change whose egress sub-port is stalled past the time-out; a
    // request queued behind it runs after the abort
    task test_timeout(bit queued_behind);
      int port = 9;
      int row = 3;
      set_modes("port");
      set_delays(2, 6);
      plan.uc_limit[port] = queued_behind ? 1 : 6;
      plan.eg_limit[port][0] = 2;
      bring_up();
      for (int group = 0; group < NUM_GROUPS; group++) env.regs.set_drain_timeout(group, 150);
      set_sources(SOURCE_UNIFORM, 400000, 0, 1);
      keep_off(port);
      env.sources_on = 1;
      env.cfg.drain_ppm[port][0] = 0;
      env.ingress[row].enqueue_unicast(port, 0, 2, 8);
      env.wait_slots(60);
      request_all(DRAIN_MODE, port, 1);
      if (queued_behind) env.drain_request(owner_of(port), DRAIN_RESYNC, (port + 5) % NUM_PORTS, 0);
      env.wait_slots(plan.drain_time[0] + 150 + 20);
      env.cfg.drain_ppm[port][0] = 1000000;
      env.wait_drains_idle(drain_wait);
      if (env.cfg.subport_mode[port]) tb_error("the aborted mode change was applied in the model");
      env.ingress[row].enqueue_unicast(port, 0, 3, 20);
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // The first revoke of two loaded domains is lost on the link, and a
    // repeat clears the interface's credits before the grant
    task test_lost_revoke();
      int port = 10;
      int other = 4;
      set_modes("random");
      set_delays(2, 8);
      bring_up();
      set_sources(SOURCE_UNIFORM, 800000, 0, 1);
      env.sources_on = 1;
      env.wait_slots(300);
      env.ingress[port].lose_revoke[env.cfg.uc_domain_of(other, 0)] = 1;
      env.ingress[other].lose_revoke[env.cfg.uc_domain_of(port, 0)] = 1;
      request_all(DRAIN_RESYNC, port, 0);
      env.wait_drains_idle(drain_wait);
      if (env.ingress[port].lost_updates + env.ingress[other].lost_updates != 2)
        tb_error($sformatf("%0d revokes lost, expected 2", env.ingress[port].lost_updates + env.ingress[other].lost_updates));
      env.wait_slots(400);
      env.sources_on = 0;
    endtask

    // A double error in the link memory fences crosspoints of one bank in
    // mid-traffic; a resync of their output reinitializes them and counts
    // the lost cells
    task test_fence();
      int port = 6;
      int group = owner_of(port);
      int output_number = port % NUM_OUTPUTS;
      int row = 9;
      rdg_bank_fence fence;
      int lost;
      int delivered_before;
      logic [31:0] data;
      set_modes("port");
      set_delays(2, 6);
      plan.uc_limit[port] = 16;
      plan.eg_limit[port][0] = 2;
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, 1);
      keep_off(port);
      env.sources_on = 1;
      env.cfg.drain_ppm[port][0] = 0;
      env.ingress[row].enqueue_unicast(port, 0, 1, 10);
      env.wait_slots(80);

      fence = new(env, port, row);
      fence.inject(1, 0);
      read_register(group, REG_RAM_ERROR_CAPTURE, data);
      if (!data[31] || !fence.bank_rows[data[21:16]] || data[11:8] != 4'(output_number))
        tb_error($sformatf("RAM_ERROR_CAPTURE reads %h, expected a row of bank %0d and output %0d", data, fence.bank,
                           output_number));

      // the recovery drain covers the output's column
      fence.recover(drain_wait, lost);
      tb_info($sformatf("%0d cells lost with the fenced crosspoints", lost));

      // the crosspoint carries traffic again
      delivered_before = env.model.delivered_port[port];
      env.ingress[row].enqueue_unicast(port, 0, 1, 24);
      env.wait_slots(300);
      if (env.model.delivered_port[port] - delivered_before != 24)
        tb_error($sformatf("port %0d delivered %0d of 24 cells after the recovery", port,
                           env.model.delivered_port[port] - delivered_before));
      env.sources_on = 0;
    endtask

    // A mode change while multicast copies fill the output's egress buffer:
    // only the unicast areas reload
    task test_mode_mc_egress();
      int port = 13;
      set_modes("port");
      set_delays(2, 10);
      mixed_multicast(8, 8);
      plan.eg_limit[port][MC_AREA_INDEX] = 4;
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, 2);
      set_multicast_load(400000, 500000);
      env.sources_on = 1;
      env.wait_slots(300);
      env.cfg.drain_ppm[port][MC_AREA_INDEX] = 0;
      env.wait_slots(100);
      if (env.egress[port].buffer[MC_AREA_INDEX].size() == 0)
        tb_error($sformatf("no multicast copy waits in the egress buffer of port %0d", port));
      request_all(DRAIN_MODE, port, 1);
      env.wait_drains_idle(drain_wait);
      env.wait_slots(100);
      env.cfg.drain_ppm[port][MC_AREA_INDEX] = 1000000;
      env.wait_slots(400);
      request_all(DRAIN_MODE, port, 0);
      env.wait_drains_idle(drain_wait);
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // Headers that must be dropped in the slot of a valid multicast from
    // another input: one to a disabled port, one with a bad CRC
    task test_same_slot();
      int port = 6;
      set_modes("random");
      set_delays(2, 2);
      mixed_multicast(8, 8);
      bring_up();
      keep_off(port);
      request_all(DRAIN_ENABLE, port, 0);
      env.wait_drains_idle(drain_wait);
      for (int round = 0; round < 4; round++) begin
        int bad = (round * 5 + 1) % NUM_INPUTS;
        int good = (bad + 3) % NUM_INPUTS;
        int group = owner_of(port);
        logic [BITMAP_W-1:0] bitmap = '0;
        if (bad == port || good == port) continue;
        bitmap[NUM_OUTPUTS-1:0] = '1;
        env.wait_phase(0);
        if (round % 2 == 0) env.ingress[bad].inject("disabled", port, 0, 1);
        else env.ingress[bad].inject("bad_crc", (port + 1) % NUM_PORTS, 0, 1);
        env.ingress[good].enqueue_urgent(env.ingress[good].make_multicast(group, bitmap, 1));
        env.wait_slots(2);
        if (env.ingress[good].urgent.size() != 0) tb_error($sformatf("input %0d had no multicast credit", good));
        env.wait_slots(round % 2 ? plan.drain_time[0] + 150 : 40);
        env.wait_drains_idle(drain_wait);
      end
    endtask

    // Requests back to back, a second request for a draining port, and
    // refused writes: bad operation, bad port, oversized area, full queue
    task test_requests();
      int port = 5;
      int group = owner_of(port);
      int started_before;
      set_modes("port");
      set_delays(2, 8);
      mixed_multicast(4, 4);
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, 1);
      set_multicast_load(200000, 0);
      env.sources_on = 1;
      env.wait_slots(200);
      started_before = env.model.drains[group].started;
      env.drain_request(group, DRAIN_MODE, port, 1);
      env.drain_request(group, DRAIN_RESIZE, 3, 12);
      env.drain_request(group, DRAIN_MODE, port, 0);
      wait_running(group, started_before);
      env.wait_slots(4);
      env.drain_request(group, 0, port, 1);
      env.drain_request(group, 5, port, 1);
      env.drain_request(group, 7, port, 1);
      env.drain_request(group, DRAIN_MODE, NUM_PORTS + 3, 1);
      env.drain_request(group, DRAIN_RESIZE, 3, MC_AREA_MAX + 1);
      // mode changes of ports of other instances change nothing here
      for (int count = 0; count < DRAIN_QUEUE_DEPTH; count++)
        env.drain_request(group, DRAIN_MODE, (port + NUM_OUTPUTS) % NUM_PORTS, 1);
      if (env.model.drains[group].queue.size() != DRAIN_QUEUE_DEPTH)
        tb_error($sformatf("the model queues %0d requests, the test meant to fill all %0d", env.model.drains[group].queue.size(),
                           DRAIN_QUEUE_DEPTH));
      env.wait_drains_idle(drain_wait * 3);
      if (env.cfg.subport_mode[port] || env.cfg.mc_area[group][3] != 12)
        tb_error("the queued requests did not apply in their order");
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // A reset in the middle of a disable's flush, with an APB access in the
    // first clock after it
    task test_reset_mid();
      int port = 11;
      logic [31:0] data;
      bit error;
      set_modes("random");
      set_delays(2, 12);
      mixed_multicast(6, 6);
      bring_up();
      set_sources(SOURCE_UNIFORM, 700000, 0, 2);
      set_multicast_load(300000, 300000);
      env.sources_on = 1;
      env.wait_slots(300);
      begin
        int started_before = env.model.drains[owner_of(port)].started;
        request_all(DRAIN_ENABLE, port, 0);
        wait_running(owner_of(port), started_before);
      end
      wait_until(env.model.drains[owner_of(port)].check_start + 3);
      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1;
      env.reset_release_cycle = env.cycle + 9;
      env.sources_on = 0;
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      env.apb.access(0, owner_of(port), REG_DRAIN_STATUS, 0, 0, data, error);
      if (data !== 0 || error) tb_error($sformatf("DRAIN_STATUS read in the first clock after reset gave %h, error %0d", data, error));
      env.apb.read(owner_of(port), REG_PORT_EN_LO, data);
      if (data !== 0) tb_error($sformatf("PORT_EN_LO reads %h after reset", data));
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = '1;
      traffic(800);
    endtask

    // Credit model case 1: a departure near the slot of the grant, from a
    // local and a remote input, released at several offsets around the wait
    task test_grant_slot();
      int port = 6;
      int inputs[2] = '{5, 13};
      set_modes("port");
      set_delays(4, 4);
      plan.uc_limit[port] = 2;
      plan.eg_limit[port][0] = 1;
      bring_up();
      keep_off(port);
      set_sources(SOURCE_UNIFORM, 300000, 0, 0);
      env.sources_on = 1;
      for (int round = 0; round < 8; round++) begin
        int row = inputs[round % 2];
        int group = owner_of(port);
        int started_before = env.model.drains[group].started;
        env.cfg.drain_ppm[port][0] = 0;
        env.ingress[row].enqueue_unicast(port, 0, 1, 4);
        env.wait_slots(40);
        request_all(DRAIN_RESYNC, port, 0);
        wait_running(group, started_before);
        wait_until(env.model.drains[group].check_start + round / 2 - 2);
        env.cfg.drain_ppm[port][0] = 1000000;
        env.wait_drains_idle(drain_wait);
        env.wait_slots(60);
      end
      env.sources_on = 0;
    endtask

    // Row at full load onto sub-port 0 of one port
    function void flood(int row, int busy_port);
      env.ingress[row].source = SOURCE_PERMUTATION;
      env.ingress[row].load_ppm = 1000000;
      env.ingress[row].dest_port = busy_port;
      env.ingress[row].dest_subport = 0;
    endfunction

    // Port mode and short delays, the drained port at limit 1 beside a busy port
    task bring_up_beside_busy(int port, int busy_port, int refresh_period);
      set_modes("port");
      set_delays(2, 2);
      for (int group = 0; group < NUM_GROUPS; group++) plan.refresh_period[group] = refresh_period;
      plan.uc_limit[port] = 1;
      plan.uc_limit[busy_port] = 2;
      bring_up();
      keep_off(port);
      keep_off(busy_port);
    endtask

    // Credit model case 3: the grant of a domain at limit 1 is lost while
    // another domain of the input runs at full rate; a refresh turn heals it
    task test_lost_grant();
      int port = 9;
      int row = 2;
      int busy_port = 14;
      bring_up_beside_busy(port, busy_port, 4);
      flood(row, busy_port);
      env.sources_on = 1;
      env.wait_slots(100);
      env.ingress[row].lose_grant[env.cfg.uc_domain_of(port, 0)] = 1;
      request_all(DRAIN_RESYNC, port, 0);
      env.wait_drains_idle(drain_wait);
      env.ingress[row].enqueue_unicast(port, 0, 0, 3);
      env.wait_slots(NUM_DOMAINS * 4 + 200);
      if (env.ingress[row].lost_updates != 1) tb_error($sformatf("%0d grants lost, expected 1", env.ingress[row].lost_updates));
      env.sources_on = 0;
    endtask

    // Credit model case 4: a mode change under load whose revoke is lost
    // for a domain holding credit
    task test_mode_lost_revoke();
      int port = 3;
      int row = 8;
      int busy_port = 12;
      bring_up_beside_busy(port, busy_port, 6);
      flood(row, busy_port);
      env.sources_on = 1;
      env.wait_slots(100);
      env.ingress[row].lose_revoke[env.cfg.uc_domain_of(port, 0)] = 1;
      request_all(DRAIN_MODE, port, 1);
      env.wait_drains_idle(drain_wait);
      if (env.ingress[row].lost_updates != 1) tb_error($sformatf("%0d revokes lost, expected 1", env.ingress[row].lost_updates));
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) env.ingress[row].enqueue_unicast(port, subport, 0, 3);
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // Credit model case 5: DRAIN_TIME at the rule's minimum, a header CRC
    // error, and the first revoke of a loaded domain lost
    task test_short_drain_time();
      int row = 7;
      int busy_port = 2;
      int repeats = 2 * NUM_DOMAINS;
      int drain_time;
      set_modes("port");
      set_delays(4, 4);
      // W = n * REVOKE_REPEATS + ceil(n * REVOKE_REPEATS / (REFRESH_PERIOD - 1)), n = NUM_DOMAINS
      drain_time = repeats + (repeats + 1022) / 1023 + env.cfg.round_trip(row) - 3;
      for (int group = 0; group < NUM_GROUPS; group++) plan.drain_time[group] = drain_time;
      plan.uc_limit[busy_port] = 2;
      bring_up();
      keep_off(busy_port);
      set_sources(SOURCE_UNIFORM, 300000, 0, 0);
      flood(row, busy_port);
      env.sources_on = 1;
      env.wait_slots(200);
      env.ingress[row].lose_revoke[env.cfg.uc_domain_of(busy_port, 0)] = 1;
      env.ingress[row].inject("bad_crc", busy_port);
      env.wait_slots(10);
      env.wait_drains_idle(drain_wait);
      if (env.ingress[row].lost_updates != 1) tb_error($sformatf("%0d revokes lost, expected 1", env.ingress[row].lost_updates));
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // Credit model case 6: a reset in mid-traffic and the port enable in the
    // first clock after it; the interface keeps its old credits until the
    // revokes arrive, and the grants bring it back to the limits
    task test_reset_enable();
      logic [31:0] data;
      bit error;
      logic [63:0] wide = 64'(enables);
      set_modes("port");
      set_delays(4, 4);
      bring_up();
      set_sources(SOURCE_UNIFORM, 800000, 0, 0);
      env.sources_on = 1;
      env.wait_slots(300);
      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1;
      env.reset_release_cycle = env.cycle + 6;
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      env.apb.access(1, 0, REG_PORT_EN_LO, wide[31:0], 4'hF, data, error);
      if (error) tb_error("PORT_EN_LO write in the first clock after reset gave pslverr");
      for (int group = 1; group < NUM_GROUPS; group++) env.apb.write(group, REG_PORT_EN_LO, wide[31:0]);
      env.cfg.port_enable = enables;
      env.wait_granted(1024 + 8 * NUM_DOMAINS + 200);
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // Drains that meet the enable grants of another port. Port 6 is enabled
    // and a resync of port 9 revokes in the middle of its enable grants, so
    // that the walk waits for the revokes and leaves the held domains to the
    // resync's sets. Then a resync of port 3 runs while the enable wait of
    // port 12 has not run out, and completes only after port 12's grants.
    task test_meets_enable();
      int first_enable = 6;
      int first_resync = 9;
      int second_enable = 12;
      int second_resync = 3;
      // W + R - 3 for the 68 domains of an input that a resync in all four
      // instances freezes at once
      int drain_time = 150;
      int withheld = 0;
      int held = 0;
      int held_before = 0;
      set_modes("random");
      set_delays(2, 8);
      for (int group = 0; group < NUM_GROUPS; group++) plan.drain_time[group] = drain_time;
      enables[first_enable] = 1'b0;
      enables[second_enable] = 1'b0;
      bring_up();
      set_sources(SOURCE_UNIFORM, 600000, 0, 1);
      env.sources_on = 1;
      env.wait_slots(200);

      // the resync's revokes come four slots into the enable walk
      enables[first_enable] = 1'b1;
      env.regs.set_port_enable(enables);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = enables;
      env.wait_slots(drain_time + 4);
      request_all(DRAIN_RESYNC, first_resync, 0);
      env.wait_drains_idle(drain_wait);
      env.wait_slots(100);
      for (int group = 0; group < NUM_GROUPS; group++) withheld += env.model.drains[group].enable_grants_withheld;
      if (withheld == 0) tb_error("no enable grant was held back by the resync's revokes");

      // the enable wait outlasts the resync's grants
      for (int group = 0; group < NUM_GROUPS; group++) held_before += env.model.drains[group].finishes_held;
      request_all(DRAIN_RESYNC, second_resync, 0);
      env.wait_slots(4);
      enables[second_enable] = 1'b1;
      env.regs.set_port_enable(enables);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = enables;
      env.wait_drains_idle(drain_wait);
      for (int group = 0; group < NUM_GROUPS; group++) held += env.model.drains[group].finishes_held;
      begin
        int predicted = 0;
        for (int group = 0; group < NUM_GROUPS; group++) predicted += env.model.drains[group].enable_grants;
        tb_info($sformatf("%0d enable grants predicted, %0d held back, %0d resyncs done after enable grants", predicted,
                          withheld, held));
      end
      if (held - held_before < NUM_GROUPS)
        tb_error($sformatf("%0d of %0d resyncs waited for the enable grants of port %0d", held - held_before, NUM_GROUPS,
                           second_enable));
      env.wait_slots(300);
      env.sources_on = 0;
    endtask
  endclass
endpackage
