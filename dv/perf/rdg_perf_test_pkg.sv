// Full-size performance runs of the chip, chosen by +test=NAME

package rdg_perf_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;
  import rdg_chip_test_pkg::*;

  localparam int IDEAL_RING = 128;

  class rdg_perf_test extends rdg_chip_test;
    string figures[$];
    int warm_slots = 2000;
    int window_slots = 6000;
    int load_ppm = 500000;
    int round_trip = 2;

    // Bursty sources of the throughput runs
    int mean_burst = 30;
    int start_ppm;
    bit bursting;
    bit in_burst[NUM_INPUTS];
    int burst_port[NUM_INPUTS];
    int burst_subport[NUM_INPUTS];
    int burst_class[NUM_INPUTS];

    // An ideal output-queued switch fed with the same cells
    int ideal_calendar[IDEAL_RING][NUM_PORTS];
    int ideal_queue[NUM_PORTS];
    bit counting;
    longint offered;
    longint ideal_delivered;

    // Multicast permutation: one-bit fan-outs kept queued at every input
    bit mc_feeding;
    int mc_group[NUM_INPUTS];
    logic [BITMAP_W-1:0] mc_bitmap[NUM_INPUTS];

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      void'($value$plusargs("warm=%d", warm_slots));
      void'($value$plusargs("window=%d", window_slots));
      void'($value$plusargs("load_ppm=%d", load_ppm));
      void'($value$plusargs("round_trip=%d", round_trip));
      // DRAIN_TIME by the rule W + R - 3 for all 260 domains of an input
      // after a reset, which asks for 582 slots at a round trip of 64
      for (int group = 0; group < NUM_GROUPS; group++) plan.drain_time[group] = 600;
      // Each instance grants its live domains one a slot, 4,160 of them when
      // every port is in sub-port mode
      grant_slots = NUM_INPUTS * NUM_OUTPUTS * NUM_SUBPORTS + NUM_INPUTS + 200;
      // No cell departs during that bring-up, which outlasts the watchdog
      env.watchdog_slots += plan.drain_time[0] + grant_slots;
    endfunction

    function void figure(string text);
      figures.push_back(text);
    endfunction

    function void measure();
      super.measure();
      foreach (figures[index]) $display("FIGURE %s: %s", name, figures[index]);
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
        "perf_throughput": test_throughput();
        "perf_work_conservation": test_work_conservation();
        "perf_latency": test_latency();
        "perf_shares": test_weighted_shares();
        "perf_mc_permutation": test_mc_work_conservation();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish();
    endtask

    // Sources and the ideal switch
    // Each input alternates between bursts to one (port, sub-port, class) and
    // idle gaps. A burst starts with probability q in an idle slot, so the
    // mean gap is (1 - q) / q slots and the load is B / (B + (1 - q) / q).
    function int burst_start_ppm(int load);
      longint numerator = longint'(load) * 1000000;
      longint denominator = longint'(load) + longint'(mean_burst) * (1000000 - longint'(load));
      return int'(numerator / denominator);
    endfunction

    function void generate_slot(int slot);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (!in_burst[row] && rng.chance(start_ppm)) begin
          in_burst[row] = 1;
          burst_port[row] = rng.below(NUM_PORTS);
          burst_subport[row] = rng.below(NUM_SUBPORTS);
          burst_class[row] = rng.below(NUM_CLASSES);
        end
        if (in_burst[row]) begin
          int arrival = slot + env.cfg.header_delay[row] + 2;
          env.ingress[row].enqueue_unicast(burst_port[row], burst_subport[row], burst_class[row]);
          ideal_calendar[arrival % IDEAL_RING][burst_port[row]]++;
          if (counting) offered++;
          if (rng.chance(1000000 / mean_burst)) in_burst[row] = 0;
        end
      end
    endfunction

    // The ideal switch takes a cell at the earliest slot in which the chip
    // can deliver it and sends one cell per output and slot
    function void ideal_slot(int slot);
      for (int port = 0; port < NUM_PORTS; port++) begin
        ideal_queue[port] += ideal_calendar[slot % IDEAL_RING][port];
        ideal_calendar[slot % IDEAL_RING][port] = 0;
        if (ideal_queue[port] > 0) begin
          ideal_queue[port]--;
          if (counting) ideal_delivered++;
        end
      end
    endfunction

    task feed();
      forever begin
        env.wait_slots(1);
        if (bursting) generate_slot(env.slot);
        if (mc_feeding)
          for (int row = 0; row < NUM_INPUTS; row++)
            if (env.ingress[row].queued < 4)
              env.ingress[row].enqueue(env.ingress[row].make_multicast(mc_group[row], mc_bitmap[row], 1));
        ideal_slot(env.slot);
      end
    endtask

    function int ingress_backlog();
      int count = 0;
      for (int row = 0; row < NUM_INPUTS; row++) count += env.ingress[row].queued;
      return count;
    endfunction

    function int ideal_backlog();
      int count = 0;
      for (int port = 0; port < NUM_PORTS; port++) count += ideal_queue[port];
      return count;
    endfunction

    // Throughput: every port in sub-port mode, round trip 64, egress credits
    // 64 and each ingress domain at its full sub-port area
    task test_throughput();
      int delivered_start;
      int delivered;
      int ingress_start;
      int core_start;
      int ideal_start;
      real offered_rate;
      real delivered_rate;
      real ideal_rate;
      real to_offered;
      real to_ideal;
      set_modes("subport");
      set_delays(64, 64);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = plan_area(port);
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 64;
      end
      drain_timeout = 30000;
      bring_up();

      start_ppm = burst_start_ppm(load_ppm);
      bursting = 1;
      env.wait_slots(warm_slots);
      delivered_start = env.model.delivered;
      ingress_start = ingress_backlog();
      core_start = env.model.queued_total();
      ideal_start = ideal_backlog();
      counting = 1;
      env.wait_slots(window_slots);
      counting = 0;
      bursting = 0;
      delivered = env.model.delivered - delivered_start;

      offered_rate = real'(offered) / (NUM_INPUTS * window_slots);
      delivered_rate = real'(delivered) / (NUM_PORTS * window_slots);
      ideal_rate = real'(ideal_delivered) / (NUM_PORTS * window_slots);
      to_offered = 100.0 * (delivered_rate - offered_rate) / offered_rate;
      to_ideal = 100.0 * (delivered - ideal_delivered) / ideal_delivered;
      figure($sformatf("throughput at load %.1f%%: offered %.2f%% of the input slots, delivered %.2f%% of the output slots, %.2f%% of offered (target within 1%%)",
                       load_ppm / 10000.0, 100.0 * offered_rate, 100.0 * delivered_rate, 100.0 + to_offered));
      figure($sformatf("diagnostic, no target: an ideal output-queued switch given the same cells delivers %.2f%% of the output slots, the chip %.2f%% of that",
                       100.0 * ideal_rate, 100.0 + to_ideal));
      figure($sformatf("window %0d slots after a warm-up of %0d; cells waiting at the inputs %0d -> %0d, in the crosspoints %0d -> %0d, in the ideal switch %0d -> %0d",
                       window_slots, warm_slots, ingress_start, ingress_backlog(), core_start,
                       env.model.queued_total(), ideal_start, ideal_backlog()));
      figure($sformatf("credit from departure to its egress header: %0d to %0d slots over %0d credits (core share 2)",
                       env.model.share_min, env.model.share_max, env.model.share_count));
      if (offered == 0 || ideal_delivered == 0) tb_error("no cell offered in the window, throughput not measured");
      else if (to_offered < -1.0)
        tb_error($sformatf("delivered throughput %.2f%% of the output slots is %.2f%% of the offered %.2f%%, target within 1%%",
                           100.0 * delivered_rate, 100.0 + to_offered, 100.0 * offered_rate));
    endtask

    // Work conservation: a permutation in port mode with the credit limit
    // equal to the round trip
    task test_work_conservation();
      int window;
      int worst = 1 << 30;
      int worst_port = -1;
      traffic_slots = window_slots + 100;
      test_permutation(round_trip, round_trip, "port");
      window = env.model.busy_end - env.model.busy_start;
      for (int port = 0; port < NUM_PORTS; port++)
        if (env.model.busy_slots[port] < worst) begin
          worst = env.model.busy_slots[port];
          worst_port = port;
        end
      figure($sformatf("round trip %0d, credit limit %0d: least busy output %0d in %.3f%% of %0d slots after warm-up (target 99.5%%)",
                       round_trip, plan.uc_limit[env.ingress[0].dest_port], worst_port, 100.0 * worst / window, window));
    endtask

    // Work conservation of multicast: each input sends one-bit fan-outs to
    // its own output, with the multicast limit and area equal to the round
    // trip, outputs in both modes
    task test_mc_work_conservation();
      int window;
      int worst = 1 << 30;
      int worst_port = -1;
      set_modes("random");
      set_delays(round_trip, round_trip);
      set_permutation();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int port = env.ingress[row].dest_port;
        int group = port / NUM_OUTPUTS;
        if (round_trip > MC_AREA_MAX) $fatal(1, "round trip %0d above the largest multicast area", round_trip);
        plan.mc_area[group][row] = round_trip;
        plan.mc_limit[group][row] = round_trip;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 255;
        mc_group[row] = group;
        mc_bitmap[row] = '0;
        mc_bitmap[row][port % NUM_OUTPUTS] = 1'b1;
      end
      busy_target_ppm = 995000;
      bring_up();
      mc_feeding = 1;
      env.model.busy_start = env.slot + 100;
      env.model.busy_end = env.slot + window_slots + 100;
      env.wait_slots(window_slots + 102);
      mc_feeding = 0;
      window = env.model.busy_end - env.model.busy_start;
      for (int port = 0; port < NUM_PORTS; port++)
        if (env.model.busy_slots[port] < worst) begin
          worst = env.model.busy_slots[port];
          worst_port = port;
        end
      figure($sformatf("multicast permutation, round trip %0d, multicast limit and area %0d: least busy output %0d in %.3f%% of %0d slots after warm-up (target 99.5%%)",
                       round_trip, round_trip, worst_port, 100.0 * worst / window, window));
    endtask

    // Latency at an empty crosspoint with credit, round trip 2
    task test_latency();
      test_directed();
      figure($sformatf("header to retrieve command at an empty crosspoint with credit: %0d to %0d slots over %0d cells (target 3)",
                       env.model.latency_min, env.model.latency_max, env.model.latency_count));
    endtask

    // Weighted shares of saturated crosspoints over the window
    task test_weighted_shares();
      share_window = window_slots;
      test_shares();
      figure($sformatf("four saturated crosspoints per output, weights 10, 20, 40 and 80: largest deviation %.2f%% of the programmed share over %0d slots (target 2%%)",
                       100.0 * worst_share, window_slots));
    endtask
  endclass
endpackage
