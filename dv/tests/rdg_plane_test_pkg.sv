// Chip-level tests of plane switch-over on one plane, chosen by +test=NAME

package rdg_plane_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  class rdg_plane_test extends rdg_mc_test_pkg::rdg_mc_test;
    int unsigned checked_before;
    int unsigned drained_before;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      rng = new(seed * 31 + 5);
    endfunction

    // Plane state of the inputs, by send slot
    function void all_standby(int at_slot, bit [NUM_INPUTS-1:0] rows = '1);
      for (int row = 0; row < NUM_INPUTS; row++) if (rows[row]) env.ingress[row].set_standby(at_slot);
    endfunction

    function void all_active(int at_slot, bit [NUM_INPUTS-1:0] rows = '1);
      for (int row = 0; row < NUM_INPUTS; row++) if (rows[row]) env.ingress[row].set_active(at_slot);
    endfunction

    // Model state
    function bit ports_drained(bit [NUM_PORTS-1:0] ports);
      for (int port = 0; port < NUM_PORTS; port++)
        if (ports[port] && (!env.model.plane.known(port) || !env.model.plane.drained_of(port))) return 0;
      return 1;
    endfunction

    function bit any_drained(bit [NUM_PORTS-1:0] ports);
      for (int port = 0; port < NUM_PORTS; port++)
        if (ports[port] && env.model.plane.known(port) && env.model.plane.drained_of(port)) return 1;
      return 0;
    endfunction

    task wait_plane_drained(bit [NUM_PORTS-1:0] ports, int timeout_slots, string what);
      int start = env.slot;
      while (!ports_drained(ports) && env.slot - start < timeout_slots) env.wait_slots(1);
      if (!ports_drained(ports)) tb_error($sformatf("%s: outputs %h not drained after %0d slots", what, ports, timeout_slots));
      else tb_info($sformatf("%s: outputs %h drained after %0d slots", what, ports, env.slot - start));
    endtask

    // The registers are checked against the model as they are read
    task read_plane(int group);
      logic [31:0] data;
      env.apb.read(group, REG_PLANE_LEFT_LO, data);
      env.apb.read(group, REG_PLANE_LEFT_HI, data);
      env.apb.read(group, REG_PLANE_DRAINED, data);
      env.apb.read(group, REG_IRQ_STATUS, data);
    endtask

    task read_plane_all();
      for (int group = 0; group < NUM_GROUPS; group++) read_plane(group);
    endtask

    // A read whose setup phase is in the given clock, checked by the model
    // like any other
    task read_at(int group, int offset, int setup_cycle, output logic [31:0] data);
      env.apb.lock.get();
      while (env.cycle < setup_cycle - 1) @(posedge env.vif.clk);
      @(negedge env.vif.clk);
      env.vif.psel = 1'b1;
      env.vif.penable = 1'b0;
      env.vif.pwrite = 1'b0;
      env.vif.paddr = {2'(group), 16'(offset)};
      env.vif.pstrb = 4'h0;
      @(negedge env.vif.clk);
      env.vif.penable = 1'b1;
      @(posedge env.vif.clk);
      data = env.vif.prdata;
      if (env.vif.pslverr === 1'b1) tb_error($sformatf("read of offset %h in clock %0d gave pslverr", offset, setup_cycle));
      @(negedge env.vif.clk);
      env.apb.idle();
      env.apb.lock.put();
      env.model.plane.note_read(group, offset, setup_cycle, data);
    endtask

    // Clock of phase 7 of a later slot, with no strobe edge out of phase
    function int phase7_cycle(int slot);
      int next = env.next_cycle_in_phase(SLOT_CYCLES - 1);
      int next_slot = env.phase == SLOT_CYCLES - 1 ? env.slot + 1 : env.slot;
      return next + SLOT_CYCLES * (slot - next_slot);
    endfunction

    task clear_plane_irq();
      for (int group = 0; group < NUM_GROUPS; group++)
        env.apb.write(group, REG_IRQ_STATUS, 32'h1 << IRQ_PLANE_DRAINED);
    endtask

    // Idle headers checked with the drained bit set since the mark
    function void mark_checks();
      checked_before = env.model.plane.headers_checked;
      drained_before = env.model.plane.drained_headers;
    endfunction

    function void expect_drained_headers(string what);
      int unsigned checked = env.model.plane.headers_checked - checked_before;
      int unsigned drained = env.model.plane.drained_headers - drained_before;
      tb_info($sformatf("%s: %0d idle headers checked, %0d of them drained", what, checked, drained));
      if (drained == 0) tb_error($sformatf("%s: no idle header with the drained bit was checked", what));
    endfunction

    function void expect_rise(int group, int unsigned rises_before, string what);
      if (env.model.plane.rises[group] == rises_before)
        tb_error($sformatf("%s: the model saw no rise of the drained bits of instance %0d", what, group));
    endfunction

    // Tests
    task run(string name);
      begin_test(name);
      case (name)
        "plane_standby_up": test_standby_up();
        "plane_busy_drain": test_busy_drain();
        "plane_neighbours": test_neighbours();
        "plane_marker_crc": test_marker_crc();
        "plane_disabled": test_disabled();
        "plane_fence": test_fence_held();
        "plane_held": test_held();
        "plane_flush": test_flush();
        "plane_mode_resize": test_mode_resize();
        "plane_recall": test_recall();
        "plane_stretch": test_stretch();
        "plane_reset_mid": test_reset_plane();
        "plane_irq": test_irq();
        default: $fatal(1, "unknown test %s", name);
      endcase
      all_active(env.slot + 1);
      settle();
      finish();
    endtask

    // A plane on standby from reset: markers from the first aligned slot,
    // and drained on every output. Then the inputs take traffic one by one,
    // and at the end every input leaves again.
    task test_standby_up();
      int unsigned rises[NUM_GROUPS];
      set_modes("random");
      set_delays(2, 12);
      all_standby(0);
      mark_checks();
      bring_up();
      wait_plane_drained('1, 20, "standby after reset");
      read_plane_all();
      expect_drained_headers("standby from reset");

      set_sources(SOURCE_UNIFORM, 400000, 0, 3);
      env.sources_on = 1;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].set_active(env.slot + 1);
        env.wait_slots(rng.range(1, 4));
        read_plane(row % NUM_GROUPS);
      end
      env.wait_slots(300);
      if (any_drained('1)) tb_error("an output is drained with every input active");

      env.sources_on = 0;
      for (int group = 0; group < NUM_GROUPS; group++) rises[group] = env.model.plane.rises[group];
      mark_checks();
      all_standby(env.slot + 1);
      wait_plane_drained('1, 400, "every input on standby");
      read_plane_all();
      expect_drained_headers("every input left");
      for (int group = 0; group < NUM_GROUPS; group++) expect_rise(group, rises[group], "switch-over");
      clear_plane_irq();
      read_plane_all();
    endtask

    // Markers on a busy plane: the egress of some outputs runs slowly, so
    // their columns still hold cells when every input has left
    task test_busy_drain();
      bit [NUM_PORTS-1:0] slow = '0;
      int drained_slot[NUM_PORTS];
      int start;
      set_modes("random");
      set_delays(2, 16);
      for (int count = 0; count < 4; count++) slow[rng.below(NUM_PORTS)] = 1'b1;
      bring_up();
      for (int port = 0; port < NUM_PORTS; port++)
        if (slow[port]) for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[port][area] = 150000;
      set_sources(SOURCE_UNIFORM, 700000, 0, 7);
      set_multicast_load(100000, 50000);
      traffic(400);
      mark_checks();
      start = env.slot;
      all_standby(env.slot + 1);
      for (int port = 0; port < NUM_PORTS; port++) drained_slot[port] = -1;
      while (!ports_drained('1) && env.slot - start < 3000) begin
        env.wait_slots(1);
        for (int port = 0; port < NUM_PORTS; port++)
          if (drained_slot[port] < 0 && env.model.plane.known(port) && env.model.plane.drained_of(port))
            drained_slot[port] = env.slot;
        if (env.slot % 7 == 0) read_plane(rng.below(NUM_GROUPS));
      end
      if (!ports_drained('1)) tb_error("the plane did not drain after every input left");
      for (int port = 0; port < NUM_PORTS; port++)
        tb_info($sformatf("port %0d%s drained %0d slots after the switch", port, slow[port] ? " (slow egress)" : "",
                          drained_slot[port] - start));
      expect_drained_headers("busy plane");
      for (int port = 0; port < NUM_PORTS; port++)
        for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[port][area] = 1000000;
      read_plane_all();
    endtask

    // A marker and a cell of one input in neighbouring slots, on every
    // input: marker, cell, marker, idle slot, marker, a cell of another
    // group, marker, multicast
    task test_neighbours();
      set_modes("port");
      set_delays(2, 2);
      mixed_multicast(4, 4);
      all_standby(0);
      bring_up();
      wait_plane_drained('1, 20, "standby");
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int base = env.slot + 4 + 12 * row;
        int port = rng.below(NUM_PORTS);
        logic [BITMAP_W-1:0] bitmap = '0;
        bitmap[rng.below(NUM_OUTPUTS)] = 1'b1;
        env.ingress[row].enqueue_urgent(env.ingress[row].make_unicast(port, 0, rng.below(NUM_CLASSES)));
        env.ingress[row].set_active(base);
        env.ingress[row].set_standby(base + 1);
        // an active slot with nothing to send is an idle slot
        env.ingress[row].set_active(base + 3);
        env.ingress[row].set_standby(base + 4);
        env.ingress[row].set_active(base + 6);
        env.ingress[row].set_standby(base + 7);
        env.ingress[row].set_active(base + 9);
        env.ingress[row].set_standby(base + 10);
      end
      // the cells of slots base + 6 and base + 9 go in just before
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int base = env.slot + 12 * row;
        fork
          automatic int fork_row = row;
          automatic int fork_base = base;
          begin
            logic [BITMAP_W-1:0] bitmap = '0;
            int port = (fork_row * 5 + 3) % NUM_PORTS;
            bitmap[fork_row % NUM_OUTPUTS] = 1'b1;
            env.wait_slots(fork_base + 4 + 6 - 1 - env.slot);
            env.ingress[fork_row].enqueue_urgent(env.ingress[fork_row].make_unicast(port, 0, 1));
            env.wait_slots(3);
            env.ingress[fork_row].enqueue_urgent(env.ingress[fork_row].make_multicast(fork_row % NUM_GROUPS, bitmap, 2));
          end
        join_none
      end
      env.wait_slots(12 * NUM_INPUTS + 40);
      wait_plane_drained('1, 200, "after the neighbouring slots");
      read_plane_all();
      if (env.model.plane.left_sets < 4 * NUM_INPUTS || env.model.plane.left_clears < 4 * NUM_INPUTS)
        tb_error($sformatf("the model saw %0d left sets and %0d clears, expected at least %0d of each",
                           env.model.plane.left_sets, env.model.plane.left_clears, 4 * NUM_INPUTS));
    endtask

    // A marker with a CRC error is checked as any header: it holds the left
    // bit, counts, and starts a resync of the input
    task test_marker_crc();
      int rows[$];
      set_modes("random");
      set_delays(2, 8);
      all_standby(0);
      bring_up();
      wait_plane_drained('1, 20, "standby");
      for (int round = 0; round < 6; round++) begin
        int row = rng.below(NUM_INPUTS);
        env.ingress[row].marker_crc_errors = 1;
        rows.push_back(row);
        // the marker reaches the core before the drains are polled
        env.wait_slots(env.cfg.header_delay[row] + rng.range(3, 5));
        read_plane(rng.below(NUM_GROUPS));
        env.wait_drains_idle(drain_wait);
      end
      // on an active input, between its cells
      set_sources(SOURCE_UNIFORM, 300000, 0, 1);
      all_active(env.slot + 1);
      env.sources_on = 1;
      env.wait_slots(100);
      for (int round = 0; round < 4; round++) begin
        int row = rng.below(NUM_INPUTS);
        env.ingress[row].inject_marker(1);
        env.ingress[(row + 1) % NUM_INPUTS].inject_marker(0);
        env.wait_slots(40);
      end
      env.sources_on = 0;
      env.wait_drained(drain_timeout);
      all_standby(env.slot + 1);
      wait_plane_drained('1, 100, "standby after the errors");
      read_plane_all();
      foreach (rows[position]) if (env.ingress[rows[position]].bad_markers_sent == 0)
        tb_error($sformatf("input %0d sent no marker with a CRC error", rows[position]));
    endtask

    // Markers from disabled inputs set their left bits and count nowhere,
    // and a disabled input does not hold the drained bits back. An input is
    // enabled and another disabled during a switch-over.
    task test_disabled();
      int unsigned rises[NUM_GROUPS];
      enables = '1;
      enables[2] = 1'b0;
      enables[7] = 1'b0;
      enables[13] = 1'b0;
      set_modes("port");
      set_delays(2, 8);
      all_standby(0, 16'h2084);
      bring_up();
      // the disabled inputs have left, the enabled ones send idle slots
      env.wait_slots(20);
      read_plane_all();
      mark_checks();
      all_standby(env.slot + 1, ~16'h2084);
      wait_plane_drained('1, 40, "enabled inputs on standby");
      // a disabled input back on this plane sends idle slots
      env.ingress[7].set_active(env.slot + 1);
      env.wait_slots(10);
      read_plane_all();
      expect_drained_headers("disabled input active");

      set_sources(SOURCE_UNIFORM, 500000, 0, 3);
      all_active(env.slot + 1, ~16'h2084);
      env.sources_on = 1;
      env.wait_slots(200);
      env.sources_on = 0;
      env.wait_drained(drain_timeout);
      for (int group = 0; group < NUM_GROUPS; group++) rises[group] = env.model.plane.rises[group];
      // every input leaves but input 5, which stays silent until it is
      // disabled; then input 7, active and silent, is enabled and leaves
      all_standby(env.slot + 1, ~16'h20A4);
      env.wait_slots(20);
      read_plane_all();
      if (any_drained('1)) tb_error("an output is drained while input 5 is still on the plane");
      request_all(DRAIN_ENABLE, 5, 0);
      enables[5] = 1'b0;
      settle();
      wait_plane_drained('1, 400, "silent input disabled");
      for (int group = 0; group < NUM_GROUPS; group++) expect_rise(group, rises[group], "silent input disabled");
      read_plane_all();
      request_all(DRAIN_ENABLE, 7, 1);
      enables[7] = 1'b1;
      settle();
      read_plane_all();
      if (any_drained('1)) tb_error("an output is drained while the enabled input 7 is on the plane");
      env.ingress[7].set_standby(env.slot + 1);
      wait_plane_drained('1, 100, "enabled input left");
      read_plane_all();
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = enables;
    endtask

    // A fenced crosspoint holding cells counts as empty: the plane drains
    // with the cells still there
    task test_fence_held();
      int group = 3;
      int row = 5;
      int output_number = 0;
      int port = group * NUM_OUTPUTS + output_number;
      set_modes("port");
      set_delays(2, 4);
      plan.uc_limit[port] = 8;
      plan.eg_limit[port][0] = 4;
      all_standby(0, ~(16'h1 << row));
      bring_up();
      fence_by_departure(group, row, output_number, 0);
      env.wait_slots(20);

      // the last input leaves with its cells stuck behind the fence
      mark_checks();
      env.ingress[row].set_standby(env.slot + 1);
      wait_plane_drained('1, 100, "fenced crosspoint holding cells");
      tb_info($sformatf("crosspoint (row %0d, port %0d) holds %0d cells with the plane drained", row, port,
                        env.slices.live_in(group, row, output_number)));
      if (env.slices.live_in(group, row, output_number) == 0)
        tb_error("the fenced crosspoint holds no cell, so the case was not reached");
      read_plane_all();
      expect_drained_headers("fenced crosspoint");

      recover_by_resync(group, row, output_number);
      read_plane_all();
    endtask

    // An output held by its shaper and one with no egress credit are not
    // drained while their cells wait
    task test_held();
      int shaped = 5;
      int stopped = 10;
      set_modes("port");
      set_delays(2, 6);
      plan.eg_limit[stopped][0] = 2;
      bring_up();
      env.shape_regs.set(shaped, PORT_BUCKET, 1, 2000, 1);
      env.shape_regs.commit();
      env.cfg.drain_ppm[stopped][0] = 0;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].enqueue_unicast(shaped, 0, row % NUM_CLASSES, 2);
        env.ingress[row].enqueue_unicast(stopped, 0, row % NUM_CLASSES, 2);
      end
      env.wait_slots(60);
      all_standby(env.slot + 1);
      env.wait_slots(40);
      read_plane_all();
      if (!env.model.plane.known(shaped) || env.model.plane.drained_of(shaped) || env.model.port_queued[shaped] == 0)
        tb_error($sformatf("port %0d is not held by its shaper with cells waiting", shaped));
      if (!env.model.plane.known(stopped) || env.model.plane.drained_of(stopped) || env.model.port_queued[stopped] == 0)
        tb_error($sformatf("port %0d is not held by its egress credit with cells waiting", stopped));
      mark_checks();
      env.cfg.drain_ppm[stopped][0] = 1000000;
      env.shape_regs.disable_all();
      env.shape_regs.commit();
      wait_plane_drained('1, 400, "shaper and egress credit released");
      read_plane_all();
      expect_drained_headers("held outputs");
    endtask

    // A flush of a disabled output with cells waiting, during a switch-over
    task test_flush();
      int port = 9;
      int unsigned rises[NUM_GROUPS];
      set_modes("random");
      set_delays(2, 6);
      bring_up();
      for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[port][area] = 0;
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].enqueue_unicast(port, row % NUM_SUBPORTS, 0, 3);
      env.wait_slots(80);
      for (int group = 0; group < NUM_GROUPS; group++) rises[group] = env.model.plane.rises[group];
      all_standby(env.slot + 1);
      env.wait_slots(20);
      read_plane_all();
      mark_checks();
      enables[port] = 1'b0;
      request_all(DRAIN_ENABLE, port, 0);
      settle();
      wait_plane_drained('1, 400, "flush");
      read_plane_all();
      expect_drained_headers("flush");
      expect_rise(port / NUM_OUTPUTS, rises[port / NUM_OUTPUTS], "flush");
      for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[port][area] = 1000000;
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = enables;
    endtask

    // A mode change and a multicast resize while the plane drains
    task test_mode_resize();
      int port = 6;
      int row = 11;
      set_modes("port");
      set_delays(2, 8);
      mixed_multicast(4, 4);
      bring_up();
      set_sources(SOURCE_UNIFORM, 600000, 0, 3);
      set_multicast_load(200000, 0);
      traffic(200);
      all_standby(env.slot + 1);
      env.drain_request(owner_of(port), DRAIN_MODE, port, 1);
      request_all(DRAIN_RESIZE, row, 8);
      plan.subport_mode[port] = 1;
      for (int group = 0; group < NUM_GROUPS; group++) plan.mc_area[group][row] = 8;
      for (int count = 0; count < 20; count++) begin
        env.wait_slots(3);
        read_plane(rng.below(NUM_GROUPS));
      end
      settle();
      wait_plane_drained('1, 1000, "mode change and resize");
      read_plane_all();
    endtask

    // A recall of the idle loans of an input that has left, with sharing on
    task test_recall();
      int port = 2;
      int row = 11;
      int start;
      set_modes("port");
      plan.subport_mode[port] = 1;
      set_delays(4, 4);
      plan.uc_limit[port] = XP_DEPTH;
      env.reset_chip();
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      // SHARE_LIVE follows SHARE while the output is disabled
      env.set_share(port, 1, 1, 3);
      env.set_recall_idle(8);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      env.cfg.drain_ppm[port][0] = 300000;
      env.ingress[row].source = SOURCE_PERMUTATION;
      env.ingress[row].dest_port = port;
      env.ingress[row].dest_subport = 0;
      env.ingress[row].load_ppm = 900000;
      env.sources_on = 1;
      env.wait_slots(300);
      env.sources_on = 0;
      start = env.model.share.cnt_recall[port];
      env.ingress[row].set_standby(env.slot + 1);
      env.cfg.drain_ppm[port][0] = 1000000;
      env.wait_slots(200);
      settle();
      tb_info($sformatf("port %0d: %0d recalls after input %0d left", port, env.model.share.cnt_recall[port] - start, row));
      if (env.model.share.cnt_recall[port] == start) tb_error($sformatf("no recall at port %0d after input %0d left", port, row));
      read_plane_all();
      // recall goes off first, because a domain between its recall's revoke
      // and grant holds no credit
      env.set_recall_idle(0);
      env.wait_drains_idle(8000);
      env.check_share_counters();
    endtask

    // A stretched slot during a switch-over, with register reads in its
    // waiting clocks
    task test_stretch();
      set_modes("random");
      set_delays(2, 6);
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, 3);
      traffic(150);
      all_standby(env.slot + 1);
      for (int round = 0; round < 6; round++) begin
        int edge_cycle = env.next_cycle_in_phase(rng.range(1, SLOT_CYCLES - 1));
        env.strobe_pulse(edge_cycle);
        // reads back to back across the waiting clocks
        for (int count = 0; count < 8; count++) read_plane(round % NUM_GROUPS);
        env.wait_slots(rng.range(2, 12));
      end
      wait_plane_drained('1, 400, "stretched slots");
      read_plane_all();
      if (env.model.counter[0][CNT_SLOT_PHASE] == 0) tb_error("no strobe edge out of phase was counted");
    endtask

    // A reset in mid-traffic with some inputs on standby, and register
    // reads in the first clock after it
    task test_reset_plane();
      logic [31:0] data;
      bit error;
      set_modes("random");
      set_delays(2, 16);
      bring_up();
      set_sources(SOURCE_UNIFORM, 700000, 0, 3);
      env.sources_on = 1;
      env.wait_slots(200);
      all_standby(env.slot + 1, 16'h0F0F);
      env.wait_slots(60);
      read_plane_all();

      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1 + rng.below(SLOT_CYCLES);
      env.reset_release_cycle = env.reset_assert_cycle + rng.range(1, 20);
      env.sources_on = 0;
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      env.apb.access(0, 1, REG_PLANE_DRAINED, 0, 0, data, error);
      if (error) tb_error("PLANE_DRAINED read in the first clock after reset gave pslverr");
      env.apb.access(0, 2, REG_PLANE_LEFT_LO, 0, 0, data, error);
      env.apb.access(0, 3, REG_IRQ_STATUS, 0, 0, data, error);
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
      read_plane_all();
      all_standby(env.slot + 1);
      env.sources_on = 1;
      env.wait_slots(10);
      env.sources_on = 0;
      wait_plane_drained('1, 400, "standby after the reset");
      read_plane_all();
    endtask

    // The interrupt: a rise sets it, a write of 1 clears it, IRQ_TEST sets
    // it, and irq_o follows the enable
    task test_irq();
      logic [31:0] data;
      int unsigned rises[NUM_GROUPS];
      set_modes("port");
      set_delays(2, 6);
      bring_up();
      read_plane_all();
      for (int group = 0; group < NUM_GROUPS; group++) rises[group] = env.model.plane.rises[group];
      set_sources(SOURCE_UNIFORM, 300000, 0, 0);
      traffic(100);
      all_standby(env.slot + 1);
      wait_plane_drained('1, 300, "switch-over");
      env.wait_slots(2);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        expect_rise(group, rises[group], "switch-over");
        env.apb.read(group, REG_IRQ_STATUS, data);
        if (data[IRQ_PLANE_DRAINED] !== 1'b1) tb_error($sformatf("instance %0d IRQ_STATUS reads %h after a rise", group, data));
      end
      if (env.vif.irq !== 1'b0) tb_error("irq_o is high with the plane bit not enabled");
      env.apb.write(1, REG_IRQ_ENABLE, 32'h1FF | (32'h1 << IRQ_PLANE_DRAINED));
      env.wait_slots(1);
      if (env.vif.irq !== 1'b1) tb_error("irq_o is low with IRQ_STATUS.PLANE_DRAINED set and enabled");
      clear_plane_irq();
      read_plane_all();
      env.wait_slots(1);
      if (env.vif.irq !== 1'b0) tb_error("irq_o is high after IRQ_STATUS.PLANE_DRAINED was cleared");
      env.apb.write(1, REG_IRQ_TEST, 32'h1 << IRQ_PLANE_DRAINED);
      read_plane(1);
      env.wait_slots(1);
      if (env.vif.irq !== 1'b1) tb_error("irq_o is low after IRQ_TEST set the plane bit");
      env.apb.write(1, REG_IRQ_STATUS, 32'h1 << IRQ_PLANE_DRAINED);
      env.apb.write(1, REG_IRQ_ENABLE, 32'h1FF);
      read_plane_all();

      // an input that comes back and leaves again sets it once more
      for (int group = 0; group < NUM_GROUPS; group++) rises[group] = env.model.plane.rises[group];
      env.ingress[4].set_active(env.slot + 1);
      env.wait_slots(4);
      env.ingress[4].set_standby(env.slot + 1);
      wait_plane_drained('1, 100, "second switch-over");
      env.wait_slots(2);
      for (int group = 0; group < NUM_GROUPS; group++) expect_rise(group, rises[group], "second switch-over");
      read_plane_all();
      clear_plane_irq();

      // PLANE_DRAINED and the status bit read in the clocks around a rise:
      // the marker sent in slot s reaches the core in s + d, and the plane
      // drains at the end of its phase 7
      for (int offset = -1; offset <= 2; offset++) begin
        int row = 4;
        int rise_slot;
        int edge_cycle;
        env.ingress[row].set_active(env.slot + 1);
        env.wait_slots(4);
        env.ingress[row].set_standby(env.slot + 2);
        rise_slot = env.slot + 2 + env.cfg.header_delay[row];
        edge_cycle = phase7_cycle(rise_slot);
        read_at(2, REG_PLANE_DRAINED, edge_cycle + offset, data);
        read_at(2, REG_IRQ_STATUS, edge_cycle + offset + 2, data);
        read_at(3, REG_IRQ_STATUS, edge_cycle + offset + 4, data);
        env.wait_slots(3);
        tb_info($sformatf("rise at the end of clock %0d, reads from clock %0d", edge_cycle, edge_cycle + offset));
        clear_plane_irq();
        read_plane_all();
      end
    endtask
  endclass

  function automatic bit owns(string name);
    return name.len() > 6 && name.substr(0, 5) == "plane_";
  endfunction

  task automatic run_test(virtual rdg_chip_if vif, longint unsigned seed, string name);
    rdg_plane_test test = new(vif, seed);
    test.run(name);
  endtask
endpackage
