// Chip-level tests, chosen by +test=NAME

package rdg_chip_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  class rdg_chip_test;
    rdg_env env;
    rdg_cfg plan;
    rdg_rand rng;
    string name;
    int traffic_slots = 3000;
    int drain_timeout = 8000;
    bit [NUM_PORTS-1:0] enables = '1;
    int busy_target_ppm = 0;
    int latency_target = 0;
    real worst_share;
    int share_window = 8000;
    int grant_slots = 8 * NUM_DOMAINS + 200;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      env = new(vif, seed);
      rng = new(seed * 7 + 3);
      plan = new();
      for (int group = 0; group < NUM_GROUPS; group++) begin
        plan.drain_time[group] = 220;
        plan.refresh_period[group] = 1024;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = XP_DEPTH;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 64;
      end
    endfunction

    // Setup helpers
    function void set_delays(int round_trip_low, int round_trip_high);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int round_trip = rng.range(round_trip_low, round_trip_high);
        int header_delay = rng.range(0, round_trip - 2);
        env.cfg.header_delay[row] = header_delay;
        env.cfg.credit_delay[row] = round_trip - 2 - header_delay;
      end
    endfunction

    function void set_modes(string how);
      for (int port = 0; port < NUM_PORTS; port++)
        case (how)
          "port": plan.subport_mode[port] = 0;
          "subport": plan.subport_mode[port] = 1;
          "half": plan.subport_mode[port] = port >= NUM_PORTS / 2;
          default: plan.subport_mode[port] = rng.below(2);
        endcase
    endfunction

    function int plan_area(int port);
      return plan.subport_mode[port] ? XP_DEPTH / NUM_SUBPORTS : XP_DEPTH;
    endfunction

    function void set_sources(source_kind_e kind, int load_ppm, int class_low, int class_high);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].source = kind;
        env.ingress[row].load_ppm = load_ppm;
        env.ingress[row].class_low = class_low;
        env.ingress[row].class_high = class_high;
        env.ingress[row].dest_mask = enables;
      end
    endfunction

    function void set_permutation();
      int order[NUM_PORTS];
      for (int port = 0; port < NUM_PORTS; port++) order[port] = port;
      for (int index = NUM_PORTS - 1; index > 0; index--) begin
        int other = rng.below(index + 1);
        int keep = order[index];
        order[index] = order[other];
        order[other] = keep;
      end
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].dest_port = order[row];
        env.ingress[row].dest_subport = rng.below(NUM_SUBPORTS);
      end
    endfunction

    // Flow
    task bring_up();
      env.reset_chip();
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + grant_slots);
    endtask

    task traffic(int slots);
      env.sources_on = 1;
      env.wait_slots(slots);
      env.sources_on = 0;
    endtask

    task finish();
      env.wait_drained(drain_timeout);
      env.model.final_check();
      env.check_counters();
      env.report();
      measure();
      if (error_count == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED with %0d errors", error_count);
        $fatal(1, "%0d errors", error_count);
      end
    endtask

    virtual function void measure();
      rdg_ref_model model = env.model;
      if (model.busy_start >= 0) begin
        int window = model.busy_end - model.busy_start;
        int worst = 1 << 30;
        int worst_port = -1;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (!enables[port]) continue;
          if (model.busy_slots[port] < worst) begin
            worst = model.busy_slots[port];
            worst_port = port;
          end
        end
        tb_info($sformatf("busy after warm-up: least busy port %0d at %.3f%% of %0d slots",
                          worst_port, 100.0 * worst / window, window));
        if (busy_target_ppm > 0 && longint'(worst) * 1000000 < longint'(busy_target_ppm) * window)
          tb_error($sformatf("port %0d busy in %0d of %0d slots, below the target of %.2f%%", worst_port, worst,
                             window, busy_target_ppm / 10000.0));
      end
      if (latency_target > 0) begin
        if (model.latency_count == 0) tb_error("no item met an empty crosspoint, latency not measured");
        else if (model.latency_max > latency_target)
          tb_error($sformatf("latency %0d slots at an empty crosspoint, target %0d", model.latency_max, latency_target));
        if (model.share_count == 0) tb_error("core share of the credit loop not measured");
        else if (model.share_max != 2 || model.share_min != 2)
          tb_error($sformatf("core share of the credit loop %0d to %0d slots, specified 2", model.share_min, model.share_max));
      end
    endfunction

    // Tests
    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
      join_none
      case (name)
        "chip_regs": test_regs();
        "chip_uc_directed": test_directed();
        "chip_uc_random": test_random();
        "chip_uc_classes": test_classes();
        "chip_uc_perm_rtt2": test_permutation(2, 2, "port");
        "chip_uc_perm_rtt32": test_permutation(32, 32, "port");
        "chip_uc_perm_mixed": test_permutation(2, 8, "subport");
        "chip_uc_bursty": test_bursty();
        "chip_uc_backpressure": test_backpressure();
        "chip_uc_limit1_rtt64": test_limit1();
        "chip_uc_limits": test_limits();
        "chip_uc_sparse_sync": test_sparse_sync();
        "chip_quarter_disabled": test_quarter_disabled();
        "chip_wrr_shares": test_shares();
        "chip_err_crc": test_errors("crc");
        "chip_err_disabled": test_errors("disabled");
        "chip_err_malformed": test_errors("malformed");
        "chip_err_ecf": test_errors("ecf");
        "chip_err_ecf_limit1": test_errors("ecf_limit1");
        "chip_err_violation": test_violation();
        "chip_reset_mid": test_reset(0);
        "chip_reset_mc": test_reset(300000);
        "chip_uc_refresh": test_refresh();
        "chip_uc_hotspot": test_hotspot();
        "chip_err_ram_single": test_ram_single();
        "chip_mixed_soak": test_soak();
        "chip_err_slot_phase": test_slot_phase();
        "chip_uc_mc_areas": test_mc_areas();
        "chip_wrr_commit": test_commit();
        "chip_mc_basic": test_multicast();
        "chip_mc_random": test_mc_random("random");
        "chip_mc_blocked": test_mc_random("blocked");
        "chip_mc_disabled": test_mc_random("disabled");
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish();
    endtask

    // Register reset values, read and write, unmapped addresses
    task test_regs();
      logic [31:0] data;
      bit error;
      env.reset_chip();
      for (int group = 0; group < NUM_GROUPS; group++) begin
        check_read(group, REG_ID, ID_VALUE, "ID");
        check_read(group, REG_CONFIG, {6'd0, 2'(group), 8'(XP_DEPTH - 1), 8'(NUM_OUTPUTS), 8'(NUM_INPUTS)}, "CONFIG");
        check_read(group, REG_COMMIT, 0, "COMMIT");
        check_read(group, REG_PORT_EN_LO, 0, "PORT_EN_LO");
        check_read(group, REG_PORT_EN_HI, 0, "PORT_EN_HI");
        check_read(group, REG_SUBPORT_MODE, 0, "SUBPORT_MODE");
        check_read(group, REG_REFRESH_PERIOD, 1024, "REFRESH_PERIOD");
        check_read(group, REG_DRAIN_TIME, 1024, "DRAIN_TIME");
        check_read(group, REG_DRAIN_TIMEOUT, 'h10000, "DRAIN_TIMEOUT");
        check_read(group, REG_SCRUB_CTRL, 1, "SCRUB_CTRL");
        check_read(group, REG_IRQ_STATUS, 0, "IRQ_STATUS");
        check_read(group, REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
        check_read(group, REG_VIOLATION_CAPTURE, 0, "VIOLATION_CAPTURE");
        for (int index = 0; index < NUM_COUNTERS; index++)
          check_read(group, REG_COUNTERS + 4 * index, 0, counter_name(index));
        for (int row = 0; row < NUM_INPUTS; row++) begin
          check_read(group, REG_MC_AREA + 4 * row, 0, "MC_AREA");
          check_read(group, REG_MC_LIMIT + 4 * row, 1, "MC_LIMIT");
        end
        for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
          check_read(group, REG_UC_LIMIT + 4 * output_index, 1, "UC_LIMIT");
          check_read(group, REG_EG_LIMIT + 8 * output_index, 32'h01010101, "EG_LIMIT");
          check_read(group, REG_EG_LIMIT + 8 * output_index + 4, 1, "EG_LIMIT multicast");
          check_read(group, REG_CLASS_MODE + 16 * output_index, 'hFF, "CLASS_MODE");
          check_read(group, REG_CLASS_MIN_BW + 16 * output_index, 0, "CLASS_MIN_BW");
          check_read(group, REG_CLASS_MIN_BW + 16 * output_index + 4, 0, "CLASS_MIN_BW");
          check_read(group, REG_FENCE + 8 * output_index, 0, "FENCE");
        end
        for (int word = 0; word < NUM_OUTPUTS * NUM_INPUTS / 4; word++)
          check_read(group, REG_WRR_WEIGHT + 4 * word, 32'h01010101, "WRR_WEIGHT");
      end

      // writes, limits of zero, byte strobes, group select
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int value = rng.range(2, 255);
        env.apb.write(group, REG_UC_LIMIT, 32'(value));
        env.apb.write(group, REG_UC_LIMIT + 4, 32'h0);
        env.apb.write(group, REG_REFRESH_PERIOD, 32'(100 + group));
        env.apb.write(group, REG_EG_LIMIT, 32'h44332211);
        env.apb.write(group, REG_EG_LIMIT, 32'h00AA0000, 4'b0100);
        env.apb.write(group, REG_WRR_WEIGHT, 32'h05040302);
        env.apb.write(group, REG_WRR_WEIGHT, 32'h00000000, 4'b0001);
        env.apb.write(group, REG_IRQ_ENABLE, 32'h1FF);
        env.apb.write(group, REG_IRQ_TEST, 32'h004);
        check_read(group, REG_UC_LIMIT, value, "UC_LIMIT after write");
        check_read(group, REG_UC_LIMIT + 4, 1, "UC_LIMIT written 0");
        check_read(group, REG_REFRESH_PERIOD, 100 + group, "REFRESH_PERIOD after write");
        check_read(group, REG_EG_LIMIT, 32'h44AA2211, "EG_LIMIT after byte write");
        check_read(group, REG_WRR_WEIGHT, 32'h05040301, "WRR_WEIGHT shadow after writes");
        check_read(group, REG_IRQ_STATUS, 32'h004, "IRQ_STATUS after IRQ_TEST");
      end
      env.wait_slots(2);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with a test interrupt enabled");
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.write(group, REG_IRQ_STATUS, 32'h004);
        check_read(group, REG_IRQ_STATUS, 0, "IRQ_STATUS after clear");
        env.apb.write(group, REG_COUNTERS, 32'h0);
        env.apb.access(0, group, 'h0F0, 0, 0, data, error);
        if (!error || data !== 0) tb_error($sformatf("instance %0d: unmapped read gave pslverr %0d data %h", group, error, data));
        env.apb.access(1, group, 'h04C, 32'hFFFFFFFF, 4'hF, data, error);
        if (!error) tb_error($sformatf("instance %0d: unmapped write gave no pslverr", group));
      end
      env.wait_slots(2);
      if (env.vif.irq !== 1'b0) begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          env.apb.read(group, REG_IRQ_STATUS, data);
          tb_info($sformatf("instance %0d IRQ_STATUS %h", group, data));
        end
        tb_error("irq_o high after every status bit was cleared");
      end
      env.reset_chip();
      for (int group = 0; group < NUM_GROUPS; group++) begin
        check_read(group, REG_UC_LIMIT, 1, "UC_LIMIT after reset");
        check_read(group, REG_REFRESH_PERIOD, 1024, "REFRESH_PERIOD after reset");
      end

      // a write while the reset is asserted is ignored
      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1;
      env.reset_release_cycle = env.cycle + 20;
      env.apb.write(3, REG_UC_LIMIT, 32'd77);
      do @(posedge env.vif.clk); while (env.cycle <= env.reset_release_cycle);
      check_read(3, REG_UC_LIMIT, 1, "UC_LIMIT written during reset");
    endtask

    task check_read(int group, int offset, logic [31:0] expected, string what);
      logic [31:0] data;
      env.apb.read(group, offset, data);
      if (data !== expected)
        tb_error($sformatf("instance %0d %s (offset %h) reads %h, expected %h", group, what, offset, data, expected));
    endtask

    // Single cells, short bursts and a hot spot at one class, modes mixed
    task test_directed();
      int cls = 3;
      set_modes("half");
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 4;
      set_delays(2, 2);
      latency_target = 3;
      bring_up();
      for (int round = 0; round < 16; round++) begin
        for (int row = 0; row < NUM_INPUTS; row++)
          env.ingress[row].enqueue_unicast((row + round) % NUM_PORTS, round % NUM_SUBPORTS, cls);
        env.wait_slots(12);
      end
      for (int row = 0; row < NUM_INPUTS; row++)
        env.ingress[row].enqueue_unicast((row * 5 + 1) % NUM_PORTS, row % NUM_SUBPORTS, cls, 12);
      env.wait_slots(200);
      for (int row = 0; row < NUM_INPUTS; row++)
        env.ingress[row].enqueue_unicast(0, row % NUM_SUBPORTS, cls, 6);
      env.wait_slots(300);
    endtask

    // Egress limits start at the egress loop of the port, so that a slow
    // port cannot hold a backlog past the drain time; small limits are the
    // backpressure test's
    task test_random();
      set_modes("random");
      set_delays(2, 64);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = rng.range(1, plan_area(port));
        for (int area = 0; area < NUM_AREAS; area++) begin
          plan.eg_limit[port][area] = rng.range(env.cfg.round_trip(port), 96);
          env.cfg.drain_ppm[port][area] = rng.range(500000, 1000000);
        end
      end
      bring_up();
      set_sources(SOURCE_UNIFORM, 700000, 2, 2);
      traffic(traffic_slots);
    endtask

    task test_classes();
      rdg_class_regs class_regs = new(env.apb, env.model.classes, env.mark_regs);
      set_modes("random");
      set_delays(2, 16);
      bring_up();
      class_regs.write_mix(env.seed * 3 + 1);
      set_sources(SOURCE_UNIFORM, 900000, 0, NUM_CLASSES - 1);
      traffic(traffic_slots);
    endtask

    // Work conservation: each input to one output, credit limit equal to the
    // round trip of its link
    task test_permutation(int round_trip_low, int round_trip_high, string modes);
      set_modes(modes);
      set_delays(round_trip_low, round_trip_high);
      set_permutation();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int port = env.ingress[row].dest_port;
        plan.uc_limit[port] = env.cfg.round_trip(row);
        if (plan.uc_limit[port] > plan_area(port))
          $fatal(1, "round trip %0d above the area of port %0d", plan.uc_limit[port], port);
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 255;
      end
      busy_target_ppm = 995000;
      bring_up();
      set_sources(SOURCE_PERMUTATION, 1000000, 1, 1);
      env.model.busy_start = env.slot + 100;
      env.model.busy_end = env.slot + traffic_slots;
      traffic(traffic_slots + 2);
    endtask

    task test_bursty();
      rdg_class_regs class_regs = new(env.apb, env.model.classes, env.mark_regs);
      set_modes("subport");
      set_delays(2, 64);
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = plan_area(port);
      bring_up();
      class_regs.write_mix(env.seed * 3 + 2);
      set_sources(SOURCE_BURSTY, 900000, 0, NUM_CLASSES - 1);
      // a deep input queue, so that slow destinations do not hold back the load
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].queue_cap = 256;
      env.sources_on = 1;
      env.wait_slots(500);
      begin
        int offered = -generated_total();
        int delivered = -env.model.delivered;
        int window = traffic_slots - 500;
        env.wait_slots(window);
        offered += generated_total();
        delivered += env.model.delivered;
        tb_info($sformatf("bursty load: offered %0d cells in %0d slots (%.1f%% of the input slots), delivered %0d (%.2f%% of offered)",
                          offered, window, 100.0 * offered / (NUM_INPUTS * window), delivered, 100.0 * delivered / offered));
      end
      env.sources_on = 0;
    endtask

    function int generated_total();
      int count = 0;
      for (int row = 0; row < NUM_INPUTS; row++) count += env.ingress[row].generated;
      return count;
    endfunction

    task test_backpressure();
      set_modes("random");
      set_delays(2, 16);
      for (int port = 0; port < NUM_PORTS; port++)
        for (int area = 0; area < NUM_AREAS; area++) begin
          plan.eg_limit[port][area] = rng.range(2, 16);
          env.cfg.drain_ppm[port][area] = rng.range(300000, 900000);
        end
      drain_timeout = 12000;
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, 0);
      fork
        traffic(traffic_slots);
        repeat (6) begin
          int port = rng.below(NUM_PORTS);
          env.wait_slots(rng.range(100, 400));
          env.egress[port].stalled = 1;
          env.wait_slots(rng.range(50, 200));
          env.egress[port].stalled = 0;
        end
      join
    endtask

    // A credit of 1 over a round trip of 64 carries one item per 64 slots
    task test_limit1();
      set_modes("random");
      set_delays(64, 64);
      set_permutation();
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 1;
      bring_up();
      set_sources(SOURCE_PERMUTATION, 1000000, 0, 0);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].queue_cap = 4;
      traffic(traffic_slots);
      for (int port = 0; port < NUM_PORTS; port++) begin
        int expected = traffic_slots / 64;
        if (env.model.delivered_port[port] < expected - 2)
          tb_error($sformatf("port %0d delivered %0d cells in %0d slots at limit 1, round trip 64",
                             port, env.model.delivered_port[port], traffic_slots));
      end
      tb_info($sformatf("port 0 delivered %0d cells in %0d slots", env.model.delivered_port[0], traffic_slots));
    endtask

    task test_limits();
      int limits[8] = '{1, 2, 3, 5, 8, 13, 21, 32};
      set_modes("random");
      set_delays(2, 64);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = limits[port % 8];
        if (plan.uc_limit[port] > plan_area(port)) plan.uc_limit[port] = plan_area(port);
      end
      bring_up();
      set_sources(SOURCE_UNIFORM, 600000, 5, 5);
      traffic(traffic_slots);
    endtask

    task test_sparse_sync();
      env.cfg.sync_every = 4;
      set_modes("random");
      set_delays(2, 20);
      bring_up();
      set_sources(SOURCE_UNIFORM, 800000, 0, 3);
      traffic(traffic_slots);
    endtask

    task test_quarter_disabled();
      rdg_class_regs class_regs = new(env.apb, env.model.classes, env.mark_regs);
      enables = '1;
      for (int count = 0; count < NUM_PORTS / 4; count++) begin
        int port;
        do port = rng.below(NUM_PORTS); while (!enables[port]);
        enables[port] = 1'b0;
      end
      set_modes("random");
      set_delays(2, 64);
      bring_up();
      class_regs.write_mix(env.seed * 3 + 3);
      set_sources(SOURCE_BURSTY, 800000, 0, NUM_CLASSES - 1);
      traffic(traffic_slots);
    endtask

    // Four saturated crosspoints per output, weights 10, 20, 40 and 80; the
    // egress drains a quarter of the slots so that every crosspoint stays full
    task test_shares();
      int weights[4] = '{10, 20, 40, 80};
      int window = share_window;
      set_modes("port");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.eg_limit[port][0] = 4;
        env.cfg.drain_ppm[port][0] = 250000;
        for (int row = 0; row < NUM_INPUTS; row++)
          plan.weight[port][row] = weights[(row + port) % 4];
      end
      bring_up();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].source = SOURCE_SATURATE;
        env.ingress[row].dest_mask = '0;
        for (int step_index = 0; step_index < 4; step_index++)
          env.ingress[row].dest_mask[(row / 4) * 4 + (row + step_index) % 4] = 1'b1;
      end
      env.model.busy_start = env.slot + 400;
      env.model.busy_end = env.slot + 400 + window;
      traffic(window + 400);
      worst_share = 0.0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        int served = 0;
        int weight_sum = 0;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          served += env.model.window_departures[port][row];
          if (env.model.window_departures[port][row] > 0 || env.ingress[row].dest_mask[port]) weight_sum += plan.weight[port][row];
        end
        for (int row = 0; row < NUM_INPUTS; row++) begin
          real share, expected;
          if (!env.ingress[row].dest_mask[port]) continue;
          share = real'(env.model.window_departures[port][row]) / served;
          expected = real'(plan.weight[port][row]) / weight_sum;
          if (port == 0) tb_info($sformatf("port 0 row %0d weight %0d: share %.4f, programmed %.4f",
                                           row, plan.weight[port][row], share, expected));
          if (share < expected * 0.98 || share > expected * 1.02)
            tb_error($sformatf("port %0d row %0d share %.4f, programmed %.4f", port, row, share, expected));
          if ((share - expected) / expected > worst_share) worst_share = (share - expected) / expected;
          if ((expected - share) / expected > worst_share) worst_share = (expected - share) / expected;
        end
      end
      tb_info($sformatf("largest share deviation over all ports: %.2f%% of the programmed share (limit 2%%)",
                        100.0 * worst_share));
    endtask

    // Faults in mid-traffic, each counted as specified
    task test_errors(string kind);
      if (kind == "disabled") begin
        enables = '1;
        enables[3] = 1'b0;
        enables[9] = 1'b0;
        enables[14] = 1'b0;
        enables[6] = 1'b0;
      end
      set_modes("random");
      set_delays(2, 32);
      // A lost report at an egress limit of 1 or 2 must heal at a later turn.
      if (kind == "ecf_limit1") begin
        set_delays(2, 8);
        for (int port = 0; port < NUM_PORTS; port++)
          for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = rng.range(1, 2);
        drain_timeout = 12000;
      end
      bring_up();
      set_sources(SOURCE_UNIFORM, kind == "ecf_limit1" ? 200000 : 500000, 0, 1);
      fork
        traffic(traffic_slots);
        begin
          env.wait_slots(200);
          for (int round = 0; round < 6; round++) begin
            int row = rng.below(NUM_INPUTS);
            int port = rng.below(NUM_PORTS);
            case (kind)
              "crc": begin
                row = (round * 5) % NUM_INPUTS;
                env.ingress[row].inject("bad_crc", port);
              end
              "disabled": begin
                env.ingress[3].inject("disabled", port);
                env.ingress[row].inject("disabled", 9);
                env.ingress[row].inject("disabled", 14, 1, 2);
              end
              "malformed": begin
                env.ingress[row].inject("malformed_two_bits", port);
                env.ingress[(row + 1) % NUM_INPUTS].inject("malformed_high_bit", port);
              end
              "ecf", "ecf_limit1": begin
                env.egress[port].bad_check_pending++;
                env.egress[(port + 3) % NUM_PORTS].bad_area_pending++;
              end
            endcase
            env.wait_slots(400);
          end
        end
      join

      // a write clears a counter
      if (kind == "malformed") begin
        env.wait_drained(drain_timeout);
        env.check_counters();
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          env.apb.write(1, REG_COUNTERS + 4 * index, 32'h1234);
          env.model.counter[1][index] = 0;
        end
      end
    endtask

    // A misbehaving interface sends beyond its credit into a full unicast
    // area of instance 2, then into a full multicast pool of instance 1
    task test_violation();
      int row = 5;
      int port = 10;
      int mc_group = 1;
      set_modes("port");
      plan.subport_mode[port] = 1;
      set_delays(2, 8);
      plan.uc_limit[port] = XP_DEPTH / NUM_SUBPORTS;
      plan.eg_limit[port][2] = 1;
      env.cfg.drain_ppm[port][2] = 0;
      plan.mc_area[mc_group][row] = 4;
      plan.mc_limit[mc_group][row] = 4;
      plan.eg_limit[mc_group * NUM_OUTPUTS][MC_AREA_INDEX] = 1;
      env.cfg.drain_ppm[mc_group * NUM_OUTPUTS][MC_AREA_INDEX] = 0;
      bring_up();
      set_sources(SOURCE_UNIFORM, 300000, 0, 0);
      for (int other = 0; other < NUM_INPUTS; other++) env.ingress[other].dest_mask[port] = 1'b0;
      env.sources_on = 1;
      env.ingress[row].enqueue_unicast(port, 2, 4, XP_DEPTH / NUM_SUBPORTS + 4);
      env.wait_slots(200);
      for (int count = 0; count < 3; count++) begin
        env.ingress[row].inject("no_credit", port, 2, 4);
        env.wait_slots(5);
      end
      env.wait_slots(100);
      env.cfg.drain_ppm[port][2] = 1000000;

      // fill the pool of row 5 behind a stopped multicast area, then one more
      for (int count = 0; count < 8; count++)
        env.ingress[row].enqueue(env.ingress[row].make_multicast(mc_group, 16'h0001, 2));
      env.wait_slots(100);
      env.ingress[row].inject_multicast(mc_group, 16'h0001, 2);
      env.wait_slots(50);
      env.cfg.drain_ppm[mc_group * NUM_OUTPUTS][MC_AREA_INDEX] = 1000000;
      traffic(traffic_slots);
    endtask

    // Reset in mid-traffic; the first clock after reset carries an APB access
    // and a header
    task test_reset(int multicast_ppm);
      logic [31:0] data;
      bit error;
      set_modes("random");
      set_delays(2, 24);
      if (multicast_ppm > 0)
        for (int group = 0; group < NUM_GROUPS; group++)
          for (int row = 0; row < NUM_INPUTS; row++) begin
            plan.mc_area[group][row] = rng.range(1, MC_AREA_MAX);
            plan.mc_limit[group][row] = MC_AREA_MAX;
          end
      bring_up();
      set_sources(SOURCE_UNIFORM, 800000, 0, multicast_ppm > 0 ? 3 : 0);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].multicast_ppm = multicast_ppm;
      env.sources_on = 1;
      env.wait_slots(700);

      // a reset released at some other phase first
      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1 + rng.below(SLOT_CYCLES);
      env.reset_release_cycle = env.reset_assert_cycle + rng.range(1, 20);
      env.sources_on = 0;
      do @(posedge env.vif.clk); while (env.cycle <= env.reset_release_cycle);
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
      env.sources_on = 1;
      env.wait_slots(rng.range(300, 600));

      // release at a header phase, while the instance is still unaligned
      // The test steps on rising edges, so it never races the pin loop,
      // which works on falling edges.
      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1;
      env.reset_release_cycle = env.next_cycle_in_phase(PH_HEADER);
      while (env.reset_release_cycle < env.cycle + 12) env.reset_release_cycle += SLOT_CYCLES;
      env.cfg.header_delay[0] = 0;
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      // the headers still on the link are lost with the reset anyway
      env.ingress[0].header_line.delete();
      env.ingress[0].inject("first_cycle", 1);
      env.apb.access(0, 2, REG_PORT_EN_LO, 0, 0, data, error);
      if (data !== 0 || error) tb_error($sformatf("APB read in the first clock after reset gave %h, error %0d", data, error));
      env.apb.access(1, 1, REG_REFRESH_PERIOD, 32'd77, 4'hF, data, error);
      check_read(1, REG_REFRESH_PERIOD, 77, "REFRESH_PERIOD written just after reset");
      env.sources_on = 0;

      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
      traffic(traffic_slots);
    endtask

    // Single-bit errors injected into the link and pointer memories in
    // mid-traffic are corrected. A corrupted word that is written again
    // before any read is never seen, so the count has a range.
    task test_ram_single();
      int injected[NUM_GROUPS];
      logic [31:0] data;
      set_modes("random");
      set_delays(2, 16);
      bring_up();
      set_sources(SOURCE_UNIFORM, 800000, 0, 3);
      fork
        traffic(traffic_slots);
        begin
          env.wait_slots(300);
          for (int round = 0; round < 12; round++) begin
            int group = rng.below(NUM_GROUPS);
            logic [31:0] request = '0;
            request[0] = 1'b1;
            request[1] = rng.below(2);
            request[15:8] = 8'(rng.below(NUM_BANK_GROUPS * NUM_OUTPUTS));
            request[23:16] = 8'(rng.below(10));
            env.apb.write(group, REG_ERR_INJECT, request);
            injected[group]++;
            for (int attempt = 0; attempt < 50; attempt++) begin
              env.apb.read(group, REG_ERR_INJECT, data);
              if (!data[0]) break;
            end
            if (data[0]) tb_error($sformatf("instance %0d: ERR_INJECT still armed", group));
            env.wait_slots(rng.range(50, 150));
          end
        end
      join
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.model.counter_min[group][CNT_RAM_SINGLE] = 0;
        env.model.counter_max[group][CNT_RAM_SINGLE] = 2 * injected[group];
      end
    endtask

    // Everything mixed over a longer run
    task test_soak();
      rdg_class_regs class_regs = new(env.apb, env.model.classes, env.mark_regs);
      set_modes("random");
      set_delays(2, 64);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = rng.range(0, MC_AREA_MAX);
          plan.mc_limit[group][row] = rng.range(1, MC_AREA_MAX);
        end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = rng.range(1, plan_area(port));
        for (int row = 0; row < NUM_INPUTS; row++) plan.weight[port][row] = rng.range(1, 255);
        // egress limits above the egress loop, so that the backlog drains in time
        for (int area = 0; area < NUM_AREAS; area++) begin
          plan.eg_limit[port][area] = rng.range(env.cfg.round_trip(port) + 8, 160);
          env.cfg.drain_ppm[port][area] = rng.range(700000, 1000000);
        end
      end
      drain_timeout = 12000;
      bring_up();
      class_regs.write_mix(env.seed * 3 + 4);
      set_sources(SOURCE_BURSTY, 700000, 0, NUM_CLASSES - 1);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (row % 2) env.ingress[row].source = SOURCE_UNIFORM;
        env.ingress[row].multicast_ppm = 150000;
        env.ingress[row].broadcast_ppm = 200000;
      end
      fork
        traffic(8000);
        poll_registers(7000);
      join
    endtask

    // Status and counter reads while the cells flow; counters only grow
    task poll_registers(int slots);
      int stop = env.slot + slots;
      logic [31:0] last[NUM_GROUPS];
      logic [31:0] data;
      while (env.slot < stop) begin
        int group = rng.below(NUM_GROUPS);
        env.apb.read(group, REG_COUNTERS + 4 * CNT_ARRIVALS, data);
        if (data < last[group])
          tb_error($sformatf("instance %0d CNT_ARRIVALS went back from %0d to %0d", group, last[group], data));
        last[group] = data;
        env.apb.read(group, REG_STATUS, data);
        if (data[1:0] !== 2'b11) tb_error($sformatf("instance %0d STATUS %h during traffic", group, data));
        env.wait_slots(rng.range(5, 40));
      end
    endtask

    // Refresh turns every 1 to 8 slots hold back the changed domains
    task test_refresh();
      set_modes("random");
      set_delays(2, 32);
      // DRAIN_TIME by the rule W + R - 3, with W = n * 2 + ceil(n * 2 / (P - 1))
      // and n = NUM_DOMAINS after a reset
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int period = rng.range(2, 8);
        plan.refresh_period[group] = period;
        plan.drain_time[group] = 2 * NUM_DOMAINS + (2 * NUM_DOMAINS + period - 2) / (period - 1) + 32 - 3 + 8;
      end
      bring_up();
      set_sources(SOURCE_UNIFORM, 700000, 0, 2);
      traffic(traffic_slots);
    endtask

    // Every input onto the four sub-ports of one output, all classes
    task test_hotspot();
      int port = 5;
      set_modes("random");
      plan.subport_mode[port] = 1;
      set_delays(2, 16);
      for (int area = 0; area < NUM_SUBPORTS; area++) plan.eg_limit[port][area] = rng.range(2, 12);
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, NUM_CLASSES - 1);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].dest_mask = '0;
        env.ingress[row].dest_mask[port] = 1'b1;
        if (row % 4 == 0) env.ingress[row].dest_mask[(port + 1 + row) % NUM_PORTS] = 1'b1;
      end
      traffic(traffic_slots);
    endtask

    // A strobe out of phase while the ports are idle, then traffic with
    // strobes in phases 2 and 7 and one in a waiting clock. Every slot they
    // stretch goes on to its phase 7, so the scoreboard loses nothing.
    task test_slot_phase();
      int edge_cycle;
      set_modes("random");
      set_delays(2, 16);
      bring_up();
      set_sources(SOURCE_UNIFORM, 600000, 0, 1);
      traffic(1000);
      env.wait_drained(drain_timeout);
      @(posedge env.vif.clk);
      env.strobe_pulse(env.next_cycle_in_phase(4));
      env.wait_slots(40);

      env.sources_on = 1;
      env.wait_slots(300);
      @(posedge env.vif.clk);
      env.strobe_pulse(env.next_cycle_in_phase(2));
      env.wait_slots(300);
      @(posedge env.vif.clk);
      edge_cycle = env.next_cycle_in_phase(7);
      env.strobe_pulse(edge_cycle);
      do @(posedge env.vif.clk); while (env.cycle < edge_cycle + 3);
      if (env.phase != -1) tb_error($sformatf("phase %0d three clocks after a strobe in phase 7", env.phase));
      env.strobe_pulse(env.cycle + 1);
      env.wait_slots(400);
      env.sources_on = 0;
    endtask

    // Unicast with multicast areas of 0 to MC_AREA_MAX per row: the unicast
    // areas shrink, the first fresh address moves and the limit follows the
    // smaller area
    task test_mc_areas();
      set_modes("random");
      set_delays(2, 32);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = (row % 4 == 0) ? 0 : rng.range(1, MC_AREA_MAX);
          plan.mc_limit[group][row] = rng.range(1, MC_AREA_MAX);
        end
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = plan_area(port);
      bring_up();
      set_sources(SOURCE_UNIFORM, 800000, 0, 1);
      traffic(traffic_slots);
    endtask

    // New weights through COMMIT in mid-traffic; the decisions follow them
    // from the slot after the write
    task test_commit();
      logic [31:0] data;
      set_modes("port");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.eg_limit[port][0] = 4;
        env.cfg.drain_ppm[port][0] = 500000;
        for (int row = 0; row < NUM_INPUTS; row++) plan.weight[port][row] = rng.range(1, 255);
      end
      bring_up();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].source = SOURCE_SATURATE;
        env.ingress[row].dest_mask = '0;
        for (int step_index = 0; step_index < 4; step_index++)
          env.ingress[row].dest_mask[(row / 4) * 4 + (row + step_index) % 4] = 1'b1;
      end
      env.sources_on = 1;
      for (int round = 0; round < 4; round++) begin
        env.wait_slots(500);
        for (int group = 0; group < NUM_GROUPS; group++) begin
          for (int word = 0; word < NUM_OUTPUTS * NUM_INPUTS / 4; word++) begin
            data = '0;
            for (int lane = 0; lane < 4; lane++) begin
              int byte_index = 4 * word + lane;
              int port = group * NUM_OUTPUTS + byte_index / NUM_INPUTS;
              int row = byte_index % NUM_INPUTS;
              plan.weight[port][row] = rng.range(1, 255);
              data[8*lane +: 8] = 8'(plan.weight[port][row]);
            end
            env.apb.write(group, REG_WRR_WEIGHT + 4 * word, data);
          end
        end
        for (int port = 0; port < NUM_PORTS; port++)
          for (int row = 0; row < NUM_INPUTS; row++) env.model.next_weight[port][row] = plan.weight[port][row];
        // Each COMMIT write ends in phase 2, well clear of the slot boundary.
        for (int group = 0; group < NUM_GROUPS; group++) begin
          do @(posedge env.vif.clk); while (env.phase != 0);
          env.apb.write(group, REG_COMMIT, 32'h1);
          env.model.weight_change_slot[group] = env.slot + 1;
        end
      end
      env.wait_slots(500);
      env.sources_on = 0;
    endtask

    // Unicast and multicast mixed. "blocked" stops the multicast egress area
    // of one output for a while under fan-outs to whole groups; "disabled"
    // turns off a quarter of the ports, so that fan-outs lose bits and some
    // lose all of them.
    task test_mc_random(string how);
      int blocked_port = 6;
      if (how == "disabled") begin
        enables = '1;
        enables[1] = 1'b0;
        enables[2] = 1'b0;
        enables[3] = 1'b0;
        enables[13] = 1'b0;
      end
      set_modes("random");
      set_delays(2, 24);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = rng.range(1, MC_AREA_MAX);
          plan.mc_limit[group][row] = rng.range(1, MC_AREA_MAX);
        end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = rng.range(1, plan_area(port));
        for (int area = 0; area < NUM_AREAS; area++) begin
          plan.eg_limit[port][area] = rng.range(env.cfg.round_trip(port), 48);
          env.cfg.drain_ppm[port][area] = rng.range(600000, 1000000);
        end
      end
      if (how == "blocked") begin
        plan.eg_limit[blocked_port][MC_AREA_INDEX] = 2;
        env.cfg.drain_ppm[blocked_port][MC_AREA_INDEX] = 0;
      end
      bring_up();
      set_sources(SOURCE_UNIFORM, 700000, 0, 3);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].multicast_ppm = 300000;
        env.ingress[row].broadcast_ppm = (how == "blocked") ? 500000 : 100000;
      end
      if (how == "blocked") begin
        traffic(1500);
        env.cfg.drain_ppm[blocked_port][MC_AREA_INDEX] = 1000000;
        traffic(1500);
      end else begin
        traffic(traffic_slots);
      end
    endtask

    task test_multicast();
      set_modes("random");
      set_delays(2, 16);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = MC_AREA_MAX / 2;
          plan.mc_limit[group][row] = MC_AREA_MAX / 2;
        end
      bring_up();
      for (int round = 0; round < 40; round++) begin
        for (int row = 0; row < NUM_INPUTS; row++) begin
          int group = rng.below(NUM_GROUPS);
          logic [BITMAP_W-1:0] bitmap = '0;
          bitmap[NUM_OUTPUTS-1:0] = NUM_OUTPUTS'(rng.range(1, (1 << NUM_OUTPUTS) - 1));
          env.ingress[row].enqueue(env.ingress[row].make_multicast(group, bitmap, rng.below(2)));
          env.ingress[row].enqueue_unicast(rng.below(NUM_PORTS), rng.below(NUM_SUBPORTS), rng.below(2));
        end
        env.wait_slots(10);
      end
    endtask
  endclass
endpackage
