// Full-size performance runs of the chip, chosen by +test=NAME

package rdg_perf_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;
  import rdg_chip_test_pkg::*;

  localparam int IDEAL_RING = 128;

  // Registers of Dynamic sharing (Registers)
  localparam int REG_RECALL_IDLE = 'h058;
  localparam int REG_SHARE = 'h740;
  localparam int REG_SHARE_LIVE = 'h780;
  localparam int REG_CNT_LOAN = 'hB00;
  localparam int REG_CNT_TAKE = 'hB40;
  localparam int REG_CNT_RECALL = 'hB80;

  // Unicast allocations of one crosspoint by the rules of Dynamic sharing.
  // The tests feed it the departures and credit updates seen at the pins, and
  // it checks every total that the core sends for the crosspoint's domains.
  class rdg_perf_xp_model;
    int row;
    int port;
    bit sharing;
    int unicast;
    int limit;
    int guarantee;
    int shift;
    int drain_time;
    int alloc[NUM_SUBPORTS];
    int total[NUM_SUBPORTS];
    bit frozen[NUM_SUBPORTS];
    bit granted[NUM_SUBPORTS];
    int recall_grant_slot[NUM_SUBPORTS];
    int recall_revoke_slot[NUM_SUBPORTS];
    int recall_granted_slot[NUM_SUBPORTS];
    int loans;
    int takes;
    int recalls;
    int updates_checked;
    int alloc_low[NUM_SUBPORTS];
    int alloc_high[NUM_SUBPORTS];
    int lowest_alloc = 1 << 30;

    function new(int row, int port, bit sharing, int mc_area, int uc_limit, int guarantee_field, int shift,
                 int drain_time);
      this.row = row;
      this.port = port;
      this.sharing = sharing;
      this.shift = shift;
      this.drain_time = drain_time < 1 ? 1 : drain_time;
      unicast = XP_DEPTH - mc_area;
      limit = uc_limit;
      guarantee = guarantee_field < 1 ? 1 : guarantee_field;
      if (guarantee > unicast / NUM_SUBPORTS) guarantee = unicast / NUM_SUBPORTS;
      if (guarantee > limit) guarantee = limit;
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        alloc[subport] = sharing ? guarantee : fixed_limit();
        total[subport] = 0;
        frozen[subport] = 1;
        recall_grant_slot[subport] = -1;
        recall_revoke_slot[subport] = -1;
        recall_granted_slot[subport] = -1;
      end
      restart_range();
    endfunction

    function int fixed_limit();
      return limit < unicast / NUM_SUBPORTS ? limit : unicast / NUM_SUBPORTS;
    endfunction

    function void restart_range();
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        alloc_low[subport] = alloc[subport];
        alloc_high[subport] = alloc[subport];
      end
    endfunction

    function int free_pool();
      int used = 0;
      foreach (alloc[subport]) used += alloc[subport];
      return unicast - used;
    endfunction

    function int threshold();
      return guarantee + (free_pool() << shift);
    endfunction

    function bit lend(int subport);
      return sharing && alloc[subport] < threshold() && alloc[subport] < limit && free_pool() >= 1;
    endfunction

    function bit take(int subport);
      return sharing && alloc[subport] > threshold() && alloc[subport] > guarantee;
    endfunction

    function int settled_alloc(int backlogged);
      int value = guarantee;
      if (!sharing) return fixed_limit();
      // grow one loan at a time while the lone lend flag holds
      forever begin
        int pool = unicast - backlogged * value - (NUM_SUBPORTS - backlogged) * guarantee;
        if (!(value < guarantee + (pool << shift) && value < limit && pool >= 1)) return value;
        value++;
      end
    endfunction

    // A unicast departure decided in slot u, with the flags of the end of u - 1
    function void depart(int subport, int slot);
      int count = 1;
      if (lend(subport)) begin
        count = 2;
        alloc[subport]++;
        loans++;
      end else if (take(subport)) begin
        count = 0;
        alloc[subport]--;
        takes++;
      end
      if (!frozen[subport]) total[subport] = mod256(total[subport] + count);
    endfunction

    // End of slot u: a recall grant predicted for this slot, then the bounds
    function void end_slot(int slot);
      for (int subport = 0; subport < NUM_SUBPORTS; subport++)
        if (recall_grant_slot[subport] == slot) alloc[subport] = guarantee;
      check_bounds(slot);
    endfunction

    function void check_bounds(int slot);
      if (sharing && free_pool() < 0)
        tb_error($sformatf("model of crosspoint (%0d, %0d): allocations add up to %0d, above U = %0d in slot %0d",
                           row, port, unicast - free_pool(), unicast, slot));
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        if (alloc[subport] < alloc_low[subport]) alloc_low[subport] = alloc[subport];
        if (alloc[subport] > alloc_high[subport]) alloc_high[subport] = alloc[subport];
        if (alloc[subport] < lowest_alloc) lowest_alloc = alloc[subport];
        if (sharing && (alloc[subport] < guarantee || alloc[subport] > limit))
          tb_error($sformatf("model of crosspoint (%0d, %0d) sub-port %0d: allocation %0d outside G = %0d to L = %0d in slot %0d",
                             row, port, subport, alloc[subport], guarantee, limit, slot));
      end
    endfunction

    // Credit update for one of the crosspoint's domains, in the egress header
    // of slot s, from the state at the end of s - 1. The first revoke of a
    // recall comes in the slot after its control record, so the grant is
    // expected DRAIN_TIME + 1 slots after that record.
    function void update(int slot, int subport, bit revoke, int value, int occupancy);
      updates_checked++;
      if (revoke) begin
        if (!frozen[subport]) begin
          frozen[subport] = 1;
          if (granted[subport]) begin
            recalls++;
            recall_revoke_slot[subport] = slot - 1;
            recall_grant_slot[subport] = slot - 1 + drain_time + 1;
          end
        end
        if (value != total[subport])
          tb_error($sformatf("crosspoint (%0d, %0d) sub-port %0d: revoke in slot %0d carries total %0d, model %0d",
                             row, port, subport, slot, value, total[subport]));
        return;
      end
      if (frozen[subport]) begin
        int expected = sharing ? guarantee : fixed_limit();
        if (occupancy != 0)
          tb_error($sformatf("crosspoint (%0d, %0d) sub-port %0d: grant with %0d cells queued, which this model does not cover",
                             row, port, subport, occupancy));
        if (mod256(value - total[subport]) != expected)
          tb_error($sformatf("crosspoint (%0d, %0d) sub-port %0d: grant in slot %0d brings %0d credits, model %0d",
                             row, port, subport, slot, mod256(value - total[subport]), expected));
        if (recall_grant_slot[subport] >= 0) begin
          if (slot <= recall_grant_slot[subport])
            tb_error($sformatf("crosspoint (%0d, %0d) sub-port %0d: recall grant seen in slot %0d, due in slot %0d",
                               row, port, subport, slot, recall_grant_slot[subport]));
          recall_granted_slot[subport] = slot;
          recall_grant_slot[subport] = -1;
        end else begin
          alloc[subport] = expected;
        end
        frozen[subport] = 0;
        granted[subport] = 1;
        total[subport] = value;
      end else if (value != total[subport]) begin
        tb_error($sformatf("crosspoint (%0d, %0d) sub-port %0d: update in slot %0d carries total %0d, model %0d (allocation %0d)",
                           row, port, subport, slot, value, total[subport], alloc[subport]));
        total[subport] = value;
      end
    endfunction
  endclass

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

    // Sharing points: one input row behind one sub-port output
    localparam int SHARE_ROW = 9;
    localparam int SHARE_PORT = 5;
    localparam int SHARE_CLASS = 1;
    bit share_on = 1;
    int share_guarantee_field = 8;
    int share_shift = 3;
    int recall_idle = 0;
    rdg_perf_xp_model xp;
    bit [NUM_SUBPORTS-1:0] flow_mask;
    bit busy_at[int];
    int subport_at[int];
    int last_departure[NUM_SUBPORTS] = '{default: -1};

    // Plane switch-over: each input stops sending cells from its own slot
    // and its headers then reach the core as plane markers
    localparam int NEVER = 1 << 30;
    int plane_spread = 200;
    int plane_hold = 40;
    int plane_wait = 2000;
    int quiet_from[NUM_INPUTS] = '{default: NEVER};
    int marker_from[NUM_INPUTS] = '{default: NEVER};
    bit quiet[NUM_INPUTS];
    bit left[NUM_INPUTS];
    int check_from = NEVER;
    int column_cells[NUM_PORTS];
    bit [NUM_PORTS-1:0] empty_at_sample[int];
    bit [NUM_PORTS-1:0] expected_drained[int];
    int drained_slot[NUM_PORTS] = '{default: -1};
    int drained_seen[NUM_PORTS] = '{default: -1};
    int drained_wrong[NUM_PORTS];
    int markers_seen;
    int cells_seen;
    int cells_departed;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      void'($value$plusargs("warm=%d", warm_slots));
      void'($value$plusargs("window=%d", window_slots));
      void'($value$plusargs("load_ppm=%d", load_ppm));
      void'($value$plusargs("round_trip=%d", round_trip));
      void'($value$plusargs("share=%d", share_on));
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
        "perf_share_lone": test_share_lone();
        "perf_share_four": test_share_four();
        "perf_share_move": test_share_move();
        "perf_plane_switch": test_plane_switch();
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
        if (slot >= quiet_from[row]) begin
          if (!quiet[row]) plane_purge(row);
          in_burst[row] = 0;
          continue;
        end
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
        for (int subport = 0; subport < NUM_SUBPORTS; subport++)
          if (flow_mask[subport] && share_voq(subport) < 8)
            env.ingress[SHARE_ROW].enqueue_unicast(SHARE_PORT, subport, SHARE_CLASS);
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

    // Sharing points
    function int share_voq(int subport);
      return env.ingress[SHARE_ROW].voq[(SHARE_PORT * NUM_SUBPORTS + subport) * NUM_CLASSES + SHARE_CLASS].size();
    endfunction

    // The pins of the clock of phase PH_EGRESS, read at its closing edge: the
    // departure that output SHARE_PORT decided in the slot before, and the
    // credit update for SHARE_ROW
    task watch_share();
      forever begin
        @(posedge env.vif.clk);
        if (env.phase == PH_EGRESS && env.vif.rst_n === 1'b1 && env.model.aligned_before(env.slot))
          watch_slot(env.slot);
      end
    endtask

    function void watch_slot(int slot);
      retrieve_cmd_t command = env.vif.retrieve_cmd[SHARE_PORT];
      egress_header_t header = env.vif.egress_hdr[SHARE_PORT];
      logic [32:0] word = env.vif.egress_hdr[SHARE_ROW];
      egress_header_t update = word;
      int decided = slot - 1;
      busy_at[decided] = command.valid === 1'b1;
      if (command.valid === 1'b1 && command.cell_type == CELL_UNICAST && int'(command.row) == SHARE_ROW) begin
        int subport = header.subport;
        subport_at[decided] = subport;
        last_departure[subport] = decided;
        xp.depart(subport, decided);
      end else if (command.valid === 1'b1) begin
        tb_error($sformatf("output %0d: a departure of row %0d type %0d, where only row %0d sends unicast",
                           SHARE_PORT, command.row, command.cell_type, SHARE_ROW));
      end
      xp.end_slot(decided);
      if (egress_crc_good(word) && int'(update.update.domain) / NUM_SUBPORTS == SHARE_PORT) begin
        int subport = int'(update.update.domain) % NUM_SUBPORTS;
        xp.update(slot, subport, update.update.revoke, update.update.total,
                  env.model.domain_occupancy(SHARE_ROW, int'(update.update.domain)));
      end
    endfunction

    function int busy_in(int first, int count);
      int busy = 0;
      for (int slot = first; slot < first + count; slot++) if (busy_at.exists(slot) && busy_at[slot]) busy++;
      return busy;
    endfunction

    function int departures_in(int subport, int first, int count);
      int departures = 0;
      for (int slot = first; slot < first + count; slot++)
        if (subport_at.exists(slot) && subport_at[slot] == subport) departures++;
      return departures;
    endfunction

    // Round trip 64 on every link and output SHARE_PORT in sub-port mode with
    // UC_LIMIT 128. Only the two ports of the flow are enabled, so the
    // bring-up grants a handful of domains instead of 4,160 per instance.
    task share_bring_up(int drain_time);
      enables = '0;
      enables[SHARE_ROW] = 1'b1;
      enables[SHARE_PORT] = 1'b1;
      set_modes("port");
      plan.subport_mode[SHARE_PORT] = 1;
      set_delays(64, 64);
      plan.uc_limit[SHARE_PORT] = XP_DEPTH;
      for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[SHARE_PORT][area] = 255;
      for (int group = 0; group < NUM_GROUPS; group++) plan.drain_time[group] = drain_time;
      xp = new(SHARE_ROW, SHARE_PORT, share_on, plan.mc_area[SHARE_PORT / NUM_OUTPUTS][SHARE_ROW],
               plan.uc_limit[SHARE_PORT], share_guarantee_field, share_shift, drain_time);
      round_trip = env.cfg.round_trip(SHARE_ROW);
      fork
        watch_share();
      join_none

      env.reset_chip();
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      // SHARE_LIVE follows SHARE while the output is disabled
      if (share_on) begin
        logic [31:0] data;
        logic [31:0] setting = {14'd0, 2'(share_shift), 2'd0, 6'(share_guarantee_field), 7'd0, 1'b1};
        int group = SHARE_PORT / NUM_OUTPUTS;
        env.apb.write(group, REG_SHARE + 4 * (SHARE_PORT % NUM_OUTPUTS), setting);
        env.apb.write(group, REG_RECALL_IDLE, 32'(recall_idle));
        env.wait_slots(2);
        env.apb.read(group, REG_SHARE_LIVE + 4 * (SHARE_PORT % NUM_OUTPUTS), data);
        if (data !== setting) tb_error($sformatf("SHARE_LIVE[%0d] reads %h before the enable, SHARE written %h",
                                                 SHARE_PORT % NUM_OUTPUTS, data, setting));
      end
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + grant_slots);
    endtask

    // CNT_LOAN, CNT_TAKE and CNT_RECALL of the output against the model; the
    // registers exist only in the RTL with sharing
    task check_share_counters();
      logic [31:0] data;
      int group = SHARE_PORT / NUM_OUTPUTS;
      int output_index = SHARE_PORT % NUM_OUTPUTS;
      if (!share_on) return;
      env.apb.read(group, REG_CNT_LOAN + 4 * output_index, data);
      if (data !== 32'(xp.loans)) tb_error($sformatf("CNT_LOAN[%0d] reads %0d, model %0d", output_index, data, xp.loans));
      env.apb.read(group, REG_CNT_TAKE + 4 * output_index, data);
      if (data !== 32'(xp.takes)) tb_error($sformatf("CNT_TAKE[%0d] reads %0d, model %0d", output_index, data, xp.takes));
      env.apb.read(group, REG_CNT_RECALL + 4 * output_index, data);
      if (data !== 32'(xp.recalls)) tb_error($sformatf("CNT_RECALL[%0d] reads %0d, model %0d", output_index, data, xp.recalls));
    endtask

    // Once the traffic has drained, every credit of the crosspoint is back
    // at the interface, so each domain holds its allocation. A flow that
    // stopped with loans out can be recalled meanwhile, and its revoke takes
    // the credits back, so a revoked domain is left out.
    task share_finish();
      flow_mask = '0;
      env.wait_drained(drain_timeout);
      env.wait_slots(2 * round_trip);
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        int held = env.ingress[SHARE_ROW].credit[SHARE_PORT * NUM_SUBPORTS + subport];
        if (xp.frozen[subport]) continue;
        if (held != xp.alloc[subport])
          tb_error($sformatf("input %0d holds %0d credits of sub-port %0d after the drain, model allocation %0d",
                             SHARE_ROW, held, subport, xp.alloc[subport]));
      end
      check_share_counters();
      figure($sformatf("model: %0d credit updates of the crosspoint checked, %0d loans, %0d take-backs, %0d recalls, lowest allocation %0d (G = %0d)",
                       xp.updates_checked, xp.loans, xp.takes, xp.recalls, xp.lowest_alloc, xp.guarantee));
    endtask

    function string share_name();
      return share_on ? $sformatf("sharing on (G %0d, k %0d)", xp.guarantee, share_shift) : "sharing off";
    endfunction

    // Busy slots of a lone flow whose domain holds a fixed limit L below the
    // round trip R: L cells per R slots, give or take one burst at each end
    // of the window and a slot at each refresh turn
    function bit near_fixed_rate(int busy, int window);
      int limit = xp.fixed_limit();
      int slack = limit + window / plan.refresh_period[0] + 1;
      return busy >= window * limit / round_trip - slack && busy <= window * limit / round_trip + slack;
    endfunction

    // A lone backlogged flow to sub-port 0
    task test_share_lone();
      int start;
      int busy;
      drain_timeout = 4000;
      share_bring_up(600);
      flow_mask = 4'b0001;
      env.wait_slots(warm_slots);
      start = env.slot;
      xp.restart_range();
      env.wait_slots(window_slots + 2);
      busy = busy_in(start, window_slots);
      if (share_on) begin
        figure($sformatf("lone backlogged flow, round trip %0d, UC_LIMIT %0d, %s: output busy in %.2f%% of %0d slots after a warm-up of %0d (target 99.5%%)",
                         round_trip, xp.limit, share_name(), 100.0 * busy / window_slots, window_slots, warm_slots));
        figure($sformatf("allocation of the flow %0d to %0d in the window, the model's lend flag falls at %0d with U %0d",
                         xp.alloc_low[0], xp.alloc_high[0], xp.settled_alloc(1), xp.unicast));
        if (longint'(busy) * 1000 < longint'(window_slots) * 995)
          tb_error($sformatf("output busy in %0d of %0d slots, below 99.5%%", busy, window_slots));
      end else begin
        figure($sformatf("lone backlogged flow, round trip %0d, UC_LIMIT %0d, %s: output busy in %.2f%% of %0d slots after a warm-up of %0d (target the limit's rate %0d / %0d = %.2f%%)",
                         round_trip, xp.limit, share_name(), 100.0 * busy / window_slots, window_slots, warm_slots,
                         xp.fixed_limit(), round_trip, 100.0 * xp.fixed_limit() / round_trip));
        if (!near_fixed_rate(busy, window_slots))
          tb_error($sformatf("output busy in %0d of %0d slots, the fixed limit %0d gives %0d", busy, window_slots,
                             xp.fixed_limit(), window_slots * xp.fixed_limit() / round_trip));
      end
      share_finish();
    endtask

    // Four backlogged sub-ports of the input behind the output
    task test_share_four();
      int start;
      int busy;
      int served = 0;
      real worst = 0.0;
      int counts[NUM_SUBPORTS];
      drain_timeout = 4000;
      share_bring_up(600);
      flow_mask = '1;
      env.wait_slots(warm_slots);
      start = env.slot;
      xp.restart_range();
      env.wait_slots(window_slots + 2);
      busy = busy_in(start, window_slots);
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        counts[subport] = departures_in(subport, start, window_slots);
        served += counts[subport];
      end
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        real share = served > 0 ? real'(counts[subport]) / served : 0.0;
        real deviation = (share - 0.25) / 0.25;
        if (deviation < 0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
        if (deviation > 0.02)
          tb_error($sformatf("sub-port %0d got %0d of %0d departures, %.2f%% of its quarter off", subport,
                             counts[subport], served, 100.0 * deviation));
      end
      figure($sformatf("four backlogged sub-ports, round trip %0d, UC_LIMIT %0d, %s: output busy in %.2f%% of %0d slots after a warm-up of %0d (target 99.5%%)",
                       round_trip, xp.limit, share_name(), 100.0 * busy / window_slots, window_slots, warm_slots));
      figure($sformatf("departures per sub-port %0d, %0d, %0d, %0d: largest deviation %.2f%% of the quarter that the turns give (target 2%%)",
                       counts[0], counts[1], counts[2], counts[3], 100.0 * worst));
      figure($sformatf("allocations in the window %0d-%0d, %0d-%0d, %0d-%0d, %0d-%0d, the model's lend flags fall at %0d; lowest over the run %0d (target at least G = %0d)",
                       xp.alloc_low[0], xp.alloc_high[0], xp.alloc_low[1], xp.alloc_high[1], xp.alloc_low[2],
                       xp.alloc_high[2], xp.alloc_low[3], xp.alloc_high[3], xp.settled_alloc(NUM_SUBPORTS),
                       xp.lowest_alloc, xp.guarantee));
      if (longint'(busy) * 1000 < longint'(window_slots) * 995)
        tb_error($sformatf("output busy in %0d of %0d slots, below 99.5%%", busy, window_slots));
      share_finish();
    endtask

    // Traffic moves from sub-port 0 to sub-port 1. The new flow is at full
    // rate from the first slot after which every run of 200 slots up to the
    // end has at most one idle slot (99.5%).
    task test_share_move();
      localparam int RUN = 200;
      int drain_time = 1024;
      int bound;
      int moved;
      int last;
      int finish_slot;
      int full = -1;
      int growth = 0;
      recall_idle = 256;
      drain_timeout = 4000;
      share_bring_up(drain_time);
      while (round_trip > (xp.guarantee << growth)) growth++;
      // B = 2 RECALL_IDLE + DRAIN_TIME + 4 + R (ceil(log2(R / G)) + 2)
      bound = 2 * recall_idle + drain_time + 4 + round_trip * (growth + 2);
      flow_mask = 4'b0001;
      env.wait_slots(warm_slots);
      moved = env.slot;
      flow_mask = 4'b0010;
      while (share_voq(0) > 0) env.wait_slots(1);
      env.wait_slots(2 * round_trip);
      last = last_departure[0];
      finish_slot = last + bound + 5 * RUN;
      while (env.slot < finish_slot + 2) env.wait_slots(1);
      for (int first = finish_slot - RUN; first >= last; first--)
        if (busy_in(first, RUN) < RUN - 1) begin
          full = first + 1;
          break;
        end
      if (full < 0) full = last;
      if (share_on) begin
        figure($sformatf("traffic moved from sub-port 0 to 1 in slot %0d, last departure of sub-port 0 in slot %0d; recall revoke in slot %0d, grant seen in slot %0d",
                         moved, last, xp.recall_revoke_slot[0], xp.recall_granted_slot[0]));
        figure($sformatf("regrowth, round trip %0d, RECALL_IDLE %0d, DRAIN_TIME %0d, %s: sub-port 1 at 99.5%% busy %0d slots after the last departure of sub-port 0 (target at most B = %0d)",
                         round_trip, recall_idle, drain_time, share_name(), full - last, bound));
        figure($sformatf("sub-port 1 busy in %.2f%% of the %0d slots after B",
                         100.0 * busy_in(last + bound, finish_slot - last - bound) / (finish_slot - last - bound),
                         finish_slot - last - bound));
        if (full - last > bound)
          tb_error($sformatf("sub-port 1 at full rate %0d slots after the last departure of sub-port 0, bound %0d",
                             full - last, bound));
        if (xp.recalls != 1) tb_error($sformatf("%0d recalls of the crosspoint, one expected", xp.recalls));
      end else begin
        int tail = finish_slot - last - bound;
        int busy = busy_in(last + bound, tail);
        figure($sformatf("traffic moved from sub-port 0 to 1, round trip %0d, %s: sub-port 1 busy in %.2f%% of the %0d slots after B = %0d (target the limit's rate %0d / %0d = %.2f%%)",
                         round_trip, share_name(), 100.0 * busy / tail, tail, bound, xp.fixed_limit(), round_trip,
                         100.0 * xp.fixed_limit() / round_trip));
        if (!near_fixed_rate(busy, tail))
          tb_error($sformatf("sub-port 1 busy in %0d of %0d slots, the fixed limit %0d gives %0d", busy, tail,
                             xp.fixed_limit(), tail * xp.fixed_limit() / round_trip));
      end
      share_finish();
    endtask

    // Plane switch-over
    // Cells still queued at an input when it switches go to the other plane,
    // so they leave the model's queues unsent
    function void plane_purge(int row);
      rdg_ingress_model source = env.ingress[row];
      foreach (source.voq[index]) source.voq[index].delete();
      for (int cls = 0; cls < NUM_CLASSES; cls++) source.active[cls].delete();
      source.purged += source.queued;
      source.queued = 0;
      quiet[row] = 1;
    endfunction

    function bit is_marker(logic valid, cell_header_t header);
      return valid === 1'b1 && header_crc_good(header) && header.cell_type == CELL_UNICAST && header.bitmap == '0;
    endfunction

    // The pins at the edge that closes each phase
    task watch_plane();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_n !== 1'b1 || !env.model.aligned_before(env.slot)) continue;
        if (env.phase == PH_EGRESS) plane_egress(env.slot);
        if (env.phase == PH_HEADER) plane_headers(env.slot);
      end
    endtask

    // Egress headers of slot s: the decisions of s - 1, and the drained bits
    // of s - 1 in the idle headers. What is left gives the columns at the
    // phase 0 sample of slot s.
    function void plane_egress(int slot);
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic valid = env.vif.egress_valid[port];
        logic [32:0] word = env.vif.egress_hdr[port];
        egress_header_t header = word;
        if (slot - 1 >= check_from) begin
          bit expected = expected_drained.exists(slot - 1) && expected_drained[slot - 1][port];
          bit seen = valid !== 1'b1 && header.cell_type === CELL_MULTICAST;
          if (!egress_crc_good(word))
            tb_error($sformatf("output %0d: egress header %h of slot %0d has a bad CRC", port, word, slot));
          if (valid === 1'b1 && expected)
            tb_error($sformatf("output %0d: a cell departs in slot %0d from a column empty at its sample", port,
                               slot - 1));
          // The first wrong slot of each output is printed, the others counted
          if (seen != expected) begin
            if (drained_wrong[port] == 0)
              tb_error($sformatf("output %0d: idle header %h of slot %0d carries drained %0d, expected %0d", port,
                                 word, slot, seen, expected));
            drained_wrong[port]++;
          end
          if (seen && drained_seen[port] < 0) drained_seen[port] = slot;
        end
        if (valid === 1'b1) begin
          cells_departed++;
          column_cells[port]--;
          if (column_cells[port] < 0)
            tb_error($sformatf("output %0d: departure in slot %0d from a column that holds no cell", port, slot - 1));
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) empty_at_sample[slot][port] = column_cells[port] <= 0;
      empty_at_sample.delete(slot - 2);
      expected_drained.delete(slot - 2);
    endfunction

    // Headers of slot t: the left bits after them, the drained bits of t,
    // and then the cells that slot t queues
    function void plane_headers(int slot);
      bit all_left = 1;
      int arrivals[NUM_PORTS];
      for (int row = 0; row < NUM_INPUTS; row++) begin
        logic valid = env.vif.hdr_valid[row];
        cell_header_t header = env.vif.hdr[row];
        if (slot >= marker_from[row] && !is_marker(valid, header))
          tb_error($sformatf("input %0d sends header %h (valid %b) in slot %0d, after its switch-over in slot %0d", row,
                             header, valid, slot, marker_from[row]));
        if (is_marker(valid, header)) markers_seen++;
        if (valid !== 1'b1) left[row] = 0;
        else if (header_crc_good(header)) left[row] = is_marker(valid, header);
        if (env.cfg.port_enable[row] && !left[row]) all_left = 0;
        if (valid === 1'b1 && !is_marker(valid, header)) begin
          int hits = 0;
          for (int index = 0; index < NUM_OUTPUTS; index++)
            if (header.bitmap[index]) begin
              arrivals[int'(header.group) * NUM_OUTPUTS + index]++;
              hits++;
            end
          if (header.cell_type != CELL_UNICAST || hits != 1)
            tb_error($sformatf("input %0d sends header %h, where only unicast cells go", row, header));
          cells_seen++;
        end
      end
      if (!empty_at_sample.exists(slot))
        tb_error($sformatf("columns at the sample of slot %0d not known", slot));
      expected_drained[slot] = all_left ? empty_at_sample[slot] : '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (slot >= check_from && expected_drained[slot][port] && drained_slot[port] < 0) drained_slot[port] = slot;
        column_cells[port] += arrivals[port];
      end
    endfunction

    // Before the switch-over no input has left and the interrupt bit has
    // not risen since reset; after it every input has left and every
    // output is drained
    task plane_registers(bit after);
      logic [63:0] inputs = (64'd1 << NUM_INPUTS) - 1;
      logic [31:0] outputs = (32'd1 << NUM_OUTPUTS) - 1;
      logic [31:0] data;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.read(group, REG_PLANE_LEFT_LO, data);
        if (data !== (after ? inputs[31:0] : 32'd0))
          tb_error($sformatf("instance %0d PLANE_LEFT_LO reads %h %s the switch-over", group, data,
                             after ? "after" : "before"));
        env.apb.read(group, REG_PLANE_LEFT_HI, data);
        if (data !== (after ? inputs[63:32] : 32'd0))
          tb_error($sformatf("instance %0d PLANE_LEFT_HI reads %h %s the switch-over", group, data,
                             after ? "after" : "before"));
        env.apb.read(group, REG_PLANE_DRAINED, data);
        if (data !== (after ? outputs : 32'd0))
          tb_error($sformatf("instance %0d PLANE_DRAINED reads %h %s the switch-over", group, data,
                             after ? "after" : "before"));
        env.apb.read(group, REG_IRQ_STATUS, data);
        if (data[IRQ_PLANE_DRAINED] !== after)
          tb_error($sformatf("instance %0d IRQ_STATUS reads %h %s the switch-over", group, data,
                             after ? "after" : "before"));
      end
    endtask

    function bit plane_all_seen();
      for (int port = 0; port < NUM_PORTS; port++) if (drained_seen[port] < 0) return 0;
      return 1;
    endfunction

    // Every port in port mode at 90% bursty load, then the inputs switch
    // away one by one over plane_spread slots
    task test_plane_switch();
      int first_quiet = NEVER;
      int last_marker = 0;
      int matched = 0;
      int expected_low = NEVER;
      int expected_high = 0;
      string differences = "";
      set_modes("port");
      set_delays(2, 64);
      drain_timeout = 8000;
      fork
        watch_plane();
      join_none
      bring_up();

      check_from = env.slot + 1;
      plane_registers(0);
      start_ppm = burst_start_ppm(load_ppm);
      bursting = 1;
      env.wait_slots(warm_slots);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        quiet_from[row] = env.slot + 2 + rng.below(plane_spread);
        marker_from[row] = quiet_from[row] + env.cfg.header_delay[row];
        env.ingress[row].set_standby(quiet_from[row]);
        if (quiet_from[row] < first_quiet) first_quiet = quiet_from[row];
        if (marker_from[row] > last_marker) last_marker = marker_from[row];
      end
      tb_info($sformatf("inputs stop sending from slot %0d on, the last marker run starts in slot %0d", first_quiet,
                        last_marker));
      while (env.slot < last_marker + 2 || (!plane_all_seen() && env.slot < last_marker + plane_wait))
        env.wait_slots(1);
      env.wait_slots(plane_hold);
      bursting = 0;

      for (int port = 0; port < NUM_PORTS; port++) begin
        int difference = drained_seen[port] - (drained_slot[port] + 1);
        if (drained_slot[port] < 0) begin
          tb_error($sformatf("output %0d: its column never drained in the test's tracking", port));
          continue;
        end
        if (drained_slot[port] < expected_low) expected_low = drained_slot[port];
        if (drained_slot[port] > expected_high) expected_high = drained_slot[port];
        if (drained_seen[port] < 0) begin
          tb_error($sformatf("output %0d: no drained bit, expected in the idle header of slot %0d", port,
                             drained_slot[port] + 1));
          differences = {differences, $sformatf(" %0d:none", port)};
        end else if (difference != 0) begin
          tb_error($sformatf("output %0d: drained bit first in slot %0d, expected in slot %0d", port,
                             drained_seen[port], drained_slot[port] + 1));
          differences = {differences, $sformatf(" %0d:%0d", port, difference)};
        end else begin
          matched++;
        end
      end
      figure($sformatf("plane switch-over at load %.1f%%, inputs switching from slot %0d to %0d: drained bit in the idle header of slot t + 1 on %0d of %0d outputs (target every output, difference 0)",
                       load_ppm / 10000.0, first_quiet, last_marker, matched, NUM_PORTS));
      figure($sformatf("difference of the first drained bit to t + 1 per output (output:slots): %s",
                       matched == NUM_PORTS ? "0 on every output" : differences));
      figure($sformatf("t from slot %0d to %0d, %0d to %0d slots after the last input switched; %0d cells tracked through the columns, %0d markers seen",
                       expected_low, expected_high, expected_low - last_marker, expected_high - last_marker,
                       cells_seen, markers_seen));
      plane_registers(1);
      for (int port = 0; port < NUM_PORTS; port++)
        if (drained_wrong[port] > 0)
          tb_error($sformatf("output %0d: drained bit wrong in %0d slots", port, drained_wrong[port]));
    endtask
  endclass
endpackage
