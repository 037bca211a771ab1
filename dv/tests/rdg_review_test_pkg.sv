// Chip-level tests of the design review cases, chosen by +test=NAME

package rdg_review_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;
  import rdg_chip_test_pkg::*;

  class rdg_review_test extends rdg_chip_test;
    int busy_ports[$];
    bit check_share;
    string figures[$];

    // A random stream of its own, so that the cases keep their draws
    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      rng = new(seed * 11 + 5);
    endfunction

    // Setup helpers
    function void set_delay(int row, int header_delay, int credit_delay);
      env.cfg.header_delay[row] = header_delay;
      env.cfg.credit_delay[row] = credit_delay;
    endfunction

    function void set_modes(string how);
      if (how == "alternate")
        for (int port = 0; port < NUM_PORTS; port++) plan.subport_mode[port] = port % 2;
      else super.set_modes(how);
    endfunction

    function void flow(int row, int port, int subport, int cls);
      env.ingress[row].source = SOURCE_PERMUTATION;
      env.ingress[row].load_ppm = 1000000;
      env.ingress[row].dest_port = port;
      env.ingress[row].dest_subport = subport;
      env.ingress[row].class_low = cls;
      env.ingress[row].class_high = cls;
    endfunction

    // Every input to a port of another instance
    function void set_cross_permutation();
      int order[NUM_PORTS];
      bit crossing;
      for (int port = 0; port < NUM_PORTS; port++) order[port] = port;
      do begin
        for (int index = NUM_PORTS - 1; index > 0; index--) begin
          int other = rng.below(index + 1);
          int keep = order[index];
          order[index] = order[other];
          order[other] = keep;
        end
        crossing = 1;
        for (int row = 0; row < NUM_INPUTS; row++)
          if (order[row] / NUM_OUTPUTS == row / NUM_OUTPUTS) crossing = 0;
      end while (!crossing);
      for (int row = 0; row < NUM_INPUTS; row++) flow(row, order[row], 0, 1);
    endfunction

    function void measure_window(int start_delay, int length);
      env.model.busy_start = env.slot + start_delay;
      env.model.busy_end = env.slot + start_delay + length;
    endfunction

    function void figure(string text);
      figures.push_back(text);
    endfunction

    task read_counter(int group, int index, output int value);
      logic [31:0] data;
      env.apb.read(group, REG_COUNTERS + 4 * index, data);
      value = data;
    endtask

    // The test steps on rising edges, so it never races the pin loop, which
    // works on falling edges.
    task wait_phase(int wanted);
      do @(posedge env.vif.clk); while (env.phase != wanted);
    endtask

    // Figures of the case in place of the chip tests' measurement, which
    // takes every enabled port as busy
    function void measure();
      measure_busy();
      if (check_share) measure_share();
      foreach (figures[index]) $display("FIGURE %s: %s", name, figures[index]);
    endfunction

    function void measure_busy();
      rdg_ref_model model = env.model;
      int window = model.busy_end - model.busy_start;
      int worst = 1 << 30;
      int worst_port = -1;
      if (busy_ports.size() == 0 || model.busy_start < 0) return;
      foreach (busy_ports[index]) begin
        if (model.busy_slots[busy_ports[index]] < worst) begin
          worst = model.busy_slots[busy_ports[index]];
          worst_port = busy_ports[index];
        end
      end
      figure($sformatf("busy after warm-up: least busy port %0d at %.3f%% of %0d slots (%0d ports measured, target %.2f%%)",
                       worst_port, 100.0 * worst / window, window, busy_ports.size(), busy_target_ppm / 10000.0));
      if (longint'(worst) * 1000000 < longint'(busy_target_ppm) * window)
        tb_error($sformatf("port %0d busy in %0d of %0d slots, below the target of %.2f%%", worst_port, worst, window,
                           busy_target_ppm / 10000.0));
    endfunction

    function void measure_share();
      rdg_ref_model model = env.model;
      if (model.share_count == 0) begin
        tb_error("core share of the credit loop not measured");
        return;
      end
      figure($sformatf("core share of the credit loop: min %0d, max %0d slots over %0d credits (specified 2)",
                       model.share_min, model.share_max, model.share_count));
      if (model.share_min != 2 || model.share_max != 2)
        tb_error($sformatf("core share of the credit loop %0d to %0d slots, specified 2", model.share_min, model.share_max));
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
        "review_one_cell_queue": test_one_cell_queue();
        "review_rotation": test_rotation(1);
        "review_rotation_one": test_rotation(0);
        "review_mc_disabled_only": test_mc_disabled_only();
        "review_mixed_areas": test_mixed_areas();
        "review_perm_rtt2": test_cross_permutation(2);
        "review_perm_rtt32": test_cross_permutation(32);
        "review_lost_update": test_lost_update();
        "review_egress_loop2": test_egress_loop(2);
        "review_egress_loop64": test_egress_loop(64);
        "review_first_strobe": test_first_strobe();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish();
    endtask

    // One unicast queue fed one cell per slot and drained every slot, so it
    // holds one cell at every decision and a second pick of that cell shows
    // as a repeated location or an extra credit. The limit is one above the
    // round trip of 2, because a refresh turn holds a credit back one slot.
    task test_one_cell_queue();
      int row = 3;
      int port = 9;
      int window = 2500;
      int domain;
      set_modes("port");
      for (int index = 0; index < NUM_INPUTS; index++) set_delay(index, 0, 0);
      plan.uc_limit[port] = 3;
      busy_ports.push_back(port);
      busy_target_ppm = 1000000;
      bring_up();

      domain = env.cfg.uc_domain_of(port, 0);
      flow(row, port, 0, 2);
      measure_window(20, window);
      fork
        traffic(window + 22);
        watch_one_queue(row, port, domain, window + 22);
      join
    endtask

    task watch_one_queue(int row, int port, int domain, int slots);
      int group = port / NUM_OUTPUTS;
      int stop = env.slot + slots;
      int limit = env.cfg.domain_limit(row, domain);
      int last_slot = -10;
      int last_addr = -1;
      int stores = 0;
      int retrieves = 0;
      int repeats = 0;
      int most_queued = 0;
      int most_credit = 0;
      while (env.slot < stop) begin
        wait_phase(PH_STORE);
        if (env.vif.store_cmd[group * NUM_INPUTS + row].valid === 1'b1) stores++;
        wait_phase(PH_EGRESS);
        if (env.vif.retrieve_cmd[port].valid === 1'b1) begin
          int addr = env.vif.retrieve_cmd[port].addr;
          retrieves++;
          if (last_slot == env.slot - 1 && addr == last_addr) begin
            repeats++;
            tb_error($sformatf("port %0d retrieved location %0d in two slots in a row", port, addr));
          end
          last_slot = env.slot;
          last_addr = addr;
        end
        if (stores - retrieves > most_queued) most_queued = stores - retrieves;
        if (env.ingress[row].credit[domain] > most_credit) most_credit = env.ingress[row].credit[domain];
        if (env.ingress[row].credit[domain] > limit)
          tb_error($sformatf("input %0d holds %0d credits of domain %0d, limit %0d", row,
                             env.ingress[row].credit[domain], domain, limit));
      end
      figure($sformatf("%0d stores, %0d retrieves, %0d locations retrieved twice, at most %0d locations live, at most %0d of %0d credits held",
                       stores, retrieves, repeats, most_queued, most_credit, limit));
    endtask

    // One output in sub-port mode with SP0 and SP1 loaded, or one sub-port
    task test_rotation(bit two_subports);
      int port = 10;
      int window = 2500;
      int served[NUM_SUBPORTS];
      int subport_of[NUM_INPUTS];
      set_modes("port");
      plan.subport_mode[port] = 1;
      set_delays(2, 8);
      plan.uc_limit[port] = XP_DEPTH / NUM_SUBPORTS;
      busy_ports.push_back(port);
      busy_target_ppm = 995000;
      bring_up();

      for (int row = 0; row < 4; row++) begin
        subport_of[row] = two_subports ? row / 2 : 2;
        flow(row, port, subport_of[row], row);
      end
      measure_window(200, window);
      traffic(window + 202);
      for (int row = 0; row < 4; row++) served[subport_of[row]] += env.model.window_departures[port][row];
      figure($sformatf("port %0d departures by sub-port after warm-up: SP0 %0d, SP1 %0d, SP2 %0d, SP3 %0d",
                       port, served[0], served[1], served[2], served[3]));
    endtask

    // Multicast headers of one input whose only bit is a disabled output, in
    // the slots of valid multicast headers from other inputs
    task test_mc_disabled_only();
      int row = 2;
      int group = 1;
      int dead_output = 2;
      int dead_port = group * NUM_OUTPUTS + dead_output;
      int limit = 2;
      int count = 3 * limit + 1;
      int domain = MC_DOMAIN_BASE + group;
      int others[$];
      rdg_cell later[$];
      int value;
      int shared = 0;
      int seen = 0;
      logic [BITMAP_W-1:0] dead_bitmap = '0;
      dead_bitmap[dead_output] = 1'b1;
      enables[dead_port] = 1'b0;
      set_modes("port");
      for (int index = 0; index < NUM_INPUTS; index++) set_delay(index, 0, 0);
      for (int index = 0; index < NUM_INPUTS; index++) begin
        if (index == row || index == dead_port) continue;
        others.push_back(index);
        plan.mc_area[group][index] = 8;
        plan.mc_limit[group][index] = 8;
      end
      plan.mc_area[group][row] = 4;
      plan.mc_limit[group][row] = limit;
      bring_up();

      fork
        begin
          foreach (others[position]) begin
            repeat (12) begin
              logic [BITMAP_W-1:0] bitmap = '0;
              bitmap[NUM_OUTPUTS-1:0] = NUM_OUTPUTS'(rng.range(1, (1 << NUM_OUTPUTS) - 1));
              if (bitmap == dead_bitmap) bitmap[0] = 1'b1;
              env.ingress[others[position]].enqueue(env.ingress[others[position]].make_multicast(group, bitmap, 1));
            end
          end
          repeat (count) env.ingress[row].enqueue(env.ingress[row].make_multicast(group, dead_bitmap, 1));
          env.wait_slots(120);
        end
        watch_shared_slots(row, group, dead_bitmap, 110, shared, seen);
      join

      if (!env.ingress[row].idle())
        tb_error($sformatf("input %0d still holds %0d multicast headers with no credit", row, env.ingress[row].queued));
      if (env.ingress[row].credit[domain] != limit)
        tb_error($sformatf("input %0d holds %0d multicast credits after the empty fan-outs, limit %0d",
                           row, env.ingress[row].credit[domain], limit));
      read_counter(group, CNT_MC_EMPTY, value);
      figure($sformatf("%0d headers with only disabled output %0d sent at limit %0d, %0d of them in a slot with valid multicast headers; CNT_MC_EMPTY %0d, credits back %0d of %0d",
                       seen, dead_output, limit, shared, value, env.ingress[row].credit[domain], limit));
      if (seen != count) tb_error($sformatf("%0d headers with an empty filtered fan-out seen on the pins, %0d sent", seen, count));
      if (shared == 0) tb_error("no header with an empty filtered fan-out met a valid multicast header in its slot");
      if (value != count) tb_error($sformatf("CNT_MC_EMPTY of instance %0d reads %0d, expected %0d", group, value, count));

      // later valid multicasts of the row, again beside the other inputs
      foreach (others[position])
        repeat (4) env.ingress[others[position]].enqueue(env.ingress[others[position]].make_multicast(group, 16'h000B, 2));
      repeat (3 * limit) begin
        rdg_cell item = env.ingress[row].make_multicast(group, 16'h0003, 2);
        later.push_back(item);
        env.ingress[row].enqueue(item);
      end
      env.wait_drained(drain_timeout);
      begin
        int delivered = 0;
        foreach (later[position]) begin
          if (later[position].accepted && later[position].pending == '0) delivered++;
          else tb_error($sformatf("%s not accepted or not delivered", later[position].describe()));
        end
        figure($sformatf("later valid multicasts of input %0d: %0d of %0d accepted and delivered", row, delivered, later.size()));
      end
    endtask

    task watch_shared_slots(int row, int group, logic [BITMAP_W-1:0] dead_bitmap, int slots, inout int shared, inout int seen);
      int stop = env.slot + slots;
      logic [NUM_OUTPUTS-1:0] live_outputs;
      for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++)
        live_outputs[output_index] = enables[group * NUM_OUTPUTS + output_index];
      while (env.slot < stop) begin
        cell_header_t header;
        wait_phase(PH_HEADER);
        header = env.vif.hdr[row];
        if (env.vif.hdr_valid[row] === 1'b1 && header.cell_type == CELL_MULTICAST && header.group == group &&
            header.bitmap == dead_bitmap) begin
          bit valid_beside = 0;
          seen++;
          for (int other = 0; other < NUM_INPUTS; other++) begin
            cell_header_t beside = env.vif.hdr[other];
            if (other == row || env.vif.hdr_valid[other] !== 1'b1) continue;
            if (beside.cell_type == CELL_MULTICAST && beside.group == group &&
                (beside.bitmap[NUM_OUTPUTS-1:0] & live_outputs) != 0) valid_beside = 1;
          end
          if (valid_beside) shared++;
        end
      end
    endtask

    // Rows with multicast areas 0 and MC_AREA_MAX, each output's unicast limit
    // at the largest area. The egress drains a quarter of the slots, so that
    // every crosspoint fills to its limit under saturated inputs.
    task test_mixed_areas();
      int window = 2000;
      int peak[4];
      int limit_of[4];
      int at_limit[4];
      int crosspoints[4];
      int occupancy[NUM_INPUTS][NUM_PORTS];
      int violations = 0;
      set_modes("alternate");
      set_delays(2, 16);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = (row % 2) ? MC_AREA_MAX : 0;
          plan.mc_limit[group][row] = MC_AREA_MAX;
        end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = plan_area(port);
        for (int area = 0; area < NUM_AREAS; area++) begin
          plan.eg_limit[port][area] = 4;
          env.cfg.drain_ppm[port][area] = 250000;
        end
      end
      drain_timeout = 12000;
      bring_up();

      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].source = SOURCE_SATURATE;
        env.ingress[row].dest_mask = '1;
        env.ingress[row].dest_subport = row % NUM_SUBPORTS;
        env.ingress[row].class_low = 0;
        env.ingress[row].class_high = 0;
      end
      env.sources_on = 1;
      repeat (window) begin
        env.wait_slots(1);
        for (int row = 0; row < NUM_INPUTS; row++)
          for (int port = 0; port < NUM_PORTS; port++) begin
            int subport = plan.subport_mode[port] ? row % NUM_SUBPORTS : 0;
            int value = env.model.uc_occ[env.model.xp_index(port, row)][subport];
            if (value > occupancy[row][port]) occupancy[row][port] = value;
          end
      end
      env.sources_on = 0;
      for (int port = 0; port < NUM_PORTS; port++)
        for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[port][area] = 1000000;

      // by output mode and the multicast area of the row
      for (int row = 0; row < NUM_INPUTS; row++)
        for (int port = 0; port < NUM_PORTS; port++) begin
          int kind = 2 * plan.subport_mode[port] + row % 2;
          int limit = env.cfg.domain_limit(row, env.cfg.uc_domain_of(port, row % NUM_SUBPORTS));
          limit_of[kind] = limit;
          crosspoints[kind]++;
          if (occupancy[row][port] > peak[kind]) peak[kind] = occupancy[row][port];
          if (occupancy[row][port] == limit) at_limit[kind]++;
        end
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int value;
        read_counter(group, CNT_VIOLATION, value);
        violations += value;
      end
      for (int kind = 0; kind < 4; kind++) begin
        figure($sformatf("%s mode, MC_AREA %0d: peak occupancy %0d, limit %0d, %0d of %0d crosspoints filled to the limit",
                         kind >= 2 ? "sub-port" : "port", kind % 2 ? MC_AREA_MAX : 0, peak[kind], limit_of[kind],
                         at_limit[kind], crosspoints[kind]));
        if (at_limit[kind] == 0) tb_error("no crosspoint of this kind filled to its limit, so the area edge was not reached");
      end
      figure($sformatf("CNT_VIOLATION summed over the four instances: %0d", violations));
      if (violations != 0) tb_error($sformatf("%0d credit violations under compliant traffic", violations));
    endtask

    // Each input to a port of another instance, credit limit equal to the
    // round trip. Refresh turns are set apart from the window, because each one
    // holds a credit back one slot.
    task test_cross_permutation(int round_trip);
      int window = 3000;
      set_modes("port");
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int header_delay = rng.range(0, round_trip - 2);
        set_delay(row, header_delay, round_trip - 2 - header_delay);
      end
      set_cross_permutation();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int port = env.ingress[row].dest_port;
        plan.uc_limit[port] = round_trip;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 255;
        busy_ports.push_back(port);
      end
      for (int group = 0; group < NUM_GROUPS; group++) plan.refresh_period[group] = 65535;
      busy_target_ppm = 995000;
      check_share = 1;
      bring_up();

      for (int row = 0; row < NUM_INPUTS; row++) begin
        int port = env.ingress[row].dest_port;
        int limit = env.cfg.domain_limit(row, env.cfg.uc_domain_of(port, 0));
        if (limit != round_trip)
          tb_error($sformatf("input %0d to port %0d: credit limit %0d cannot match the round trip %0d, because the area holds %0d",
                             row, port, limit, round_trip, env.cfg.uc_area(port, row)));
      end
      figure($sformatf("every input to a port of another instance, round trip %0d, credit limit %0d", round_trip,
                       env.cfg.domain_limit(0, env.cfg.uc_domain_of(env.ingress[0].dest_port, 0))));
      measure_window(100 + round_trip, window);
      traffic(window + 102 + round_trip);
    endtask

    // Input p keeps one domain changing every slot while the update that
    // carries the credit of a second domain at limit 1 is lost once on the
    // link. Only refresh turns can heal it.
    task test_lost_update();
      int row = 5;
      int steady_port = 9;
      int starved_port = 14;
      int period = 8;
      int starved_domain;
      int lost_slot = -1;
      int healed_slot = -1;
      int steady_served = 0;
      int stop;
      set_modes("port");
      for (int index = 0; index < NUM_INPUTS; index++) set_delay(index, 0, 0);
      // one slot on the credit line, so that the update can be taken off it
      set_delay(row, 0, 1);
      plan.uc_limit[steady_port] = 6;
      plan.uc_limit[starved_port] = 1;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        plan.refresh_period[group] = period;
        plan.drain_time[group] = 64 + 4 * NUM_DOMAINS;
      end
      bring_up();

      starved_domain = env.cfg.uc_domain_of(starved_port, 0);
      flow(row, steady_port, 0, 1);
      env.ingress[row].queue_cap = 400;
      stop = env.slot + 3000;
      fork
        traffic(3000);
        while (env.slot < stop - 12) begin
          env.ingress[row].enqueue_unicast(starved_port, 0, 0);
          env.wait_slots(12);
        end
        lose_update(row, starved_domain, 400, stop, lost_slot, healed_slot, steady_port, steady_served);
      join

      if (lost_slot < 0) begin
        tb_error("no update of the starved domain was taken off the link");
      end else if (healed_slot < 0) begin
        tb_error($sformatf("domain %0d of input %0d not healed %0d slots after its lost update", starved_domain, row, stop - lost_slot));
      end else begin
        int starved = healed_slot - lost_slot;
        figure($sformatf("update of domain %0d in the egress header of slot %0d lost, healed in slot %0d: %0d slots, bound %0d (NUM_DOMAINS * REFRESH_PERIOD)",
                         starved_domain, lost_slot, healed_slot, starved, NUM_DOMAINS * period));
        figure($sformatf("steady flow to port %0d delivered %0d cells in the %0d slots of the starvation", steady_port,
                         steady_served, starved));
        if (starved > NUM_DOMAINS * period)
          tb_error($sformatf("lost update healed after %0d slots, bound %0d", starved, NUM_DOMAINS * period));
        if (steady_served < starved - 1)
          tb_error($sformatf("steady flow departed in only %0d of %0d slots while the other domain starved", steady_served, starved));
      end
    endtask

    task lose_update(int row, int domain, int delay, int stop, inout int lost_slot, inout int healed_slot,
                     input int steady_port, inout int steady_served);
      rdg_ingress_model link = env.ingress[row];
      int stale_total;
      int start_served;
      env.wait_slots(delay);
      while (env.slot < stop && lost_slot < 0) begin
        wait_phase(PH_HEADER);
        for (int position = 0; position < link.credit_line.size(); position++) begin
          egress_header_t header = link.credit_line[position].word;
          if (!header_crc_good(link.credit_line[position].word) || header.update.revoke) continue;
          if (int'(header.update.domain) != domain || int'(header.update.total) == link.last_total[domain]) continue;
          lost_slot = env.slot;
          stale_total = link.last_total[domain];
          tb_info($sformatf("update of domain %0d with total %0d taken off the link of input %0d (credits %0d)",
                            domain, header.update.total, row, link.credit[domain]));
          link.credit_line.delete(position);
          break;
        end
      end
      start_served = env.model.delivered_port[steady_port];
      while (env.slot < stop && healed_slot < 0) begin
        wait_phase(PH_HEADER);
        if (link.last_total[domain] != stale_total) begin
          healed_slot = env.slot;
          steady_served = env.model.delivered_port[steady_port] - start_served;
          tb_info($sformatf("domain %0d of input %0d healed to total %0d, credits %0d", domain, row,
                            link.last_total[domain], link.credit[domain]));
        end
      end
    endtask

    // A permutation in port mode whose egress credit limit equals the egress
    // loop. Each report is held on the header channel for the rest of the
    // loop, which leaves the ingress round trip short.
    task test_egress_loop(int loop);
      int window = 3000;
      int header_delay = loop > 2 ? 1 : 0;
      int extra = loop - 2 - header_delay;
      int order[NUM_PORTS];
      set_modes("port");
      for (int row = 0; row < NUM_INPUTS; row++) set_delay(row, header_delay, 0);
      for (int port = 0; port < NUM_PORTS; port++) order[port] = port;
      for (int index = NUM_PORTS - 1; index > 0; index--) begin
        int other = rng.below(index + 1);
        int keep = order[index];
        order[index] = order[other];
        order[other] = keep;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = XP_DEPTH;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = loop;
        busy_ports.push_back(port);
      end
      busy_target_ppm = 995000;
      if (extra > 0)
        fork
          delay_reports(extra);
        join_none
      bring_up();

      for (int row = 0; row < NUM_INPUTS; row++) flow(row, order[row], 0, 1);
      figure($sformatf("egress loop %0d slots (header channel %0d plus %0d held, credit line 0), egress limit %0d, ingress round trip %0d",
                       loop, header_delay, extra, loop, env.cfg.round_trip(0)));
      measure_window(100 + loop, window);
      traffic(window + 102 + loop);
    endtask

    // Holds each new report another extra slots on its header channel; the
    // channel repeats its last field meanwhile, which moves no total
    task delay_reports(int extra);
      forever begin
        wait_phase(PH_HEADER);
        for (int port = 0; port < NUM_PORTS; port++) begin
          int last = env.egress[port].field_line.size() - 1;
          if (last >= 0 && env.egress[port].field_line[last].due == env.slot + env.cfg.header_delay[port])
            env.egress[port].field_line[last].due += extra;
        end
      end
    endtask

    // The first strobe after reset at each phase of the free-running
    // counter, then one strobe out of phase
    task test_first_strobe();
      int slot_phase[NUM_GROUPS];
      set_modes("random");
      set_delays(2, 8);
      bring_up();

      for (int phase = 0; phase < SLOT_CYCLES; phase++) begin
        int release_cycle;
        logic [31:0] data;
        int found = 0;
        env.first_strobe_phase = phase;
        @(posedge env.vif.clk);
        env.reset_assert_cycle = env.cycle + 1;
        release_cycle = env.cycle + 6 + rng.below(SLOT_CYCLES);
        env.reset_release_cycle = release_cycle;

        // unaligned up to the phase 0 eight clocks after the strobe
        do @(posedge env.vif.clk); while (env.cycle < release_cycle + phase + SLOT_CYCLES - 1);
        if (env.model.aligned_slot != env.slot + 1)
          tb_error($sformatf("the strobe %0d clocks after the reset released in cycle %0d aligns slot %0d, expected %0d",
                             phase, release_cycle, env.model.aligned_slot, env.slot + 1));
        @(posedge env.vif.clk);
        if (env.phase != 0 || env.slot != env.model.aligned_slot)
          tb_error($sformatf("cycle %0d, eight clocks after the first strobe, is phase %0d of slot %0d", env.cycle,
                             env.phase, env.slot));

        env.regs.wait_init_done();
        for (int group = 0; group < NUM_GROUPS; group++) begin
          int value;
          read_counter(group, CNT_SLOT_PHASE, value);
          env.apb.read(group, REG_IRQ_STATUS, data);
          found += value;
          if (value != 0 || data[IRQ_SLOT_PHASE])
            tb_error($sformatf("instance %0d: first strobe %0d clocks after reset gave CNT_SLOT_PHASE %0d, IRQ_STATUS %h",
                               group, phase, value, data));
          env.apb.read(group, REG_STATUS, data);
          if (!data[1]) tb_error($sformatf("instance %0d: STATUS.ALIGNED low after the first strobe", group));
        end
        figure($sformatf("first strobe %0d clocks after the reset release: CNT_SLOT_PHASE summed over the instances %0d",
                         phase, found));

        env.regs.program_plan(plan);
        env.regs.set_port_enable(enables);
        env.wait_granted(plan.drain_time[0] + 8 * NUM_DOMAINS + 200);
        for (int row = 0; row < NUM_INPUTS; row++) begin
          env.ingress[row].source = SOURCE_UNIFORM;
          env.ingress[row].load_ppm = 500000;
          env.ingress[row].class_low = 0;
          env.ingress[row].class_high = 3;
        end
        traffic(150);
        env.wait_drained(drain_timeout);
      end
      env.first_strobe_phase = -1;

      // a later strobe out of phase counts once
      @(posedge env.vif.clk);
      env.strobe_pulse(env.next_cycle_in_phase(4));
      env.wait_slots(40);
      for (int group = 0; group < NUM_GROUPS; group++) read_counter(group, CNT_SLOT_PHASE, slot_phase[group]);
      figure($sformatf("strobe out of phase later: CNT_SLOT_PHASE %0d %0d %0d %0d", slot_phase[0], slot_phase[1],
                       slot_phase[2], slot_phase[3]));
      for (int group = 0; group < NUM_GROUPS; group++)
        if (slot_phase[group] != 1)
          tb_error($sformatf("instance %0d counts %0d strobes out of phase, expected 1", group, slot_phase[group]));
      traffic(600);
    endtask
  endclass
endpackage
