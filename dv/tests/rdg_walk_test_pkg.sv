// Chip-level tests of the enable walk's timing, chosen by +test=NAME

package rdg_walk_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  // A PORT_EN_LO write of one instance that sets the given ports, with its
  // access phase in a chosen clock
  typedef struct {
    int group;
    bit [NUM_PORTS-1:0] ports;
    int slot;
    int phase;
  } enable_write_t;

  // An enable as it reaches the grant walker
  typedef struct {
    int slot;
    int phase;
    bit [NUM_PORTS-1:0] ports;
  } walk_arrival_t;

  class rdg_walk_test extends rdg_drain_test_pkg::rdg_drain_test;
    int slot_clocks = SLOT_CYCLES;
    // a disable freezes the 68 domains of an input in all four instances,
    // so W = 137, and the round trips stay at 8 or below
    int disable_drain_time = 150;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
    endfunction

    // The walk by the rule of the interface specification (Revoke and
    // grant, Order of the grants and The enable walk), written apart from
    // the reference model, for rounds in which no drain runs
    function walk_arrival_t arrival_of(enable_write_t write);
      walk_arrival_t item;
      int clock = write.slot * slot_clocks + write.phase + 2;
      item.slot = clock / slot_clocks;
      item.phase = clock % slot_clocks;
      item.ports = write.ports;
      return item;
    endfunction

    function bit live_in(int group, bit [NUM_PORTS-1:0] enables, int row, int domain);
      int port = domain / NUM_SUBPORTS;
      if (!enables[row]) return 0;
      if (domain >= MC_DOMAIN_BASE) return env.cfg.mc_area[group][row] != 0;
      return enables[port] && (env.cfg.subport_mode[port] || domain % NUM_SUBPORTS == 0);
    endfunction

    // The first domain in domain order that was not live under old_enables
    // and has had no grant since
    function bit first_new(int group, bit [NUM_PORTS-1:0] old_enables, bit [NUM_PORTS-1:0] enables,
                           ref bit granted[NUM_INPUTS][NUM_DOMAINS], output int row, output int domain);
      for (row = 0; row < NUM_INPUTS; row++)
        for (int index = 0; index <= NUM_OUTPUTS * NUM_SUBPORTS; index++) begin
          domain = index == NUM_OUTPUTS * NUM_SUBPORTS ? MC_DOMAIN_BASE + group : group * NUM_OUTPUTS * NUM_SUBPORTS + index;
          if (live_in(group, enables, row, domain) && !live_in(group, old_enables, row, domain) && !granted[row][domain])
            return 1;
        end
      return 0;
    endfunction

    // Enable grants of one instance from first_slot on. Every domain live
    // under old_enables has had its grant, and the enable wait has run out.
    function void predict_walk(int group, bit [NUM_PORTS-1:0] old_enables, walk_arrival_t arrivals[$], int drain_time,
                               int first_slot, ref grant_turn_t grants[$]);
      bit granted[NUM_INPUTS][NUM_DOMAINS];
      bit [NUM_PORTS-1:0] enables = old_enables;
      int wait_left = 0;
      bit chosen = 0;
      int row;
      int domain;
      int last_arrival = first_slot;
      grants.delete();
      foreach (arrivals[index]) if (arrivals[index].slot > last_arrival) last_arrival = arrivals[index].slot;
      for (int slot = first_slot; slot < first_slot + 2000; slot++) begin
        bit open[SLOT_CYCLES];
        bit [NUM_PORTS-1:0] live_at_5 = enables;
        for (int phase = 0; phase < SLOT_CYCLES; phase++) begin
          bit arrives = 0;
          foreach (arrivals[index])
            if (arrivals[index].slot == slot && arrivals[index].phase == phase && (arrivals[index].ports & ~enables) != '0) begin
              enables |= arrivals[index].ports;
              arrives = 1;
            end
          open[phase] = wait_left == 0 && !arrives;
          if (arrives) wait_left = drain_time;
          else if (phase == 0 && wait_left > 0) wait_left--;
          if (phase == 5) live_at_5 = enables;
        end
        if (chosen && open[3]) begin
          grants.push_back('{slot, row, domain});
          granted[row][domain] = 1;
        end
        chosen = open[5] && first_new(group, old_enables, live_at_5, granted, row, domain);
        if (!chosen && slot > last_arrival && wait_left == 0) return;
      end
      tb_error($sformatf("instance %0d: the predicted walk from slot %0d does not end", group, first_slot));
    endfunction

    function string domain_name(int row, int domain);
      if (domain >= MC_DOMAIN_BASE) return $sformatf("(%0d, multicast %0d)", row, domain - MC_DOMAIN_BASE);
      return $sformatf("(%0d, %0d, %0d)", row, domain / NUM_SUBPORTS, domain % NUM_SUBPORTS);
    endfunction

    function string turn_name(grant_turn_t turn);
      return $sformatf("slot %0d %s", turn.slot, domain_name(turn.row, turn.domain));
    endfunction

    // The model's enable grants of one instance from first_slot on
    function void model_walk(int group, int first_slot, ref grant_turn_t grants[$]);
      grants.delete();
      foreach (env.model.drains[group].enable_log[index])
        if (env.model.drains[group].enable_log[index].slot >= first_slot) grants.push_back(env.model.drains[group].enable_log[index]);
    endfunction

    function int compare_walk(int group, int first_slot, grant_turn_t expected[$]);
      grant_turn_t seen[$];
      int wrong = 0;
      model_walk(group, first_slot, seen);
      for (int index = 0; index < expected.size() || index < seen.size(); index++) begin
        string want = index < expected.size() ? turn_name(expected[index]) : "none";
        string got = index < seen.size() ? turn_name(seen[index]) : "none";
        if (want == got) continue;
        wrong++;
        if (wrong <= 4)
          tb_error($sformatf("instance %0d: enable grant %0d of the walk from slot %0d is %s in the model, %s by the rule",
                             group, index, first_slot, got, want));
      end
      return wrong;
    endfunction

    // Each write in its clock, in the order of the clocks. A write carries
    // the instance's enables with the ports it adds.
    task run_writes(enable_write_t writes[$]);
      for (int index = 0; index < writes.size(); index++) begin
        bit [NUM_PORTS-1:0] mask = writes[index].ports;
        for (int port = 0; port < NUM_PORTS; port++) if (env.cfg.enabled_in(writes[index].group, port)) mask[port] = 1'b1;
        env.regs.set_port_enable_in(writes[index].group, mask, writes[index].slot, writes[index].phase);
      end
    endtask

    function int clock_of(enable_write_t write);
      return write.slot * slot_clocks + write.phase;
    endfunction

    // Puts a write into the ordered list, a slot later for as long as its
    // access phase comes within three clocks of another write's
    function void place(ref enable_write_t writes[$], input enable_write_t item, input bit fixed = 0);
      bit clash;
      int position = 0;
      do begin
        clash = 0;
        foreach (writes[index])
          if (clock_of(writes[index]) - clock_of(item) < 3 && clock_of(item) - clock_of(writes[index]) < 3) clash = 1;
        if (clash && fixed) tb_error($sformatf("instance %0d: the write meant for phase %0d of slot %0d meets another",
                                               item.group, item.phase, item.slot));
        if (clash) item.slot++;
      end while (clash && !fixed);
      while (position < writes.size() && clock_of(writes[position]) < clock_of(item)) position++;
      writes.insert(position, item);
    endfunction

    function void arrivals_of(int group, enable_write_t writes[$], ref walk_arrival_t arrivals[$]);
      arrivals.delete();
      foreach (writes[index]) if (writes[index].group == group) arrivals.push_back(arrival_of(writes[index]));
    endfunction

    function int last_slot_of(grant_turn_t grants[$], int otherwise);
      return grants.size() > 0 ? grants[grants.size() - 1].slot : otherwise;
    endfunction

    // DRAIN_TIME of every instance, or of one. The model takes it at the
    // arrival of an enable, one slot behind the pins, so no enable may be
    // on its way.
    task set_drain_time(int slots, int group = -1);
      for (int index = 0; index < NUM_GROUPS; index++) begin
        if (group >= 0 && index != group) continue;
        env.apb.write(index, REG_DRAIN_TIME, 32'(slots));
        env.cfg.drain_time[index] = slots;
      end
      env.wait_slots(2);
    endtask

    // Waits until the model has passed the walks and has seen every grant
    // on the egress headers
    task wait_walks(int last_slot);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      while (env.slot < last_slot + 3) env.wait_slots(1);
    endtask

    // Tests
    task run(string name);
      begin_test(name);
      case (name)
        "drain_enable_phase6_dt1": test_phase6(1);
        "drain_enable_phase6_dt0": test_phase6(0);
        "drain_enable_timing": test_timing();
        default: $fatal(1, "unknown test %s", name);
      endcase
      settle();
      finish();
    endtask

    // The case of the defect report at the chip-test size, in every
    // instance at once. Local output 3 of each instance is enabled at the
    // bring-up and outputs 1 and 2 then, so that the walk goes through rows
    // of three or four domains. While it is inside row r, the enable of
    // local output 0 arrives in phase 6: the choice made at phase 5 goes out
    // in the next slot, and the slot after grants (0, local output 0, 0),
    // the first of the new domains, and not (r, local output 0, 0).
    task test_phase6(int drain_time);
      bit [NUM_PORTS-1:0] base = '0;
      bit [NUM_PORTS-1:0] first = '0;
      bit [NUM_PORTS-1:0] second = '0;
      enable_write_t writes[$];
      grant_turn_t walk[NUM_GROUPS][$];
      grant_turn_t targets[NUM_GROUPS];
      int late_before[NUM_GROUPS];
      int start;
      int last_slot = 0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        base[group * NUM_OUTPUTS + 3] = 1'b1;
        first[group * NUM_OUTPUTS + 1] = 1'b1;
        first[group * NUM_OUTPUTS + 2] = 1'b1;
        second[group * NUM_OUTPUTS] = 1'b1;
        plan.drain_time[group] = 8;
      end
      set_modes("port");
      set_delays(2, 8);
      mixed_multicast(2, 2);
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 3;
      enables = base;
      bring_up();
      set_drain_time(drain_time);
      set_sources(SOURCE_UNIFORM, 300000, 0, 3);
      env.sources_on = 1;
      env.wait_slots(100);

      // the first enable reaches instance g in phase 4 of slot start + g
      start = env.slot + 3;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        enable_write_t item = '{group, first, start + group, 2};
        walk_arrival_t arrivals[$];
        place(writes, item, 1);
        arrivals.push_back(arrival_of(item));
        predict_walk(group, base, arrivals, drain_time, start, walk[group]);
      end

      // the second one in phase 6 of the slot whose choice is a domain
      // inside a row, some way into the walk
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int pick = -1;
        for (int index = 8; index < walk[group].size() && pick < 0; index++)
          if (walk[group][index].row == walk[group][index - 1].row) pick = index;
        if (pick < 0) begin
          tb_error($sformatf("instance %0d: no grant inside a row in the predicted walk", group));
          continue;
        end
        targets[group] = walk[group][pick];
        place(writes, '{group, second, targets[group].slot - 1, 4}, 1);
        late_before[group] = env.model.drains[group].late_enable_grants;
      end
      run_writes(writes);

      for (int group = 0; group < NUM_GROUPS; group++) begin
        walk_arrival_t arrivals[$];
        arrivals_of(group, writes, arrivals);
        predict_walk(group, base, arrivals, drain_time, start, walk[group]);
        if (last_slot_of(walk[group], start) > last_slot) last_slot = last_slot_of(walk[group], start);
      end
      wait_walks(last_slot);

      for (int group = 0; group < NUM_GROUPS; group++) begin
        grant_turn_t seen[$];
        int late = env.model.drains[group].late_enable_grants - late_before[group];
        int next_domain = group * NUM_OUTPUTS * NUM_SUBPORTS;
        bit target_seen = 0;
        bit next_seen = 0;
        void'(compare_walk(group, start, walk[group]));
        model_walk(group, start, seen);
        foreach (seen[index]) begin
          if (seen[index].slot == targets[group].slot)
            target_seen = seen[index].row == targets[group].row && seen[index].domain == targets[group].domain;
          if (seen[index].slot == targets[group].slot + 1) next_seen = seen[index].row == 0 && seen[index].domain == next_domain;
        end
        if (!target_seen)
          tb_error($sformatf("instance %0d: slot %0d does not grant %s, chosen before the enable of phase 6 of slot %0d", group,
                             targets[group].slot, domain_name(targets[group].row, targets[group].domain),
                             targets[group].slot - 1));
        if (!next_seen)
          tb_error($sformatf("instance %0d: slot %0d does not grant %s, the first domain of the enable", group,
                             targets[group].slot + 1, domain_name(0, next_domain)));
        tb_info($sformatf("instance %0d: enable of port %0d in phase 6 of slot %0d, slot %0d grants %s and slot %0d %s; case reached %0d time(s)",
                          group, group * NUM_OUTPUTS, targets[group].slot - 1, targets[group].slot,
                          domain_name(targets[group].row, targets[group].domain), targets[group].slot + 1,
                          domain_name(0, next_domain), late));
        if (late == 0) tb_error($sformatf("instance %0d: the case was not reached, no grant went out ahead of a domain of an enable of phase 6", group));
      end

      enables = base | first | second;
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = enables;
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // Two ports a and b are disabled and enabled again in each round, under
    // traffic. Each instance draws its DRAIN_TIME (0 to 3) and the access
    // phases (3 to 7) of its writes of a and b. The owner of b takes every
    // pair of DRAIN_TIME and access phase of b once over the 20 rounds, with
    // b's write aimed at the slot whose choice is the multicast domain of
    // row a, which (a, b, 0) comes before. The others write b in a slot drawn
    // from the one before their write of a to the end of their walk. Every
    // enable grant of the model must equal the walk by the rule.
    task test_timing();
      int rounds = 20;
      int deck[$];
      int arrivals_by_phase[SLOT_CYCLES];
      int writes_by_time[4];
      int late_before = 0;
      int late_after = 0;
      int choices_before[SLOT_CYCLES];
      int grants_compared = 0;
      int wrong = 0;
      set_modes("random");
      set_delays(2, 8);
      mixed_multicast(4, 4);
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = rng.range(2, 8);
      for (int group = 0; group < NUM_GROUPS; group++) plan.drain_time[group] = disable_drain_time;
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, 3);
      env.sources_on = 1;
      env.wait_slots(100);

      for (int time_value = 0; time_value < 4; time_value++)
        for (int phase = 3; phase <= 7; phase++) deck.push_back(time_value * SLOT_CYCLES + phase);
      for (int index = deck.size() - 1; index > 0; index--) begin
        int other = rng.below(index + 1);
        int keep = deck[index];
        deck[index] = deck[other];
        deck[other] = keep;
      end
      for (int phase = 0; phase < SLOT_CYCLES; phase++) arrivals_by_phase[phase] = 0;
      foreach (writes_by_time[index]) writes_by_time[index] = 0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        late_before += env.model.drains[group].late_enable_grants;
        for (int phase = 0; phase < SLOT_CYCLES; phase++) choices_before[phase] += env.model.drains[group].late_enable_choices[phase];
      end

      for (int round = 0; round < rounds; round++) begin
        int a = rng.below(NUM_PORTS);
        int b;
        int owner;
        int drain_time[NUM_GROUPS];
        int start;
        int last_slot = 0;
        bit [NUM_PORTS-1:0] old_enables;
        bit [NUM_PORTS-1:0] port_a = '0;
        bit [NUM_PORTS-1:0] port_b = '0;
        enable_write_t writes[$];
        grant_turn_t walk[NUM_GROUPS][$];
        do b = rng.below(NUM_PORTS); while (b == a);
        owner = b / NUM_OUTPUTS;
        port_a[a] = 1'b1;
        port_b[b] = 1'b1;

        // Inputs a and b stay silent until every instance has them again.
        // The model applies a PORT_EN write to the header filter for the
        // whole slot of its access phase, so a header of that slot from an
        // input that the write enables would be counted apart from the RTL.
        keep_off(a);
        keep_off(b);
        env.ingress[a].dest_mask = '0;
        env.ingress[b].dest_mask = '0;
        request_all(DRAIN_ENABLE, a, 0);
        request_all(DRAIN_ENABLE, b, 0);
        env.wait_drains_idle(drain_wait);
        for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
        enables[a] = 1'b0;
        enables[b] = 1'b0;
        if (env.cfg.port_enable[a] || env.cfg.port_enable[b])
          tb_error($sformatf("round %0d: port %0d or %0d still enabled after its disable", round, a, b));
        if (!env.model.all_granted()) tb_error($sformatf("round %0d: a live domain waits for its grant before the enables", round));

        for (int group = 0; group < NUM_GROUPS; group++) begin
          drain_time[group] = group == owner ? deck[round] / SLOT_CYCLES : rng.below(4);
          set_drain_time(drain_time[group], group);
        end
        old_enables = enables;
        start = env.slot + 3;

        // the owner of b first, with b aimed at the choice of row a's
        // multicast domain
        begin
          enable_write_t item = '{owner, port_a, start, rng.range(3, 7)};
          walk_arrival_t arrivals[$];
          int aim = -1;
          place(writes, item, 1);
          arrivals.push_back(arrival_of(item));
          predict_walk(owner, old_enables, arrivals, drain_time[owner], start, walk[owner]);
          for (int index = 0; index < walk[owner].size(); index++)
            if (walk[owner][index].row == a && walk[owner][index].domain == MC_DOMAIN_BASE + owner) aim = walk[owner][index].slot;
          if (aim < 0) tb_error($sformatf("round %0d: instance %0d does not walk the multicast domain of row %0d", round, owner, a));
          else place(writes, '{owner, port_b, aim - 1, deck[round] % SLOT_CYCLES}, 1);
        end
        for (int group = 0; group < NUM_GROUPS; group++) begin
          enable_write_t item = '{group, port_a, start + 1 + rng.below(3), rng.range(3, 7)};
          walk_arrival_t arrivals[$];
          int low;
          int high;
          if (group == owner) continue;
          place(writes, item, 0);
          foreach (writes[index]) if (writes[index].group == group) item = writes[index];
          arrivals.push_back(arrival_of(item));
          predict_walk(group, old_enables, arrivals, drain_time[group], start, walk[group]);
          low = item.slot - 1;
          high = last_slot_of(walk[group], item.slot) + 2;
          place(writes, '{group, port_b, rng.range(low, high), rng.range(3, 7)}, 0);
        end
        run_writes(writes);

        foreach (writes[index]) begin
          arrivals_by_phase[arrival_of(writes[index]).phase]++;
          writes_by_time[drain_time[writes[index].group]]++;
        end
        for (int group = 0; group < NUM_GROUPS; group++) begin
          walk_arrival_t arrivals[$];
          arrivals_of(group, writes, arrivals);
          predict_walk(group, old_enables, arrivals, drain_time[group], start, walk[group]);
          if (last_slot_of(walk[group], start) > last_slot) last_slot = last_slot_of(walk[group], start);
        end
        wait_walks(last_slot);
        for (int group = 0; group < NUM_GROUPS; group++) begin
          wrong += compare_walk(group, start, walk[group]);
          grants_compared += walk[group].size();
        end

        set_drain_time(disable_drain_time);
        enables[a] = 1'b1;
        enables[b] = 1'b1;
        for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask = enables;
        env.wait_slots(20);
      end

      for (int group = 0; group < NUM_GROUPS; group++) late_after += env.model.drains[group].late_enable_grants;
      tb_info($sformatf("%0d enable writes in %0d rounds, arrivals by phase 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
                        4 * rounds * 2, rounds, arrivals_by_phase[0], arrivals_by_phase[1], arrivals_by_phase[2],
                        arrivals_by_phase[3], arrivals_by_phase[4], arrivals_by_phase[5], arrivals_by_phase[6],
                        arrivals_by_phase[7]));
      tb_info($sformatf("writes by DRAIN_TIME 0 to 3: %0d %0d %0d %0d; %0d enable grants compared with the rule, %0d differ",
                        writes_by_time[0], writes_by_time[1], writes_by_time[2], writes_by_time[3], grants_compared, wrong));
      for (int phase = 6; phase < SLOT_CYCLES; phase++) begin
        int count = -choices_before[phase];
        for (int group = 0; group < NUM_GROUPS; group++) count += env.model.drains[group].late_enable_choices[phase];
        tb_info($sformatf("walk choices standing at an enable of phase %0d: %0d", phase, count));
        if (count == 0) tb_error($sformatf("no enable arrived in phase %0d while a walk choice stood", phase));
      end
      tb_info($sformatf("%0d grant(s) went out ahead of a domain of an enable of phase 6", late_after - late_before));
      if (late_after == late_before) tb_error("no grant went out ahead of a domain of an enable of phase 6");
      if (grants_compared == 0) tb_error("no enable grant was compared");
      env.sources_on = 0;
    endtask
  endclass

  function automatic bit owns(string name);
    case (name)
      "drain_enable_phase6_dt1", "drain_enable_phase6_dt0", "drain_enable_timing": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_test(virtual rdg_chip_if vif, longint unsigned seed, string name);
    rdg_walk_test test = new(vif, seed);
    test.run(name);
  endtask
endpackage
