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
    real worst_row_large;
    real worst_queue;
    real worst_queue_large;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      class_regs = new(env.apb, env.model.classes, env.mark_regs);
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
        "class_context_parity": test_context_parity();
        "class_extreme_weights": test_extreme_weights();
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
        if (item.lost_copies == '0 && !(item.accepted && item.pending == '0)) break;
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
        if (beyond_slack(env.model.window_departures[port][row], expected * served, contexts_of(row, port)))
          tb_error($sformatf("port %0d row %0d share %.4f, programmed %.4f", port, row, share, expected));
        if (deviation > worst_row) worst_row = deviation;
        if (expected * served >= 50.0 && deviation > worst_row_large) worst_row_large = deviation;
      end
    endfunction

    // Destinations and classes in which a row offers traffic to a port
    function int contexts_of(int row, int port);
      int count = 0;
      for (int dest = 0; dest < NUM_AREAS; dest++)
        for (int cls = 0; cls < NUM_CLASSES; cls++) count += offers(row, port, dest, cls);
      return count;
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
    function void check_queue_shares(int port, int dest, int cls, bit print, bit enforce);
      rdg_class_model classes = env.model.classes;
      int served = 0;
      int weight_sum = 0;
      string line = "";
      for (int row = 0; row < NUM_INPUTS; row++) begin
        served += classes.row_seen[port][dest][cls][row];
        if (offers(row, port, dest, cls)) weight_sum += env.cfg.weight[port][row];
      end
      // a class that the class layer leaves unserved is the class check's
      if (weight_sum == 0 || served == 0) return;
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
        if (enforce && beyond_slack(classes.row_seen[port][dest][cls][row], expected * served))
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
    // one cell for each round robin that serves the count, because a window
    // of any length can end inside a round of each of them
    function bit beyond_slack(int count, real expected_count, int rounds = 1);
      real difference = count > expected_count ? count - expected_count : expected_count - count;
      real slack = 0.02 * expected_count;
      if (slack < 1.0) slack = rounds;
      return difference > slack;
    endfunction

    // With enforce clear the shares are measured only, for queues that run
    // empty between cells and so are not saturated
    function void check_all_queue_shares(bit weighted_only, bit enforce = 1);
      worst_queue = 0.0;
      worst_queue_large = 0.0;
      for (int port = 0; port < NUM_PORTS; port++)
        for (int dest = 0; dest < NUM_AREAS; dest++)
          for (int cls = 0; cls < NUM_CLASSES; cls++)
            if (!weighted_only || !env.model.classes.live_mode[port][cls])
              check_queue_shares(port, dest, cls, port == 0, enforce);
      tb_info($sformatf("largest row share deviation inside a destination and class over all ports: %.2f%%, %.2f%% where 50 or more departures are due (%s)",
                        100.0 * worst_queue, 100.0 * worst_queue_large, enforce ? "limit 2% or one cell" : "measured only"));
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
      tb_info($sformatf("counted across changes of the eligible set: %0d decisions (%s); %0d of %0d decisions started the count again",
                        classes.waited_peak, classes.waited_peak_where, classes.decisions_restarted,
                        classes.decisions_seen));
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
      worst_row_large = 0.0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        check_class_shares(port, 0, port == 0);
        check_windows(port, 0, port == 0);
        if (rows_too) check_row_shares(port, port == 0);
      end
      tb_info($sformatf("largest class share deviation over all ports: %.2f%% of the specified share (limit 2%%)",
                        100.0 * worst_class));
      if (rows_too)
        tb_info($sformatf("largest crosspoint share deviation over all ports: %.2f%% of the programmed share, %.2f%% where 50 or more departures are due (limit 2%%, or one cell per destination and class where 2%% is less than a cell)",
                          100.0 * worst_row, 100.0 * worst_row_large));
    endtask

    // Port mode with one egress area of 4 cells per port drained at half a
    // cell a slot, and the classes of class_mode, class_min_bw and feed_depth
    // fed on the four rows of each port. With set_weights the rows of port p
    // get weights[(row + p) % 4], otherwise the weights stay as the plan has
    // them.
    task start_port_quads(bit set_weights, int weights[4]);
      set_modes("port");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.eg_limit[port][0] = 4;
        env.cfg.drain_ppm[port][0] = 500000;
        if (set_weights) begin
          for (int row = 0; row < NUM_INPUTS; row++) plan.weight[port][row] = weights[(row + port) % 4];
        end
      end
      bring_up();
      program_classes();
      feed_quads();
      feeding = 1;
    endtask

    // Tests

    // Class 0 strict floods every port, and three weighted classes get their
    // minimum bandwidth
    task test_strict_flood();
      class_mode = 8'b1111_0001;
      class_min_bw = '{0, 26, 51, 13, 0, 0, 0, 0};
      feed_depth = '{3, 3, 3, 3, 0, 0, 0, 0};
      start_port_quads(0, '{1, 1, 1, 1});
      measured_run(0);
      check_all_queue_shares(1);
      report_bound();
      check_steps(1000, 3'b011);
    endtask

    // The strict flood with crosspoint weights 1, 2, 254 and 255 on the four
    // rows of each port: the rows' shares inside every class follow the
    // weights, and the weight-1 row waits long but within its bound
    task test_extreme_weights();
      class_mode = 8'b1111_0001;
      class_min_bw = '{0, 26, 51, 13, 0, 0, 0, 0};
      feed_depth = '{3, 3, 3, 3, 0, 0, 0, 0};
      start_port_quads(1, '{1, 2, 254, 255});
      measured_run(1);
      check_all_queue_shares(0);
      report_bound();
    endtask

    // All eight classes, strict and weighted, every class of every
    // crosspoint saturated; class and crosspoint shares at the same time
    task test_mixed_saturated();
      class_mode = 8'b0001_0010;
      class_min_bw = '{20, 13, 38, 0, 16, 26, 14, 51};
      feed_depth = '{3, 3, 3, 3, 3, 3, 3, 3};
      start_port_quads(1, '{10, 20, 40, 80});
      measured_run(1);
      check_all_queue_shares(0);
      report_bound();
      check_steps(1000, 3'b011);
    endtask

    // Every class weighted and saturated, so that the round robin over the
    // classes decides
    task test_weighted_saturated();
      class_mode = '0;
      class_min_bw = '{11, 15, 20, 25, 30, 35, 40, 50};
      feed_depth = '{3, 3, 3, 3, 3, 3, 3, 3};
      start_port_quads(0, '{1, 1, 1, 1});
      measured_run(0);
      check_steps(1000, 3'b100);
    endtask

    // Every output in sub-port mode with all four sub-ports and all eight
    // classes of its four rows loaded, equal weights. One cell per queue
    // fills the sub-port area of 8 locations, and the egress areas drain an
    // eighth of a cell per slot each, so that the input links are not the
    // bottleneck. A queue of one cell is empty for a round trip after each
    // departure, so the rows' shares inside a class are measured but not
    // held to the 2% of a saturated queue; their shares of the output are.
    // The 40 queues of all five destinations do not fit the 32 locations of
    // a crosspoint at this size, so multicast stays out.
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
      check_all_queue_shares(0, 0);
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

    // Parity errors injected into the arbiter context memory in traffic.
    // Each is counted once and raises CONTEXT_PARITY, and the fallback pick
    // and every pick after it follow the model. Bit 52 is the parity bit of
    // field 0 and bit 230 lies beyond the 212-bit word of the chip-test size.
    task test_context_parity();
      int bits[7] = '{0, 12, 52, 53, 150, 211, 230};
      logic [31:0] data;
      set_modes("port");
      set_delays(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.eg_limit[port][0] = 4;
        env.cfg.drain_ppm[port][0] = 500000;
      end
      class_mode = 8'b1111_0001;
      class_min_bw = '{0, 26, 51, 13, 0, 0, 0, 0};
      feed_depth = '{2, 2, 2, 2, 0, 0, 0, 0};
      bring_up();
      program_classes();
      feed_quads();
      feeding = 1;
      env.wait_slots(200);
      inject_missing_output();
      for (int round = 0; round < 14; round++) begin
        int port = rng.below(NUM_PORTS);
        int group = port / NUM_OUTPUTS;
        inject_context(port, bits[round % 7]);
        env.wait_slots(200);
        apb_check(group, REG_COUNTERS + 4 * CNT_CONTEXT_PARITY, env.model.counter[group][CNT_CONTEXT_PARITY],
                  "CNT_CONTEXT_PARITY");
        env.apb.read(group, REG_IRQ_STATUS, data);
        if (data[IRQ_CONTEXT_PARITY] !== env.model.irq[group][IRQ_CONTEXT_PARITY])
          tb_error($sformatf("instance %0d IRQ_STATUS.CONTEXT_PARITY reads %b, expected %b", group,
                             data[IRQ_CONTEXT_PARITY], env.model.irq[group][IRQ_CONTEXT_PARITY]));
        if (round == 0) check_parity_irq(group);
      end
      inject_then_clear(rng.below(NUM_PORTS));
      feeding = 0;
      tb_info($sformatf("context parity errors: %0d read back by the model, counters %0d %0d %0d %0d",
                        env.model.classes.parity_errors, env.model.counter[0][CNT_CONTEXT_PARITY],
                        env.model.counter[1][CNT_CONTEXT_PARITY], env.model.counter[2][CNT_CONTEXT_PARITY],
                        env.model.counter[3][CNT_CONTEXT_PARITY]));
      if (env.model.classes.parity_errors < 8)
        tb_error($sformatf("only %0d injections were read back as parity errors", env.model.classes.parity_errors));
    endtask

    // One injection, timed so that the model knows the phase of the write;
    // ERR_INJECT reads 0 once the write has taken it
    task inject_context(int port, int bit_number);
      int group = port / NUM_OUTPUTS;
      logic [31:0] word = {8'h00, 8'(bit_number), 8'(port % NUM_OUTPUTS), 8'h09};
      logic [31:0] data;
      bit error;
      int access_slot;
      int start;
      env.timed_access(1, group, REG_ERR_INJECT, word, data, error, access_slot);
      if (error) tb_error($sformatf("instance %0d: ERR_INJECT write %h gave pslverr", group, word));
      env.model.classes.arm_injection(port, bit_number, access_slot, 2);
      start = env.slot;
      while (env.model.classes.inject_armed[port] && env.slot - start < 100) env.wait_slots(1);
      if (env.model.classes.inject_armed[port]) begin
        tb_error($sformatf("port %0d made no decision in 100 slots after the injection", port));
        return;
      end
      env.wait_slots(2);
      apb_check(group, REG_ERR_INJECT, 0, "ERR_INJECT after its write");
    endtask

    // An injected context of an idle output whose mode changes before the
    // context is read again: the drain's apply clears it, so its next read
    // finds it not valid and no parity error follows
    task inject_then_clear(int port);
      int group = port / NUM_OUTPUTS;
      int errors_before = env.model.classes.parity_errors;
      int row = -1;
      int start = env.slot;
      logic [31:0] word = {8'h00, 8'd20, 8'(port % NUM_OUTPUTS), 8'h09};
      logic [31:0] data;
      bit error;
      int access_slot;
      bit busy;
      for (int index = 0; index < NUM_INPUTS; index++) begin
        if (feed_ports[index][port] && row < 0) row = index;
        feed_ports[index][port] = 1'b0;
      end
      do begin
        env.wait_slots(10);
        busy = env.model.port_queued[port] != 0;
        for (int index = 0; index < NUM_INPUTS; index++)
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            retire(outstanding[index][port][0][cls]);
            if (outstanding[index][port][0][cls].size() > 0) busy = 1;
          end
      end while (busy && env.slot - start < 1000);
      if (busy) begin
        tb_error($sformatf("port %0d still has traffic 1,000 slots after its sources stopped", port));
        return;
      end

      env.timed_access(1, group, REG_ERR_INJECT, word, data, error, access_slot);
      env.model.classes.arm_injection(port, 20, access_slot, 2);
      env.ingress[row].enqueue(env.ingress[row].make_unicast(port, 0, 1));
      start = env.slot;
      while (env.model.classes.inject_armed[port] && env.slot - start < 100) env.wait_slots(1);
      if (env.model.classes.inject_armed[port]) begin
        tb_error($sformatf("port %0d: the cell sent after the injection made no decision", port));
        return;
      end
      env.wait_slots(2);
      apb_check(group, REG_ERR_INJECT, 0, "ERR_INJECT after its write");

      env.drain_request(group, DRAIN_MODE, port, 1);
      env.wait_drains_idle(3000);
      if (!env.cfg.subport_mode[port]) tb_error($sformatf("port %0d: the mode change was not applied", port));
      for (int index = 0; index < NUM_INPUTS; index++) feed_ports[index][port] = index / 4 == port / 4;
      env.wait_slots(300);
      if (env.model.classes.parity_errors != errors_before)
        tb_error($sformatf("port %0d: %0d parity errors read after the clear", port,
                           env.model.classes.parity_errors - errors_before));
      apb_check(group, REG_COUNTERS + 4 * CNT_CONTEXT_PARITY, env.model.counter[group][CNT_CONTEXT_PARITY],
                "CNT_CONTEXT_PARITY after the clear");
      tb_info($sformatf("port %0d: the injected context was cleared by the mode change before its read", port));
    endtask

    // An injection that names an output the instance does not have stays
    // armed, with its value read back, until software clears it
    task inject_missing_output();
      logic [31:0] word = {8'h00, 8'd7, 8'(NUM_OUTPUTS + 1), 8'h09};
      if (NUM_OUTPUTS + 1 > 15) return;
      env.apb.write(1, REG_ERR_INJECT, word);
      env.wait_slots(100);
      apb_check(1, REG_ERR_INJECT, word, "ERR_INJECT naming a missing output");
      env.apb.write(1, REG_ERR_INJECT, 32'h0);
      apb_check(1, REG_ERR_INJECT, 0, "ERR_INJECT after its clear");
    endtask

    // With the interrupt enabled irq_o follows CONTEXT_PARITY, and a write of
    // one clears it
    task check_parity_irq(int group);
      logic [31:0] data;
      if (!env.model.irq[group][IRQ_CONTEXT_PARITY]) begin
        tb_error($sformatf("instance %0d: no context parity error after the first injection", group));
        return;
      end
      env.apb.write(group, REG_IRQ_ENABLE, 32'h3FF);
      env.wait_slots(1);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with CONTEXT_PARITY set and enabled");
      env.apb.write(group, REG_IRQ_STATUS, 32'(1) << IRQ_CONTEXT_PARITY);
      env.model.irq[group][IRQ_CONTEXT_PARITY] = 1'b0;
      env.wait_slots(1);
      env.apb.read(group, REG_IRQ_STATUS, data);
      if (data[IRQ_CONTEXT_PARITY] !== 1'b0) tb_error("IRQ_STATUS.CONTEXT_PARITY still set after its clear");
      if (env.vif.irq !== 1'b0) tb_error("irq_o high after CONTEXT_PARITY was cleared");
      env.apb.write(group, REG_IRQ_ENABLE, 32'h1FF);
    endtask

    task apb_check(int group, int offset, logic [31:0] expected, string what);
      logic [31:0] data;
      env.apb.read(group, offset, data);
      if (data !== expected)
        tb_error($sformatf("instance %0d %s reads %h, expected %h", group, what, data, expected));
    endtask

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
