// Chip-level tests of the class scheduler, chosen by +test=NAME

package rdg_class_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;
  import rdg_chip_test_pkg::*;

  class rdg_class_test extends rdg_chip_test;
    rdg_class_regs class_regs;

    // closed-loop sources: cells of each (input, port, sub-port, class) and
    // of each (input, group, class) multicast stream not yet delivered
    rdg_cell outstanding[NUM_INPUTS][NUM_PORTS][NUM_SUBPORTS][NUM_CLASSES][$];
    rdg_cell mc_outstanding[NUM_INPUTS][NUM_GROUPS][NUM_CLASSES][$];
    bit [NUM_PORTS-1:0] feed_ports[NUM_INPUTS];
    bit [NUM_SUBPORTS-1:0] feed_subports = 4'b0001;
    logic [NUM_OUTPUTS-1:0] feed_mc_bitmap[NUM_INPUTS][NUM_GROUPS];
    int feed_depth[NUM_CLASSES];
    int feed_mc_depth[NUM_CLASSES];
    bit feeding;

    // settings of the measured run
    bit [NUM_CLASSES-1:0] class_mode;
    int class_min_bw[NUM_CLASSES];
    int measure_slots = 10000;
    int window_slots = 1000;
    real worst_class;
    real worst_row;
    real worst_queue;
    real worst_queue_large;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      class_regs = new(env.apb, env.model.classes);
      foreach (feed_mc_bitmap[row, group]) feed_mc_bitmap[row][group] = '0;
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
        "class_strict_flood": test_strict_flood();
        "class_mixed_saturated": test_mixed_saturated();
        "class_weighted_saturated": test_weighted_saturated();
        "class_commit": test_class_commit();
        "class_subport_equal": test_subport_equal();
        "class_mc_strict_flood": test_mc_strict_flood();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish();
    endtask

    // Closed-loop sources
    // Each (input, port, class) keeps feed_depth cells between its VOQ and
    // the crosspoint, so that the strict class order of the ingress model
    // cannot starve a class inside the crosspoint and every queue stays
    // non-empty.
    function void retire(ref rdg_cell queue[$]);
      while (queue.size() > 0) begin
        rdg_cell item = queue[0];
        if (!item.lost && !(item.accepted && item.pending == '0)) break;
        void'(queue.pop_front());
      end
    endfunction

    task feed();
      forever begin
        env.wait_slots(1);
        if (!feeding) continue;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          if (!env.cfg.port_enable[row]) continue;
          for (int port = 0; port < NUM_PORTS; port++) begin
            if (!feed_ports[row][port] || !env.cfg.port_enable[port]) continue;
            for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
              if (!feed_subports[subport] || (subport > 0 && !env.cfg.subport_mode[port])) continue;
              for (int cls = 0; cls < NUM_CLASSES; cls++) begin
                retire(outstanding[row][port][subport][cls]);
                while (outstanding[row][port][subport][cls].size() < feed_depth[cls]) begin
                  rdg_cell item = env.ingress[row].make_unicast(port, subport, cls);
                  env.ingress[row].enqueue(item);
                  outstanding[row][port][subport][cls].push_back(item);
                end
              end
            end
          end
          for (int group = 0; group < NUM_GROUPS; group++) begin
            if (feed_mc_bitmap[row][group] == '0) continue;
            for (int cls = 0; cls < NUM_CLASSES; cls++) begin
              retire(mc_outstanding[row][group][cls]);
              while (mc_outstanding[row][group][cls].size() < feed_mc_depth[cls]) begin
                rdg_cell item = env.ingress[row].make_multicast(group, BITMAP_W'(feed_mc_bitmap[row][group]), cls);
                env.ingress[row].enqueue(item);
                mc_outstanding[row][group][cls].push_back(item);
              end
            end
          end
        end
      end
    endtask

    // Four inputs per port and four ports per input, as in the WRR share test
    function void feed_quads();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        feed_ports[row] = '0;
        for (int step_index = 0; step_index < 4; step_index++)
          feed_ports[row][(row / 4) * 4 + (row + step_index) % 4] = 1'b1;
      end
    endfunction

    // Every port the same class settings, committed before the traffic
    task program_classes();
      for (int port = 0; port < NUM_PORTS; port++) class_regs.write_output(port, class_mode, class_min_bw);
      class_regs.commit();
    endtask

    // Class shares of one port and destination over the measured slots,
    // against the shares the specification gives for saturated classes
    function void check_class_shares(int port, int dest, bit print);
      real expected[NUM_CLASSES];
      int served = 0;
      rdg_class_model classes = env.model.classes;
      classes.saturated_shares(class_mode, class_min_bw, feed_depth, expected);
      for (int cls = 0; cls < NUM_CLASSES; cls++) served += classes.seen_total[port][dest][cls];
      if (served == 0) begin
        tb_error($sformatf("port %0d destination %0d served nothing in the measured slots", port, dest));
        return;
      end
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        real share = real'(classes.seen_total[port][dest][cls]) / served;
        real deviation = share > expected[cls] ? share - expected[cls] : expected[cls] - share;
        if (print)
          tb_info($sformatf("port %0d class %0d %s min %0d: share %.4f, specified %.4f (%0d of %0d)", port, cls,
                            class_mode[cls] ? "strict" : "weighted", class_min_bw[cls], share, expected[cls],
                            classes.seen_total[port][dest][cls], served));
        if (expected[cls] > 0.0) deviation = deviation / expected[cls];
        else if (classes.seen_total[port][dest][cls] == 0) deviation = 0.0;
        else deviation = 1.0;
        if (beyond_slack(classes.seen_total[port][dest][cls], expected[cls] * served))
          tb_error($sformatf("port %0d class %0d share %.4f, specified %.4f", port, cls, share, expected[cls]));
        if (deviation > worst_class) worst_class = deviation;
      end
    endfunction

    // Model prediction per window against the departures seen
    function void check_windows(int port, int dest, bit print);
      rdg_class_model classes = env.model.classes;
      foreach (classes.windows[index]) begin
        int predicted = 0;
        int seen = 0;
        string line = "";
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          predicted += classes.windows[index].predicted[port][dest][cls];
          seen += classes.windows[index].seen[port][dest][cls];
        end
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          int count_predicted = classes.windows[index].predicted[port][dest][cls];
          int count_seen = classes.windows[index].seen[port][dest][cls];
          line = {line, $sformatf(" %.3f/%.3f", predicted > 0 ? real'(count_predicted) / predicted : 0.0,
                                  seen > 0 ? real'(count_seen) / seen : 0.0)};
          if (count_predicted != count_seen)
            tb_error($sformatf("port %0d window %0d class %0d: model predicted %0d departures, %0d seen", port,
                               index, cls, count_predicted, count_seen));
        end
        if (print)
          tb_info($sformatf("port %0d window %0d from slot %0d, class shares predicted/seen:%s", port, index,
                            classes.windows[index].first_slot, line));
      end
    endfunction

    // Crosspoint shares over the measured slots against the WRR weights
    function void check_row_shares(int port, bit print);
      int served = 0;
      int weight_sum = 0;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        served += env.model.window_departures[port][row];
        if (feed_ports[row][port]) weight_sum += plan.weight[port][row];
      end
      for (int row = 0; row < NUM_INPUTS; row++) begin
        real share, expected, deviation;
        if (!feed_ports[row][port]) begin
          if (env.model.window_departures[port][row] != 0)
            tb_error($sformatf("port %0d row %0d departed with no traffic offered", port, row));
          continue;
        end
        share = real'(env.model.window_departures[port][row]) / served;
        expected = real'(plan.weight[port][row]) / weight_sum;
        deviation = (share > expected ? share - expected : expected - share) / expected;
        if (print)
          tb_info($sformatf("port %0d row %0d weight %0d: share %.4f, programmed %.4f", port, row,
                            plan.weight[port][row], share, expected));
        if (deviation > 0.02)
          tb_error($sformatf("port %0d row %0d share %.4f, programmed %.4f", port, row, share, expected));
        if (deviation > worst_row) worst_row = deviation;
      end
    endfunction

    // Rows that offer traffic to a destination and class of a port
    function bit offers(int row, int port, int dest, int cls);
      if (dest == MC_AREA_INDEX)
        return feed_mc_bitmap[row][port / NUM_OUTPUTS][port % NUM_OUTPUTS] === 1'b1 && feed_mc_depth[cls] > 0;
      if (!feed_ports[row][port] || feed_depth[cls] == 0) return 0;
      return env.cfg.subport_mode[port] ? feed_subports[dest] : dest == 0;
    endfunction

    // Row shares inside one destination and class over the measured slots,
    // against the WRR weights of the rows that offer it
    function void check_queue_shares(int port, int dest, int cls, bit print);
      rdg_class_model classes = env.model.classes;
      int served = 0;
      int weight_sum = 0;
      string line = "";
      for (int row = 0; row < NUM_INPUTS; row++) begin
        served += classes.row_seen[port][dest][cls][row];
        if (offers(row, port, dest, cls)) weight_sum += env.cfg.weight[port][row];
      end
      if (weight_sum == 0) return;
      if (served == 0) begin
        tb_error($sformatf("port %0d destination %0d class %0d: no departure in the measured slots", port, dest, cls));
        return;
      end
      for (int row = 0; row < NUM_INPUTS; row++) begin
        real share, expected, deviation;
        if (!offers(row, port, dest, cls)) begin
          if (classes.row_seen[port][dest][cls][row] != 0)
            tb_error($sformatf("port %0d destination %0d class %0d row %0d departed with no traffic offered", port,
                               dest, cls, row));
          continue;
        end
        share = real'(classes.row_seen[port][dest][cls][row]) / served;
        expected = real'(env.cfg.weight[port][row]) / weight_sum;
        deviation = (share > expected ? share - expected : expected - share) / expected;
        line = {line, $sformatf(" %0d:%0d/%.4f", row, classes.row_seen[port][dest][cls][row], share)};
        if (beyond_slack(classes.row_seen[port][dest][cls][row], expected * served))
          tb_error($sformatf("port %0d destination %0d class %0d row %0d: %0d of %0d departures, share %.4f, programmed %.4f",
                             port, dest, cls, row, classes.row_seen[port][dest][cls][row], served, share, expected));
        if (deviation > worst_queue) worst_queue = deviation;
        if (expected * served >= 50.0 && deviation > worst_queue_large) worst_queue_large = deviation;
      end
      if (print)
        tb_info($sformatf("port %0d destination %0d class %0d: %0d departures, row:count/share%s", port, dest, cls,
                          served, line));
    endfunction

    // A share is met within 2% or, where 2% is less than one cell, within
    // one cell, because a window of any length can end inside a round of
    // the round robin
    function bit beyond_slack(int count, real expected_count);
      real difference = count > expected_count ? count - expected_count : expected_count - count;
      real slack = 0.02 * expected_count;
      if (slack < 1.0) slack = 1.0;
      return difference > slack;
    endfunction

    function void check_all_queue_shares(bit weighted_only);
      worst_queue = 0.0;
      worst_queue_large = 0.0;
      for (int port = 0; port < NUM_PORTS; port++)
        for (int dest = 0; dest < NUM_AREAS; dest++)
          for (int cls = 0; cls < NUM_CLASSES; cls++)
            if (!weighted_only || !env.model.classes.live_mode[port][cls]) check_queue_shares(port, dest, cls, port == 0);
      tb_info($sformatf("largest row share deviation inside a destination and class over all ports: %.2f%%, %.2f%% where 50 or more departures are due (limit 2%% or one cell)",
                        100.0 * worst_queue, 100.0 * worst_queue_large));
    endfunction

    // Longest wait of an eligible queue, in decisions of its destination and
    // class, against the bound of the specification
    function void report_bound();
      rdg_class_model classes = env.model.classes;
      if (!classes.bound_stated) begin
        tb_error("the class model has no stated service bound, so the bound of every queue is not checked");
        return;
      end
      tb_info($sformatf("longest wait of an eligible queue: %0d decisions of its destination and class (%s), bound there %0d; %0d waits over their bound",
                        classes.passed_peak, classes.passed_peak_where, classes.passed_peak_bound, classes.bound_errors));
    endfunction

    // Saturated run over the measured slots, then the checks of every port
    task measured_run_plain();
      int start;
      env.wait_slots(400);
      start = env.slot + 2;
      env.model.classes.measure(start, start + measure_slots, window_slots);
      env.model.busy_start = start;
      env.model.busy_end = start + measure_slots;
      env.wait_slots(measure_slots + 4);
      feeding = 0;
    endtask

    task measured_run(bit rows_too);
      measured_run_plain();
      worst_class = 0.0;
      worst_row = 0.0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        check_class_shares(port, 0, port == 0);
        check_windows(port, 0, port == 0);
        if (rows_too) check_row_shares(port, port == 0);
      end
      tb_info($sformatf("largest class share deviation over all ports: %.2f%% of the specified share (limit 2%%)",
                        100.0 * worst_class));
      if (rows_too)
        tb_info($sformatf("largest crosspoint share deviation over all ports: %.2f%% of the programmed share (limit 2%%)",
                          100.0 * worst_row));
    endtask

    // Tests

    // Class 0 strict floods every port, and three weighted classes get their
    // minimum bandwidth
    task test_strict_flood();
      set_modes("port");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.eg_limit[port][0] = 4;
        env.cfg.drain_ppm[port][0] = 500000;
      end
      class_mode = 8'b1111_0001;
      class_min_bw = '{0, 26, 51, 13, 0, 0, 0, 0};
      feed_depth = '{3, 3, 3, 3, 0, 0, 0, 0};
      bring_up();
      program_classes();
      feed_quads();
      feeding = 1;
      measured_run(0);
      check_all_queue_shares(1);
      report_bound();
      check_steps(1000, 3'b011);
    endtask

    // All eight classes, strict and weighted, every class of every
    // crosspoint saturated; class and crosspoint shares at the same time
    task test_mixed_saturated();
      int weights[4] = '{10, 20, 40, 80};
      set_modes("port");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.eg_limit[port][0] = 4;
        env.cfg.drain_ppm[port][0] = 500000;
        for (int row = 0; row < NUM_INPUTS; row++) plan.weight[port][row] = weights[(row + port) % 4];
      end
      class_mode = 8'b0001_0010;
      class_min_bw = '{20, 13, 38, 0, 16, 26, 14, 51};
      feed_depth = '{3, 3, 3, 3, 3, 3, 3, 3};
      bring_up();
      program_classes();
      feed_quads();
      feeding = 1;
      measured_run(1);
      check_all_queue_shares(0);
      report_bound();
      check_steps(1000, 3'b011);
    endtask

    // Every class weighted and saturated, so that the round robin over the
    // classes decides
    task test_weighted_saturated();
      set_modes("port");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.eg_limit[port][0] = 4;
        env.cfg.drain_ppm[port][0] = 500000;
      end
      class_mode = '0;
      class_min_bw = '{11, 15, 20, 25, 30, 35, 40, 50};
      feed_depth = '{3, 3, 3, 3, 3, 3, 3, 3};
      bring_up();
      program_classes();
      feed_quads();
      feeding = 1;
      measured_run(0);
      check_steps(1000, 3'b100);
    endtask

    // Every output in sub-port mode with all four sub-ports and all eight
    // classes of its four rows backlogged, equal weights. One cell per queue
    // fills the sub-port area of 8 locations, and the egress areas drain an
    // eighth of a cell per slot each, so that the input links are not the
    // bottleneck.
    task test_subport_equal();
      set_modes("subport");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++)
        for (int area = 0; area < NUM_SUBPORTS; area++) begin
          plan.eg_limit[port][area] = 4;
          env.cfg.drain_ppm[port][area] = 125000;
        end
      class_mode = 8'b0000_0001;
      class_min_bw = '{0, 32, 32, 24, 24, 16, 16, 8};
      feed_depth = '{1, 1, 1, 1, 1, 1, 1, 1};
      feed_subports = '1;
      bring_up();
      program_classes();
      feed_quads();
      feeding = 1;
      measured_run(1);
      check_all_queue_shares(0);
      report_bound();
    endtask

    // Strict multicast class 0 floods every output of each group beside
    // unicast strict class 0 and weighted class 5 of minimum 64 on sub-port
    // 0. In port mode sub-port 0 gets half of the decisions, in sub-port mode
    // with only sub-port 0 and multicast loaded a fifth, and class 5 a
    // quarter of that share.
    task test_mc_strict_flood();
      int unicast_depth;
      set_modes("half");
      set_delays(2, 2);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = MC_AREA_MAX;
          plan.mc_limit[group][row] = MC_AREA_MAX;
        end
      class_mode = 8'b1101_1111;
      class_min_bw = '{0, 0, 0, 0, 0, 64, 0, 0};
      feed_depth = '{2, 0, 0, 0, 0, 2, 0, 0};
      feed_mc_depth = '{MC_AREA_MAX - 4, 0, 0, 0, 0, 0, 0, 0};
      feed_subports = 4'b0001;
      bring_up();
      program_classes();
      feed_quads();
      for (int row = 0; row < NUM_INPUTS; row++) feed_mc_bitmap[row][row / NUM_OUTPUTS] = '1;
      feeding = 1;
      measured_run_plain();
      worst_class = 0.0;
      for (int port = 0; port < NUM_PORTS; port++) check_destination_shares(port, port == 0 || port == NUM_PORTS - 1);
      tb_info($sformatf("largest destination or class share deviation over all ports: %.2f%% (limit 2%%)",
                        100.0 * worst_class));
      check_all_queue_shares(0);
      report_bound();
    endtask

    // Shares of the multicast flood test: destination by the turn rule, and
    // the classes of sub-port 0 by their minimum
    function void check_destination_shares(int port, bit print);
      rdg_class_model classes = env.model.classes;
      int count[NUM_AREAS];
      int served = 0;
      real expected_unicast = env.cfg.subport_mode[port] ? 0.2 : 0.5;
      real shares[3];
      real expected[3];
      string what[3] = '{"sub-port 0 of the output", "class 5 of sub-port 0", "class 0 of sub-port 0"};
      for (int dest = 0; dest < NUM_AREAS; dest++) begin
        count[dest] = 0;
        for (int cls = 0; cls < NUM_CLASSES; cls++) count[dest] += classes.seen_total[port][dest][cls];
        served += count[dest];
      end
      if (served == 0 || count[0] == 0) begin
        tb_error($sformatf("port %0d: no unicast departure in the measured slots", port));
        return;
      end
      shares[0] = real'(count[0]) / served;
      expected[0] = expected_unicast;
      shares[1] = real'(classes.seen_total[port][0][5]) / count[0];
      expected[1] = class_min_bw[5] / 256.0;
      shares[2] = real'(classes.seen_total[port][0][0]) / count[0];
      expected[2] = 1.0 - expected[1];
      for (int index = 0; index < 3; index++) begin
        real deviation = (shares[index] > expected[index] ? shares[index] - expected[index]
                                                           : expected[index] - shares[index]) / expected[index];
        if (print)
          tb_info($sformatf("port %0d (%s mode): %s share %.4f, specified %.4f", port,
                            env.cfg.subport_mode[port] ? "sub-port" : "port", what[index], shares[index],
                            expected[index]));
        if (deviation > 0.02)
          tb_error($sformatf("port %0d: %s share %.4f, specified %.4f", port, what[index], shares[index],
                             expected[index]));
        if (deviation > worst_class) worst_class = deviation;
      end
      if (print)
        tb_info($sformatf("port %0d: %0d decisions, %0d to sub-port 0 (class 0 %0d, class 5 %0d), %0d multicast", port,
                          served, count[0], classes.seen_total[port][0][0], classes.seen_total[port][0][5],
                          count[MC_AREA_INDEX]));
    endfunction

    // New class settings committed four times in mid-traffic, modes mixed
    task test_class_commit();
      set_modes("random");
      set_delays(2, 16);
      bring_up();
      set_sources(SOURCE_UNIFORM, 900000, 0, NUM_CLASSES - 1);
      env.sources_on = 1;
      for (int round = 0; round < 4; round++) begin
        env.wait_slots(rng.range(300, 700));
        for (int port = 0; port < NUM_PORTS; port++) begin
          int min_bw[NUM_CLASSES];
          for (int cls = 0; cls < NUM_CLASSES; cls++) min_bw[cls] = rng.chance(300000) ? 0 : rng.range(1, 96);
          class_regs.write_output(port, NUM_CLASSES'(rng.next()), min_bw);
        end
        class_regs.commit();
      end
      env.wait_slots(500);
      env.sources_on = 0;
      check_steps(50, 3'b111);
    endtask

    // The named steps of the class rule made enough of the decisions
    function void check_steps(int least, bit [3:1] steps);
      int counts[4] = env.model.classes.step_count;
      tb_info($sformatf("class decisions by step: %0d behind a minimum, %0d strict, %0d weighted", counts[1],
                        counts[2], counts[3]));
      for (int step_index = 1; step_index <= 3; step_index++)
        if (steps[step_index] && counts[step_index] < least)
          tb_error($sformatf("only %0d decisions from step %0d of the class rule, %0d wanted", counts[step_index],
                             step_index, least));
    endfunction
  endclass
endpackage
