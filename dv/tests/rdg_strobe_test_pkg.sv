// Chip-level tests of the slot strobe: rising edges out of phase, in a
// waiting clock, held high, in trains, first after reset and across a
// reset, chosen by +test=NAME

package rdg_strobe_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  localparam int SLOT = SLOT_CYCLES;

  // One APB transfer placed in a chosen clock, with CNT_SLOT_PHASE and
  // IRQ_STATUS as the model holds them in its setup clock, which is the
  // value a read returns
  typedef struct {
    int setup_cycle;
    bit write;
    int group;
    int offset;
    logic [31:0] write_data;
    logic [31:0] read_data;
    bit error;
    int end_cycle;
    int end_slot;
    int end_phase;
    int model_count;
    logic [9:0] model_irq;
  } transfer_t;

  // The strobe, the reset and the valid outputs in one clock
  typedef struct packed {
    bit strobe;
    bit in_reset;
    bit store;
    bit egress;
  } pins_t;

  class rdg_strobe_test extends rdg_mark_drain_test_pkg::rdg_mark_drain_test;
    pins_t pins[int];
    int shaped_ports[NUM_GROUPS];

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      rng = new(seed * 23 + 9);
    endfunction

    // Pins
    // At a rising clock edge the pins still hold the values of the clock
    // that it ends, whose number env.cycle gives.
    task watch_pins();
      forever begin
        pins_t seen;
        @(posedge env.vif.clk);
        seen.strobe = env.vif.slot_sync === 1'b1;
        seen.in_reset = env.vif.rst_n !== 1'b1;
        seen.store = 1'b0;
        seen.egress = 1'b0;
        for (int index = 0; index < NUM_GROUPS * NUM_INPUTS; index++)
          if (env.vif.store_cmd[index].valid !== 1'b0) seen.store = 1'b1;
        for (int port = 0; port < NUM_PORTS; port++)
          if (env.vif.retrieve_cmd[port].valid !== 1'b0 || env.vif.egress_valid[port] !== 1'b0) seen.egress = 1'b1;
        pins[env.cycle] = seen;
      end
    endtask

    // No phase runs in these clocks, so no valid output may be high
    function void expect_quiet(int first, int last, string what);
      for (int cycle = first; cycle <= last; cycle++) begin
        if (!pins.exists(cycle)) begin
          tb_error($sformatf("clock %0d of the %s was not seen at the pins", cycle, what));
          return;
        end
        if (pins[cycle].store || pins[cycle].egress) begin
          tb_error($sformatf("a valid output is high in clock %0d, %0d clocks into the %s, where no phase runs", cycle,
                             cycle - first, what));
          return;
        end
      end
    endfunction

    // Whole slots from a phase 0 clock on: store commands only in phase 1,
    // retrieve commands and egress headers only in phase 3. Gives the
    // number of slots with a departure.
    function int expect_slots(int phase0_cycle, int last, string what);
      int departures = 0;
      for (int cycle = phase0_cycle; cycle <= last; cycle++) begin
        int phase = (cycle - phase0_cycle) % SLOT;
        if (!pins.exists(cycle)) begin
          tb_error($sformatf("clock %0d of the %s was not seen at the pins", cycle, what));
          return departures;
        end
        if (pins[cycle].store && phase != PH_STORE) begin
          tb_error($sformatf("a store command in clock %0d of the %s, which is phase %0d after the phase 0 in clock %0d",
                             cycle, what, phase, phase0_cycle));
          return departures;
        end
        if (pins[cycle].egress && phase != PH_EGRESS) begin
          tb_error($sformatf("a departure in clock %0d of the %s, which is phase %0d after the phase 0 in clock %0d",
                             cycle, what, phase, phase0_cycle));
          return departures;
        end
        if (pins[cycle].egress) departures++;
      end
      return departures;
    endfunction

    function int first_strobe_from(int cycle);
      for (int at = cycle; pins.exists(at); at++) if (pins[at].strobe && !pins[at].in_reset) return at;
      return -1;
    endfunction

    // APB
    function transfer_t read_at(int group, int offset, int setup_cycle = -1);
      transfer_t item;
      item.setup_cycle = setup_cycle;
      item.write = 0;
      item.group = group;
      item.offset = offset;
      item.write_data = '0;
      return item;
    endfunction

    function transfer_t write_at(int group, int offset, logic [31:0] data, int setup_cycle = -1);
      transfer_t item = read_at(group, offset, setup_cycle);
      item.write = 1;
      item.write_data = data;
      return item;
    endfunction

    // The slot from which the shadows are live for a COMMIT whose access
    // phase ends in the given clock. A write in phase 7 or in a waiting
    // clock comes after that slot's boundary.
    function int commit_live_slot(int slot, int phase);
      return (phase >= 0 && phase < SLOT - 1) ? slot + 1 : slot + 2;
    endfunction

    // The transfers in order, each with its setup phase in its own clock, or
    // in the clock after the one before it (setup_cycle -1). The bus is held
    // from the first to the last. The model takes a COMMIT and a clear of
    // interrupt status at the end of the access phase, before the status
    // bits that the strobe sets in the next clock.
    task transfers(inout transfer_t list[$]);
      env.apb.lock.get();
      @(posedge env.vif.clk);
      foreach (list[index]) begin
        int setup = list[index].setup_cycle >= 0 ? list[index].setup_cycle : env.cycle + 1;
        if (setup <= env.cycle) begin
          tb_error($sformatf("APB transfer %0d was meant for clock %0d, and the bus was free only from clock %0d", index,
                             setup, env.cycle + 1));
          setup = env.cycle + 1;
        end
        while (env.cycle < setup - 1) begin
          @(negedge env.vif.clk);
          env.apb.idle();
          @(posedge env.vif.clk);
        end
        @(negedge env.vif.clk);
        env.vif.psel = 1'b1;
        env.vif.penable = 1'b0;
        env.vif.pwrite = list[index].write;
        env.vif.paddr = {2'(list[index].group), 16'(list[index].offset)};
        env.vif.pwdata = list[index].write_data;
        env.vif.pstrb = list[index].write ? 4'hF : 4'h0;
        env.vif.pprot = '0;
        @(posedge env.vif.clk);
        list[index].model_count = env.model.counter[list[index].group][CNT_SLOT_PHASE];
        list[index].model_irq = env.model.irq[list[index].group];
        @(negedge env.vif.clk);
        env.vif.penable = 1'b1;
        @(posedge env.vif.clk);
        list[index].read_data = env.vif.prdata;
        list[index].error = env.vif.pslverr === 1'b1;
        list[index].end_cycle = env.cycle;
        list[index].end_slot = env.slot;
        list[index].end_phase = env.phase;
        if (list[index].write && list[index].offset == REG_IRQ_STATUS)
          env.model.irq[list[index].group] &= ~list[index].write_data[9:0];
        if (list[index].write && list[index].offset == REG_COMMIT && list[index].write_data[0])
          note_commit(list[index].group, commit_live_slot(env.slot, env.phase));
        env.apb.accesses++;
      end
      @(negedge env.vif.clk);
      env.apb.idle();
      env.apb.lock.put();
    endtask

    function string where(transfer_t item);
      return $sformatf("instance %0d offset %h, access phase in clock %0d (slot %0d phase %0d)", item.group, item.offset,
                       item.end_cycle, item.end_slot, item.end_phase);
    endfunction

    function void expect_done(transfer_t item, string when);
      if (item.error) tb_error($sformatf("APB %s of %s %s gave pslverr", item.write ? "write" : "read", where(item), when));
    endfunction

    function void expect_count(transfer_t item, string when);
      expect_done(item, when);
      if (item.read_data !== 32'(item.model_count))
        tb_error($sformatf("CNT_SLOT_PHASE of %s reads %0d %s, the model counts %0d", where(item), item.read_data, when,
                           item.model_count));
    endfunction

    function void expect_slot_phase_irq(transfer_t item, string when);
      expect_done(item, when);
      if (item.read_data[IRQ_SLOT_PHASE] !== item.model_irq[IRQ_SLOT_PHASE])
        tb_error($sformatf("IRQ_STATUS.SLOT_PHASE of %s reads %b %s, the model has %b", where(item),
                           item.read_data[IRQ_SLOT_PHASE], when, item.model_irq[IRQ_SLOT_PHASE]));
    endfunction

    function void expect_value(transfer_t item, logic [31:0] mask, logic [31:0] expected, string what);
      expect_done(item, what);
      if ((item.read_data & mask) !== (expected & mask))
        tb_error($sformatf("%s: %s reads %h, expected %h under mask %h", what, where(item), item.read_data, expected, mask));
    endfunction

    task read_slot_phase(int group, output int value);
      read_counter(group, CNT_SLOT_PHASE, value);
    endtask

    // Strobes
    // The next clock of the wanted phase far enough ahead to place
    // transfers before it; no edge may be pending
    function int phase_ahead(int wanted);
      int cycle = env.next_cycle_in_phase(wanted);
      if (cycle < 0) $fatal(1, "no clock of phase %0d ahead of clock %0d", wanted, env.cycle);
      while (cycle < env.cycle + 6) cycle += SLOT;
      return cycle;
    endfunction

    // Regular strobes stop a few slots ahead, so that none merges with a
    // pulse of the test, and start again at the env's phase 0
    task stop_regular();
      env.regular_strobes = 0;
      env.wait_slots(2);
      @(posedge env.vif.clk);
    endtask

    task start_regular();
      env.regular_strobes = 1;
    endtask

    // COMMIT reads 1 until the boundary before its live slot and 0 from
    // that slot on
    task expect_commit_until(int group, int live);
      logic [31:0] data;
      int start = env.slot;
      while (env.slot < live - 1 || (env.slot == live - 1 && env.phase < 1)) @(posedge env.vif.clk);
      if (env.slot == live - 1) begin
        env.apb.read(group, REG_COMMIT, data);
        if (data[0] !== 1'b1)
          tb_error($sformatf("instance %0d COMMIT reads %h in slot %0d, before the boundary of its commit", group, data,
                             live - 1));
      end
      while (env.slot < live || (env.slot == live && env.phase < 1)) @(posedge env.vif.clk);
      env.apb.read(group, REG_COMMIT, data);
      if (data[0] !== 1'b0)
        tb_error($sformatf("instance %0d COMMIT reads %h in slot %0d, where its shadows are live", group, data, live));
      if (env.slot != live) tb_error($sformatf("the COMMIT read meant for slot %0d ended in slot %0d", live, env.slot));
    endtask

    // Traffic
    // Full unicast and multicast load, every marking condition on and one
    // shaped output in each instance
    function void traffic_plan();
      set_modes("port");
      set_delays(2, 8);
      mixed_multicast(6, 6);
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 8;
    endfunction

    task marks_and_shaping();
      for (int port = 0; port < NUM_PORTS; port++) set_mark(port, 8'hFF, 2, 4, 3);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        shaped_ports[group] = group * NUM_OUTPUTS + rng.below(NUM_OUTPUTS);
        env.shape_regs.set(shaped_ports[group], PORT_BUCKET, 1, rng.range(56000, 62000), rng.range(1, 4));
      end
      commit_all_marks();
    endtask

    task start_traffic();
      set_sources(SOURCE_UNIFORM, 700000, 0, 3);
      set_multicast_load(200000, 100000);
      env.sources_on = 1;
    endtask

    // New shadows of one instance for the COMMIT that the strobe meets
    task new_shadows(int group);
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
        set_mark(port, 8'h0F, 3, rng.range(3, 6), 2);
      env.shape_regs.set(shaped_ports[group], PORT_BUCKET, 1, rng.range(44000, 56000), rng.range(1, 4));
    endtask

    // Tests
    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
        feed();
        watch();
        watch_pins();
      join_none
      if (name == "strobe_waiting") test_phase(-1);
      else if (name.len() == 14 && name.substr(0, 12) == "strobe_phase_") test_phase(number_in(name, 13, 1, SLOT - 1));
      else if (name.len() == 20 && name.substr(0, 18) == "strobe_first_phase_")
        test_first_phase(number_in(name, 19, 0, SLOT - 1));
      else if (name == "strobe_stuck_high") test_stuck_high();
      else if (name == "strobe_train") test_train();
      else if (name == "strobe_reset_mid") test_reset_mid();
      else $fatal(1, "unknown test %s", name);
      start_regular();
      settle();
      env.wait_drained(drain_timeout);
      check_marks("at the end");
      env.shape_regs.check_shaped(name);
      finish();
    endtask

    function int number_in(string name, int position, int low, int high);
      int value = name.substr(position, name.len() - 1).atoi();
      if (value < low || value > high) $fatal(1, "test %s: %0d is not in %0d to %0d", name, value, low, high);
      return value;
    endfunction

    // A rising edge in the given phase (1 to 7), or with -1 one in a waiting
    // clock after an edge in phase 3 to 7, under full load with marking and
    // shaping on. A mode change (even phases) or a resize (odd phases) is
    // draining in one instance, whose COMMIT ends in the clock of the edge.
    // The clocks after the edge carry a read of CNT_SLOT_PHASE and a clear of
    // IRQ_STATUS.SLOT_PHASE, in turn first. A clear that comes first ends in
    // the last clock before the bit is set and leaves it set, one that comes
    // second clears it. A read of CNT_SLOT_PHASE at the end takes the count
    // of the edges.
    task test_phase(int strobe_phase);
      bit waiting = strobe_phase < 0;
      bit resize = waiting ? rng.below(2) : strobe_phase % 2;
      bit read_first = waiting ? 0 : strobe_phase % 2;
      int group = rng.below(NUM_GROUPS);
      int port = group * NUM_OUTPUTS + rng.below(NUM_OUTPUTS);
      int row = rng.below(NUM_INPUTS);
      int sizes[3] = '{2, 4, 10};
      int started_before, first_rise, first_phase, rise, boundary, live, count_before, departures;
      transfer_t list[$];
      traffic_plan();
      bring_up();
      marks_and_shaping();
      start_traffic();
      env.wait_slots(200);
      read_slot_phase(group, count_before);

      started_before = env.model.drains[group].started;
      if (resize) env.drain_request(group, DRAIN_RESIZE, row, sizes[rng.below(3)]);
      else request_all(DRAIN_MODE, port, 1);
      wait_running(group, started_before);
      env.wait_slots(rng.range(2, 40));
      if (!env.model.drains[group].running || env.model.drains[group].step != STEP_WAIT)
        tb_error($sformatf("instance %0d: the %s is no longer waiting for its queues when the strobe comes", group,
                           resize ? "resize" : "mode change"));
      new_shadows(group);

      stop_regular();
      if (waiting) begin
        int early = 3 + rng.below(5);
        int wait_from;
        first_rise = phase_ahead(early);
        first_phase = early;
        env.strobe_pulse(first_rise);
        // the strobe must be low for a clock between the two edges
        wait_from = first_rise + SLOT - early;
        if (wait_from < first_rise + 2) wait_from = first_rise + 2;
        rise = wait_from + rng.below(first_rise + SLOT - wait_from);
        env.strobe_pulse(rise);
        figure($sformatf("edges in phase %0d (clock %0d) and in the waiting clock %0d", early, first_rise, rise));
      end else begin
        first_rise = phase_ahead(strobe_phase);
        first_phase = strobe_phase;
        rise = first_rise;
        env.strobe_pulse(rise);
        figure($sformatf("edge in phase %0d, clock %0d", strobe_phase, rise));
      end

      list.push_back(write_at(group, REG_COMMIT, 32'h1, rise - 1));
      if (read_first) begin
        list.push_back(read_at(group, REG_COUNTERS + 4 * CNT_SLOT_PHASE));
        list.push_back(write_at(group, REG_IRQ_STATUS, 32'h1 << IRQ_SLOT_PHASE));
      end else begin
        list.push_back(write_at(group, REG_IRQ_STATUS, 32'h1 << IRQ_SLOT_PHASE));
        list.push_back(read_at(group, REG_COUNTERS + 4 * CNT_SLOT_PHASE));
      end
      // A read may return the value of its setup clock or of its access
      // clock, so the COMMIT read keeps both clear of the boundary
      boundary = rise + SLOT - 1 - strobe_phase;
      list.push_back(read_at(group, REG_COMMIT, !waiting && boundary == rise + 5 ? rise + 6 : rise + 5));
      list.push_back(read_at(group, REG_IRQ_STATUS));
      list.push_back(read_at(group, REG_COUNTERS + 4 * CNT_SLOT_PHASE));
      transfers(list);
      start_regular();

      expect_done(list[0], "in the clock of the edge");
      if (list[0].end_phase != strobe_phase)
        tb_error($sformatf("the COMMIT ended in phase %0d, meant for %0d", list[0].end_phase, strobe_phase));
      live = commit_live_slot(list[0].end_slot, list[0].end_phase);
      figure($sformatf("COMMIT of instance %0d written in slot %0d phase %0d, live from slot %0d", group,
                       list[0].end_slot, list[0].end_phase, live));
      expect_count(list[read_first ? 1 : 2], read_first ? "two clocks after the edge" : "four clocks after the edge");
      expect_done(list[read_first ? 2 : 1], "in the first clocks after the edge");
      expect_count(list[5], "once the edges are counted");
      if (list[5].read_data != count_before + (waiting ? 2 : 1))
        tb_error($sformatf("CNT_SLOT_PHASE of instance %0d went from %0d to %0d, %0d edges out of phase came", group,
                           count_before, list[5].read_data, waiting ? 2 : 1));
      if (list[4].model_irq[IRQ_SLOT_PHASE] != !read_first)
        tb_error($sformatf("the clear of IRQ_STATUS.SLOT_PHASE ending in clock %0d, %0d clocks after the edge, leaves the model at %b",
                           list[read_first ? 2 : 1].end_cycle, list[read_first ? 2 : 1].end_cycle - rise,
                           list[4].model_irq[IRQ_SLOT_PHASE]));
      // pending up to its boundary, the end of phase 7 of the slot before
      // the live one
      begin
        bit pending = live == list[0].end_slot + 2 || list[3].end_cycle <= boundary;
        expect_value(list[3], 32'h1, 32'(pending), pending ? "COMMIT pending after the edge" : "COMMIT done at its boundary");
      end
      expect_slot_phase_irq(list[4], "after its clear");
      expect_commit_until(group, live);

      env.wait_drains_idle(drain_wait);
      for (int other = 0; other < NUM_INPUTS; other++) env.ingress[other].requeue_dead();
      env.mark_regs.check_shadows("after the drain");
      env.wait_slots(300);
      env.sources_on = 0;
      expect_quiet(first_rise + SLOT - first_phase, rise + SLOT - 1, "wait after the edge");
      departures = expect_slots(rise + SLOT, env.cycle - 1, "slots after the edge");
      if (departures == 0) tb_error("no departure after the edge");
    endtask

    // The first strobe after a reset in the given phase of the free-running
    // counter: the instance is unaligned in the clock before the phase 0
    // eight clocks after the edge and aligned just after it, the edge does
    // not count, and traffic follows
    task test_first_phase(int wanted);
      int release_cycle, rise, aligned;
      transfer_t list[$];
      traffic_plan();
      env.first_strobe_phase = wanted;
      fork
        env.reset_chip();
      join_none
      do @(posedge env.vif.clk); while (env.vif.rst_n !== 1'b0);
      do @(posedge env.vif.clk); while (env.vif.rst_n !== 1'b1);
      release_cycle = env.cycle;
      while (env.vif.slot_sync !== 1'b1) @(posedge env.vif.clk);
      rise = env.cycle;
      figure($sformatf("reset released in clock %0d, first strobe in clock %0d", release_cycle, rise));
      if ((rise - release_cycle) % SLOT != wanted)
        tb_error($sformatf("the first strobe came %0d clocks after the reset, in phase %0d of the free-running counter, meant for %0d",
                           rise - release_cycle, (rise - release_cycle) % SLOT, wanted));
      if (env.phase != wanted) tb_error($sformatf("the env puts the first strobe in phase %0d, meant for %0d", env.phase, wanted));

      // STATUS.ALIGNED ending in the clock before the phase 0 and in the
      // second clock of the first aligned slot; a read may sample a
      // register one clock old
      aligned = rise + SLOT;
      list.push_back(read_at(0, REG_STATUS, aligned - 2));
      list.push_back(read_at(0, REG_STATUS, aligned + 1));
      for (int group = 0; group < NUM_GROUPS; group++) begin
        list.push_back(read_at(group, REG_COUNTERS + 4 * CNT_SLOT_PHASE));
        list.push_back(read_at(group, REG_IRQ_STATUS));
      end
      transfers(list);
      expect_value(list[0], 32'h2, 32'h0, "STATUS.ALIGNED in the clock before the first phase 0");
      expect_value(list[1], 32'h2, 32'h2, "STATUS.ALIGNED after the first phase 0");
      if (list[1].end_phase != 2) tb_error($sformatf("the env has phase %0d two clocks after the first phase 0", list[1].end_phase));
      for (int index = 2; index < list.size(); index += 2) begin
        expect_count(list[index], "after the first edge");
        expect_value(list[index], '1, 32'h0, "CNT_SLOT_PHASE after the first edge");
        expect_slot_phase_irq(list[index + 1], "after the first edge");
        expect_value(list[index + 1], 32'h1 << IRQ_SLOT_PHASE, 32'h0, "IRQ_STATUS.SLOT_PHASE after the first edge");
      end

      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      marks_and_shaping();
      start_traffic();
      env.wait_slots(400);
      env.sources_on = 0;
      if (expect_slots(aligned, env.cycle - 1, "slots from the first alignment") == 0)
        tb_error("no departure after the first alignment");
    endtask

    // The strobe held high for 200 clocks from a phase other than 0 counts
    // once. The slot runs on to its phase 7, waits, and the slots run whole
    // from eight clocks after the edge while the strobe stays high. The
    // first clock after it carries a read of CNT_SLOT_PHASE and a clear of
    // IRQ_STATUS.SLOT_PHASE, and the regular strobes then come in phase.
    task test_stuck_high();
      int hold = 200;
      int group = rng.below(NUM_GROUPS);
      int early, rise, count_before, count_after, departures;
      transfer_t list[$];
      traffic_plan();
      bring_up();
      marks_and_shaping();
      start_traffic();
      env.wait_slots(200);
      read_slot_phase(group, count_before);

      stop_regular();
      early = 1 + rng.below(SLOT - 1);
      rise = phase_ahead(early);
      env.strobe_hold(rise, hold);
      figure($sformatf("strobe high from phase %0d, clocks %0d to %0d", early, rise, rise + hold - 1));
      list.push_back(read_at(group, REG_COUNTERS + 4 * CNT_SLOT_PHASE, rise + hold));
      list.push_back(write_at(group, REG_IRQ_STATUS, 32'h1 << IRQ_SLOT_PHASE));
      list.push_back(read_at(group, REG_IRQ_STATUS));
      list.push_back(read_at(group, REG_STATUS));
      transfers(list);
      start_regular();

      expect_count(list[0], "in the first clock after the strobe fell");
      if (list[0].read_data != count_before + 1)
        tb_error($sformatf("CNT_SLOT_PHASE of instance %0d went from %0d to %0d over a strobe held high, expected one count",
                           group, count_before, list[0].read_data));
      expect_done(list[1], "after the strobe fell");
      expect_slot_phase_irq(list[2], "after its clear");
      expect_value(list[3], 32'h3, 32'h3, "STATUS after the strobe fell");
      expect_quiet(rise + SLOT - early, rise + SLOT - 1, "wait after the edge");
      departures = expect_slots(rise + SLOT, rise + hold - 1, "slots under the strobe held high");
      figure($sformatf("%0d of the %0d slots under the strobe held high carried departures", departures, (hold - SLOT) / SLOT));
      if (departures < (hold - SLOT) / SLOT / 2)
        tb_error($sformatf("only %0d of the %0d slots under the strobe held high carried departures", departures,
                           (hold - SLOT) / SLOT));

      env.wait_slots(60);
      read_slot_phase(group, count_after);
      if (count_after != list[0].read_data || count_after != env.model.counter[group][CNT_SLOT_PHASE])
        tb_error($sformatf("CNT_SLOT_PHASE of instance %0d reads %0d once the regular strobes are back, %0d before them, model %0d",
                           group, count_after, list[0].read_data, env.model.counter[group][CNT_SLOT_PHASE]));
      env.wait_slots(200);
      env.sources_on = 0;
      void'(expect_slots(rise + SLOT, env.cycle - 1, "slots after the strobe fell"));
    endtask

    // Pulses every 5 clocks for 160 clocks from a phase other than 0, then
    // one strobe in phase. No slot runs from the end of the running slot to
    // the phase 0 eight clocks after the last pulse. Between two pulses in
    // the middle a clear of IRQ_STATUS.SLOT_PHASE ending two clocks after a
    // pulse, which leaves the bit set, is read back, then the count two
    // clocks after the next pulse; after the last one a read and
    // a write in the first clock, and a read of the count once the last
    // pulse has reached it.
    task test_train();
      int period = 5;
      int pulses = 32;
      int group = rng.below(NUM_GROUPS);
      int other = (group + 1 + rng.below(NUM_GROUPS - 1)) % NUM_GROUPS;
      int early, start, last, good, middle, count_before, departures;
      transfer_t during[$], after[$];
      traffic_plan();
      bring_up();
      marks_and_shaping();
      start_traffic();
      env.wait_slots(200);
      read_slot_phase(other, count_before);

      stop_regular();
      early = 1 + rng.below(SLOT - 1);
      start = phase_ahead(early);
      last = start + period * (pulses - 1);
      good = last + SLOT;
      env.strobe_train(start, period, pulses);
      env.strobe_pulse(good);
      figure($sformatf("%0d pulses from phase %0d, clocks %0d to %0d, then one in phase in clock %0d", pulses, early, start,
                       last, good));
      middle = start + period * (pulses / 2);
      during.push_back(write_at(group, REG_IRQ_STATUS, 32'h1 << IRQ_SLOT_PHASE, middle + 1));
      during.push_back(read_at(group, REG_IRQ_STATUS));
      during.push_back(read_at(group, REG_COUNTERS + 4 * CNT_SLOT_PHASE, middle + period + 1));
      transfers(during);
      after.push_back(read_at(other, REG_COUNTERS + 4 * CNT_SLOT_PHASE, last + 1));
      after.push_back(write_at(other, REG_IRQ_STATUS, 32'h1 << IRQ_SLOT_PHASE));
      after.push_back(read_at(other, REG_IRQ_STATUS));
      after.push_back(read_at(other, REG_STATUS));
      after.push_back(read_at(other, REG_COUNTERS + 4 * CNT_SLOT_PHASE));
      transfers(after);
      env.wait_slots(2);
      start_regular();

      expect_done(during[0], "in the middle of the train");
      expect_slot_phase_irq(during[1], "between two pulses, after its clear");
      if (during[1].model_irq[IRQ_SLOT_PHASE] !== 1'b1)
        tb_error($sformatf("the clear of IRQ_STATUS.SLOT_PHASE ending in clock %0d, %0d clocks after a pulse, leaves the model at 0",
                           during[0].end_cycle, during[0].end_cycle - middle));
      expect_count(during[2], "two clocks after a pulse of the train");
      if (during[1].end_phase != -1 || during[2].end_phase != -1)
        tb_error($sformatf("the env runs phases %0d and %0d in the middle of the train", during[1].end_phase,
                           during[2].end_phase));
      expect_count(after[0], "in the first clock after the train");
      expect_count(after[4], "once the last pulse is counted");
      if (after[4].read_data != count_before + pulses)
        tb_error($sformatf("CNT_SLOT_PHASE of instance %0d went from %0d to %0d over %0d pulses out of phase", other,
                           count_before, after[4].read_data, pulses));
      expect_done(after[1], "after the train");
      expect_slot_phase_irq(after[2], "after the train, after its clear");
      expect_value(after[3], 32'h3, 32'h3, "STATUS after the train");

      expect_quiet(start + SLOT - early, good - 1, "strobe train");
      env.wait_slots(40);
      departures = expect_slots(good, good + 40 * SLOT - 1, "slots after the train");
      figure($sformatf("%0d of the first 40 slots after the train carried departures", departures));
      if (departures < 20) tb_error($sformatf("only %0d of the first 40 slots after the train carried departures", departures));
      env.wait_slots(260);
      env.sources_on = 0;
      void'(expect_slots(good, env.cycle - 1, "slots to the end"));
    endtask

    // A reset asserted in the waiting clocks after an edge out of phase in
    // mid-traffic. The first clock after the reset carries a read of
    // CNT_SLOT_PHASE, which reads its reset value, then a write that takes
    // effect. The first strobe after the reset comes in a random phase of
    // the free-running counter, and the traffic starts again.
    task test_reset_mid();
      int group = rng.below(NUM_GROUPS);
      int early, rise, realigned;
      transfer_t list[$];
      logic [31:0] data;
      traffic_plan();
      bring_up();
      marks_and_shaping();
      start_traffic();
      env.wait_slots(300);
      env.apb.read(group, REG_COUNTERS + 4 * CNT_ARRIVALS, data);
      if (data == 0) tb_error($sformatf("instance %0d counted no arrival before the reset", group));

      stop_regular();
      early = 2 + rng.below(SLOT - 2);
      rise = phase_ahead(early);
      env.strobe_pulse(rise);
      env.first_strobe_phase = rng.below(SLOT);
      env.reset_assert_cycle = rise + SLOT - early + rng.below(early);
      env.reset_release_cycle = env.reset_assert_cycle + rng.range(1, 20);
      figure($sformatf("edge in phase %0d, clock %0d; reset from clock %0d to %0d; first strobe after it in phase %0d",
                       early, rise, env.reset_assert_cycle, env.reset_release_cycle, env.first_strobe_phase));
      env.sources_on = 0;
      list.push_back(read_at(group, REG_COUNTERS + 4 * CNT_SLOT_PHASE, env.reset_release_cycle));
      list.push_back(write_at(group, REG_REFRESH_PERIOD, 32'd77));
      list.push_back(read_at(group, REG_REFRESH_PERIOD));
      list.push_back(read_at(group, REG_COUNTERS + 4 * CNT_ARRIVALS));
      transfers(list);
      start_regular();

      if (list[0].model_count != 0) tb_error($sformatf("the model counts %0d in CNT_SLOT_PHASE after the reset", list[0].model_count));
      expect_value(list[0], '1, 32'h0, "CNT_SLOT_PHASE in the first clock after reset");
      expect_done(list[1], "in the third clock after reset");
      expect_value(list[2], '1, 32'd77, "REFRESH_PERIOD written just after reset");
      expect_value(list[3], '1, 32'h0, "CNT_ARRIVALS just after reset");

      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
      for (int port = 0; port < NUM_PORTS; port++) pins_base[port] = env.egress[port].marks_received;
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      marks_and_shaping();
      start_traffic();
      env.wait_slots(300);
      env.sources_on = 0;
      realigned = first_strobe_from(env.reset_release_cycle);
      if (realigned < 0) tb_error("no strobe after the reset");
      else if ((realigned - env.reset_release_cycle) % SLOT != env.first_strobe_phase)
        tb_error($sformatf("the first strobe after the reset came in clock %0d, %0d clocks after the reset, meant for phase %0d",
                           realigned, realigned - env.reset_release_cycle, env.first_strobe_phase));
      else if (expect_slots(realigned + SLOT, env.cycle - 1, "slots after the reset") == 0)
        tb_error("no departure after the reset");
    endtask
  endclass

  function automatic bit owns(string name);
    return name.len() > 7 && name.substr(0, 6) == "strobe_";
  endfunction

  task automatic run_test(virtual rdg_chip_if vif, longint unsigned seed, string name);
    rdg_strobe_test test = new(vif, seed);
    test.run(name);
  endtask
endpackage
