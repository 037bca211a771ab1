// Chip-level tests of congestion marking, chosen by +test=NAME
//
// The scoreboard checks the mark of every egress header against the model.
// Each test here also checks what marking is for, from the model's counts
// of marked and unmarked cells per flow (env.model.marks).

package rdg_mark_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;
  import rdg_chip_test_pkg::*;

  function automatic bit owns(string name);
    return name inside {"mark_perm_rtt2", "mark_perm_rtt32", "mark_hotspot_near_far", "mark_hotspot_3to1",
                        "mark_hotspot_4to1", "mark_far_slow_egress", "mark_far_shaped", "mark_class_light",
                        "mark_thresholds"};
  endfunction

  typedef struct {
    int row;
    int port;
    int subport;
    int cls;
    int load_ppm;
  } light_flow_t;

  class rdg_mark_test extends rdg_chip_test;
    rdg_mark_model marks;
    light_flow_t light_flows[$];
    rdg_rand light_rng;
    bit light_on;
    int hot_port = 6;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      marks = env.model.marks;
      light_rng = new(seed * 11 + 5);
      traffic_slots = 1500;
    endfunction

    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
        feed_light();
      join_none
      case (name)
        "mark_perm_rtt2": test_permutation_marks(2);
        "mark_perm_rtt32": test_permutation_marks(32);
        "mark_hotspot_near_far": test_near_far();
        "mark_hotspot_3to1": test_hotspot_marks(3);
        "mark_hotspot_4to1": test_hotspot_marks(4);
        "mark_far_slow_egress": test_far_alone(0);
        "mark_far_shaped": test_far_alone(1);
        "mark_class_light": test_class_light();
        "mark_thresholds": test_thresholds();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish_marked();
    endtask

    task finish_marked();
      env.wait_drained(drain_timeout);
      env.model.final_check();
      env.check_counters();
      env.mark_regs.check_marked(name);
      env.report();
      tb_info($sformatf("%s: marking cover points without a hit in this run:%s", name, marks.kinds_missing()));
      if (marks.checked == 0) tb_error("no mark was checked with marking on");
      if (error_count == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED with %0d errors", error_count);
        $fatal(1, "%0d errors", error_count);
      end
    endtask

    // Set-up
    // Light flows send one cell with the chance of their load in each slot,
    // beside the sources of the ingress models
    task feed_light();
      forever begin
        env.wait_slots(1);
        if (!light_on) continue;
        foreach (light_flows[index])
          if (light_rng.chance(light_flows[index].load_ppm))
            env.ingress[light_flows[index].row].enqueue_unicast(light_flows[index].port, light_flows[index].subport,
                                                               light_flows[index].cls);
      end
    endtask

    function void add_light(int row, int port, int subport, int cls, int load_ppm);
      light_flow_t flow = '{row, port, subport, cls, load_ppm};
      light_flows.push_back(flow);
    endfunction

    function void set_round_trip(int row, int round_trip);
      int header_delay = rng.range(0, round_trip - 2);
      env.cfg.header_delay[row] = header_delay;
      env.cfg.credit_delay[row] = round_trip - 2 - header_delay;
    endfunction

    // One input at full rate to one destination and class
    function void full_rate(int row, int port, int subport, int cls);
      env.ingress[row].source = SOURCE_PERMUTATION;
      env.ingress[row].load_ppm = 1000000;
      env.ingress[row].dest_port = port;
      env.ingress[row].dest_subport = subport;
      env.ingress[row].class_low = cls;
      env.ingress[row].class_high = cls;
    endfunction

    task marked_traffic(int slots);
      env.sources_on = 1;
      light_on = 1;
      env.wait_slots(slots);
      env.sources_on = 0;
      light_on = 0;
    endtask

    function int flow_cells(int row, int port, int dest = MARK_ANY, int cls = MARK_ANY);
      return marks.flow_marked(row, port, dest, cls) + marks.flow_unmarked(row, port, dest, cls);
    endfunction

    function real marked_share(int row, int port, int dest = MARK_ANY, int cls = MARK_ANY);
      int total = flow_cells(row, port, dest, cls);
      return total > 0 ? real'(marks.flow_marked(row, port, dest, cls)) / total : 0.0;
    endfunction

    function void expect_cells(int row, int port, int dest, int cls, int least);
      int total = flow_cells(row, port, dest, cls);
      tb_info(marks.describe_flow(row, port, dest, cls));
      if (total < least)
        tb_error($sformatf("input %0d to port %0d: %0d cells checked, expected at least %0d", row, port, total, least));
    endfunction

    // Tests
    // A permutation at full load measures 1 on every condition and its cells
    // are last, so thresholds of 2 mark nothing. The chip-test crosspoint
    // holds 32 locations, so a limit and round trip of 64 do not fit, and 32
    // is the largest that does.
    task test_permutation_marks(int round_trip);
      int total_marked = 0;
      int total_cells = 0;
      set_modes("port");
      set_delays(round_trip, round_trip);
      set_permutation();
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = round_trip;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 255;
      end
      bring_up();
      env.mark_regs.set_all(8'hFF, 2, 2, 2);
      env.mark_regs.commit();
      set_sources(SOURCE_PERMUTATION, 1000000, 0, NUM_CLASSES - 1);
      marked_traffic(traffic_slots);
      env.wait_drained(drain_timeout);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int port = env.ingress[row].dest_port;
        total_marked += marks.flow_marked(row, port);
        total_cells += flow_cells(row, port);
        if (marks.flow_marked(row, port) != 0) tb_error(marks.describe_flow(row, port));
      end
      tb_info($sformatf("permutation at round trip %0d: %0d of %0d cells marked", round_trip, total_marked, total_cells));
      if (total_cells < NUM_PORTS * (traffic_slots - 200))
        tb_error($sformatf("only %0d cells checked in %0d slots of full load", total_cells, traffic_slots));
    endtask

    // Two inputs at full rate to sub-port 0 of one output, one near and one
    // far, each with the limit of the sub-port area. Contention sees both.
    task test_near_far();
      int near_row = 3;
      int far_row = 12;
      int cls = 2;
      set_modes("port");
      plan.subport_mode[hot_port] = 1;
      plan.uc_limit[hot_port] = plan_area(hot_port);
      set_round_trip(near_row, 2);
      set_round_trip(far_row, 64);
      bring_up();
      env.mark_regs.set(hot_port, 8'hFF, 2, 2, 0);
      env.mark_regs.commit();
      full_rate(near_row, hot_port, 0, cls);
      full_rate(far_row, hot_port, 0, cls);
      marked_traffic(traffic_slots);
      env.wait_drained(drain_timeout);
      expect_cells(near_row, hot_port, 0, cls, traffic_slots / 2);
      expect_cells(far_row, hot_port, 0, cls, traffic_slots / 16);
      if (marks.flow_contention(near_row, hot_port, 0, cls) == 0)
        tb_error($sformatf("near input %0d: no cell marked for contention", near_row));
      if (marks.flow_contention(far_row, hot_port, 0, cls) == 0)
        tb_error($sformatf("far input %0d: no cell marked for contention", far_row));
      if (marked_share(far_row, hot_port, 0, cls) < 0.5)
        tb_error($sformatf("far input %0d: %.1f%% of its cells marked, expected most of them", far_row,
                           100.0 * marked_share(far_row, hot_port, 0, cls)));
    endtask

    // Inputs at full rate and round trip 64 into one output in port mode:
    // every flow is marked for contention, and alike
    task test_hotspot_marks(int inputs);
      int rows[$] = '{1, 6, 11, 14};
      int cls = 3;
      real low = 1.0;
      real high = 0.0;
      set_modes("port");
      plan.uc_limit[hot_port] = plan_area(hot_port);
      for (int index = 0; index < inputs; index++) set_round_trip(rows[index], 64);
      bring_up();
      env.mark_regs.set(hot_port, 8'hFF, 2, 4, 0);
      env.mark_regs.commit();
      for (int index = 0; index < inputs; index++) full_rate(rows[index], hot_port, 0, cls);
      marked_traffic(traffic_slots);
      env.wait_drained(drain_timeout);
      for (int index = 0; index < inputs; index++) begin
        int row = rows[index];
        real share = marked_share(row, hot_port);
        expect_cells(row, hot_port, 0, cls, traffic_slots / (2 * inputs));
        if (marks.flow_contention(row, hot_port) < flow_cells(row, hot_port) / 2)
          tb_error($sformatf("input %0d: %0d of %0d cells marked for contention, expected most", row,
                             marks.flow_contention(row, hot_port), flow_cells(row, hot_port)));
        if (share < low) low = share;
        if (share > high) high = share;
      end
      tb_info($sformatf("%0d to 1: marked shares of the flows %.1f%% to %.1f%%", inputs, 100.0 * low, 100.0 * high));
      if (high - low > 0.1) tb_error("the flows into one hot spot are not marked alike");
    endtask

    // A far input alone behind an output that drains slowly: by a slow
    // egress buffer, or by its port bucket at a quarter of the line rate.
    // Only the backlog condition can mark a lone flow.
    task test_far_alone(bit shaped);
      int row = 9;
      int cls = 4;
      set_modes("port");
      plan.uc_limit[hot_port] = plan_area(hot_port);
      set_round_trip(row, 64);
      if (!shaped) begin
        plan.eg_limit[hot_port][0] = 8;
        env.cfg.drain_ppm[hot_port][0] = 250000;
      end
      bring_up();
      env.mark_regs.set(hot_port, 8'hFF, 2, 4, 0);
      if (shaped) env.shape_regs.set(hot_port, PORT_BUCKET, 1, 16384, 1);
      env.mark_regs.commit();
      full_rate(row, hot_port, 0, cls);
      marked_traffic(traffic_slots);
      env.wait_drained(drain_timeout);
      expect_cells(row, hot_port, 0, cls, traffic_slots / 8);
      if (marks.flow_contention(row, hot_port) != 0)
        tb_error($sformatf("input %0d alone is marked for contention", row));
      if (marked_share(row, hot_port) < 0.5)
        tb_error($sformatf("input %0d alone behind a slow output: %.1f%% of its cells marked for backlog, expected most",
                           row, 100.0 * marked_share(row, hot_port)));
      if (shaped) env.shape_regs.check_shaped(name);
    endtask

    // Port mode, limit and round trip 32: inputs A and B send class 5 at
    // full rate to one output, B and C send class 0 lightly. The class 0
    // cells of B and C are last in their queues and rarely meet, so both are
    // marked alike, though the area of B is full of class 5.
    task test_class_light();
      int row_a = 2;
      int row_b = 7;
      int row_c = 13;
      real share_b, share_c;
      set_modes("port");
      plan.uc_limit[hot_port] = 32;
      set_round_trip(row_a, 32);
      set_round_trip(row_b, 32);
      set_round_trip(row_c, 32);
      bring_up();
      env.mark_regs.set(hot_port, 8'hFF, 2, 4, 0);
      env.mark_regs.commit();
      full_rate(row_a, hot_port, 0, 5);
      full_rate(row_b, hot_port, 0, 5);
      add_light(row_b, hot_port, 0, 0, 30000);
      add_light(row_c, hot_port, 0, 0, 30000);
      marked_traffic(2 * traffic_slots);
      env.wait_drained(drain_timeout);
      expect_cells(row_a, hot_port, 0, 5, traffic_slots / 2);
      expect_cells(row_b, hot_port, 0, 5, traffic_slots / 2);
      expect_cells(row_b, hot_port, 0, 0, traffic_slots / 50);
      expect_cells(row_c, hot_port, 0, 0, traffic_slots / 50);
      if (marked_share(row_a, hot_port, 0, 5) < 0.5 || marked_share(row_b, hot_port, 0, 5) < 0.5)
        tb_error($sformatf("class 5 marked %.1f%% (input %0d) and %.1f%% (input %0d), expected most",
                           100.0 * marked_share(row_a, hot_port, 0, 5), row_a,
                           100.0 * marked_share(row_b, hot_port, 0, 5), row_b));
      share_b = marked_share(row_b, hot_port, 0, 0);
      share_c = marked_share(row_c, hot_port, 0, 0);
      if (share_b > 0.1 || share_c > 0.1 || share_b - share_c > 0.05 || share_c - share_b > 0.05)
        tb_error($sformatf("light class 0 flows marked %.1f%% (input %0d) and %.1f%% (input %0d), expected alike and few",
                           100.0 * share_b, row_b, 100.0 * share_c, row_c));
    endtask

    // Thresholds of 1, at the limit and above it, and class masks, one kind
    // per output under random unicast and multicast traffic; then a commit
    // in mid-traffic that moves every output to another kind
    function void threshold_kind(int port, int kind, output logic [31:0] word);
      mark_cfg_t setting = '0;
      int limit = plan.uc_limit[port];
      case (kind % 8)
        0: setting = '{mc_backlog: 8'd0, uc_backlog: 8'd0, contention: 8'd1, class_mask: 8'hFF};
        1: setting = '{mc_backlog: 8'd0, uc_backlog: 8'd0, contention: 8'd1, class_mask: 8'h55};
        2: setting = '{mc_backlog: 8'd1, uc_backlog: 8'd1, contention: 8'd0, class_mask: 8'hFF};
        3: setting = '{mc_backlog: 8'(plan.mc_limit[0][0]), uc_backlog: 8'(limit), contention: 8'(NUM_INPUTS),
                       class_mask: 8'hFF};
        4: setting = '{mc_backlog: 8'(plan.mc_limit[0][0] + 1), uc_backlog: 8'(limit + 1),
                       contention: 8'(NUM_INPUTS + 1), class_mask: 8'hFF};
        5: setting = '{mc_backlog: 8'd2, uc_backlog: 8'd2, contention: 8'd2, class_mask: 8'hF0};
        6: setting = '{mc_backlog: 8'd0, uc_backlog: 8'd0, contention: 8'd0, class_mask: 8'hFF};
        default: setting = '{mc_backlog: 8'd1, uc_backlog: 8'd1, contention: 8'd1, class_mask: 8'h00};
      endcase
      word = setting;
    endfunction

    task test_thresholds();
      logic [31:0] word, data;
      bit error;
      int kind_marked[8][NUM_CLASSES];
      int kind_cells[8][NUM_CLASSES];
      int kind_contention[8];
      set_modes("half");
      set_delays(2, 24);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = 8;
          plan.mc_limit[group][row] = 8;
        end
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 6;
      bring_up();

      // reset values, unmapped words and byte writes
      env.mark_regs.check_shadows("after reset");
      env.mark_regs.check_marked("after reset");
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.access(0, group, REG_MARK + 4 * NUM_OUTPUTS, '0, 4'h0, data, error);
        if (!error || data !== '0) tb_error($sformatf("instance %0d: MARK beyond the outputs gave pslverr %0d data %h", group, error, data));
        env.apb.access(0, group, REG_CNT_MARKED + 4 * NUM_OUTPUTS, '0, 4'h0, data, error);
        if (!error || data !== '0) tb_error($sformatf("instance %0d: CNT_MARKED beyond the outputs gave pslverr %0d data %h", group, error, data));
      end
      env.mark_regs.write(0, 32'hA5C3_7E19);
      env.mark_regs.write(0, 32'h0000_0400, 4'b0010);
      env.mark_regs.check_shadows("after byte writes");

      for (int port = 0; port < NUM_PORTS; port++) begin
        threshold_kind(port, port, word);
        env.mark_regs.write(port, word);
      end
      env.mark_regs.check_shadows("before the commit");
      env.mark_regs.commit();
      set_sources(SOURCE_UNIFORM, 800000, 0, NUM_CLASSES - 1);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].multicast_ppm = 250000;
      marked_traffic(traffic_slots);
      env.wait_drained(drain_timeout);

      foreach (kind_marked[kind, cls]) begin
        kind_marked[kind][cls] = 0;
        kind_cells[kind][cls] = 0;
      end
      foreach (kind_contention[kind]) kind_contention[kind] = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        kind_contention[port % 8] += marks.flow_contention(MARK_ANY, port);
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          kind_marked[port % 8][cls] += marks.flow_marked(MARK_ANY, port, MARK_ANY, cls);
          kind_cells[port % 8][cls] += flow_cells(MARK_ANY, port, MARK_ANY, cls);
        end
      end
      for (int kind = 0; kind < 8; kind++) begin
        int marked_total = 0;
        int cells_total = 0;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          marked_total += kind_marked[kind][cls];
          cells_total += kind_cells[kind][cls];
        end
        tb_info($sformatf("outputs of kind %0d: %0d of %0d cells marked, %0d for contention", kind, marked_total,
                          cells_total, kind_contention[kind]));
        if (cells_total < 100) tb_error($sformatf("outputs of kind %0d: only %0d cells", kind, cells_total));
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          logic [31:0] kind_word;
          mark_cfg_t setting;
          threshold_kind(kind, kind, kind_word);
          setting = kind_word;
          // a contention threshold of 1 marks every cell of its classes
          if (kind <= 1 && setting.class_mask[cls] && kind_marked[kind][cls] != kind_cells[kind][cls])
            tb_error($sformatf("kind %0d class %0d: %0d of %0d cells marked with a contention threshold of 1", kind, cls,
                               kind_marked[kind][cls], kind_cells[kind][cls]));
          if (!setting.class_mask[cls] && kind_marked[kind][cls] != 0)
            tb_error($sformatf("kind %0d class %0d: %0d cells marked in a class left out of the mask", kind, cls,
                               kind_marked[kind][cls]));
          if (kind inside {4, 6} && kind_marked[kind][cls] != 0)
            tb_error($sformatf("kind %0d class %0d: %0d cells marked with thresholds %s", kind, cls,
                               kind_marked[kind][cls], kind == 4 ? "above the limits" : "off"));
        end
      end
      if (kind_contention[2] != 0) tb_error("cells marked for contention with the contention threshold off");
      if (kind_marked[2][NUM_CLASSES - 1] == 0) tb_error("no cell of the lowest class marked with backlog thresholds of 1");

      // the same traffic with every output moved to the next kind by a
      // commit in mid-traffic
      for (int port = 0; port < NUM_PORTS; port++) begin
        threshold_kind(port, port + 1, word);
        env.mark_regs.write(port, word);
      end
      env.sources_on = 1;
      env.wait_slots(200);
      env.mark_regs.commit();
      env.wait_slots(400);
      env.sources_on = 0;
      env.mark_regs.check_shadows("after the second commit");
    endtask
  endclass

  task automatic run_test(virtual rdg_chip_if vif, longint unsigned seed, string name);
    rdg_mark_test test = new(vif, seed);
    test.run(name);
  endtask
endpackage
