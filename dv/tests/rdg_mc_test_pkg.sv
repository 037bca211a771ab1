// Chip-level tests of the multicast credit path, the reinit's release
// records and the errors that reach the chip's pins, chosen by +test=NAME

package rdg_mc_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  class rdg_mc_test extends rdg_drain_test_pkg::rdg_drain_test;
    // saturating multicast sources, one (group, bitmap) per row
    bit feeding[NUM_INPUTS];
    int feed_group[NUM_INPUTS];
    logic [BITMAP_W-1:0] feed_bitmap[NUM_INPUTS];
    int feed_class = 1;
    int feed_depth = 4;

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
    endfunction

    task feed();
      forever begin
        env.wait_slots(1);
        for (int row = 0; row < NUM_INPUTS; row++)
          if (feeding[row] && env.ingress[row].queued < feed_depth)
            env.ingress[row].enqueue(env.ingress[row].make_multicast(feed_group[row], feed_bitmap[row], feed_class));
      end
    endtask

    function void stop_feeding();
      for (int row = 0; row < NUM_INPUTS; row++) feeding[row] = 0;
    endfunction

    task run(string name);
      begin_test(name);
      fork
        feed();
      join_none
      case (name)
        "mc_perm_rtt2": test_permutation_mc(2, 2);
        "mc_perm_rtt16": test_permutation_mc(MC_AREA_MAX, MC_AREA_MAX);
        "mc_perm_mixed": test_permutation_mc(2, MC_AREA_MAX);
        "mc_limit1_rtt64": test_limit1_mc();
        "mc_resize_fence": test_resize_fence();
        "mc_fence_resync": test_fence_resync(0);
        "mc_fence_resync_early": test_fence_resync(1);
        "mc_resync_deferred": test_resync_deferred();
        "mc_reinit_deferred": test_reinit_deferred();
        "mc_err_free_list": test_unicast_double(0);
        "mc_err_pointer": test_unicast_double(1);
        "mc_err_egress_overflow": test_egress_overflow();
        "mc_crc_resync_inflight": test_crc_resync_inflight();
        default: $fatal(1, "unknown test %s", name);
      endcase
      settle();
      finish();
    endtask

    // Multicast permutation: each input sends one-bit fan-outs to its own
    // output at full rate, with the multicast limit equal to the round trip
    task test_permutation_mc(int round_trip_low, int round_trip_high);
      int remote = 0;
      set_modes("random");
      set_delays(round_trip_low, round_trip_high);
      set_permutation();
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int port = env.ingress[row].dest_port;
        int group = port / NUM_OUTPUTS;
        int round_trip = env.cfg.round_trip(row);
        plan.mc_area[group][row] = rng.range(round_trip, MC_AREA_MAX);
        plan.mc_limit[group][row] = round_trip;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 255;
        feed_group[row] = group;
        feed_bitmap[row] = '0;
        feed_bitmap[row][port % NUM_OUTPUTS] = 1'b1;
        if (group != row / NUM_OUTPUTS) remote++;
      end
      tb_info($sformatf("%0d of %0d inputs send to an output of another instance than their own", remote, NUM_INPUTS));
      busy_target_ppm = 995000;
      bring_up();
      for (int row = 0; row < NUM_INPUTS; row++) feeding[row] = 1;
      env.model.busy_start = env.slot + 100;
      env.model.busy_end = env.slot + traffic_slots;
      env.wait_slots(traffic_slots + 2);
      stop_feeding();
      mc_share_target = 2;
    endtask

    // Core share of the multicast credit loop: two slots, or three when a
    // refresh turn holds the credit back
    int mc_share_target;

    function void measure();
      rdg_ref_model model = env.model;
      super.measure();
      tb_info($sformatf("multicast releases deferred %0d, records of reinits and deferred releases sent %0d",
                        model.deferred_count, model.late_records_sent));
      if (mc_share_target == 0) return;
      if (model.mc_share_count == 0) begin
        tb_error("core share of the multicast credit loop not measured");
        return;
      end
      tb_info($sformatf("core share of the multicast credit loop: min %0d, max %0d slots over %0d credits (specified %0d)",
                        model.mc_share_min, model.mc_share_max, model.mc_share_count, mc_share_target));
      if (model.mc_share_min != mc_share_target || model.mc_share_max > mc_share_target + 1)
        tb_error($sformatf("core share of the multicast credit loop %0d to %0d slots, specified %0d", model.mc_share_min,
                           model.mc_share_max, mc_share_target));
    endfunction

    // Multicast limit 1 over a round trip of 64, with unicast at limit 1
    // beside it: slow, never stuck
    task test_limit1_mc();
      set_modes("random");
      set_delays(64, 64);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = rng.range(1, MC_AREA_MAX);
          plan.mc_limit[group][row] = 1;
        end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = 1;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 1;
      end
      drain_timeout = 12000;
      bring_up();
      set_sources(SOURCE_UNIFORM, 300000, 0, 3);
      set_multicast_load(600000, 300000);
      traffic(3000);
    endtask

    // Egress reports beyond the limit on an idle unicast area and an idle
    // multicast area, in two instances; the interrupt reaches irq_o and the
    // areas then carry traffic from the restarted totals
    task test_egress_overflow();
      int uc_port = 5;
      int mc_port = 14;
      int mc_group = mc_port / NUM_OUTPUTS;
      logic [31:0] data;
      set_modes("port");
      set_delays(2, 8);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = group == mc_group ? 0 : 8;
          plan.mc_limit[group][row] = 8;
        end
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = 8;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 16;
      end
      bring_up();
      set_sources(SOURCE_UNIFORM, 500000, 0, 2);
      set_multicast_load(300000, 200000);
      keep_off(uc_port);
      env.sources_on = 1;
      env.wait_slots(300);
      if (env.vif.irq !== 1'b0) tb_error("irq_o high before any error");
      // Only the two areas that get the reports must be idle; multicast to the
      // unicast port and unicast to the multicast port go on
      if (env.egress[uc_port].buffer[0].size() != 0 || env.egress[uc_port].area_inbound(0) ||
          env.egress[mc_port].buffer[MC_AREA_INDEX].size() != 0 ||
          env.egress[mc_port].area_inbound(MC_AREA_INDEX))
        tb_error("the areas meant to be idle hold cells");

      env.egress[uc_port].over_report(0, 3);
      env.egress[mc_port].over_report(MC_AREA_INDEX, 1);
      env.wait_slots(30);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        int expected = group == uc_port / NUM_OUTPUTS || group == mc_group;
        if (env.model.counter[group][CNT_EGRESS_OVERFLOW] != expected)
          tb_error($sformatf("the model expects %0d egress overflows in instance %0d, the test made %0d",
                             env.model.counter[group][CNT_EGRESS_OVERFLOW], group, expected));
        env.apb.read(group, REG_IRQ_STATUS, data);
        if (data[IRQ_EGRESS_OVERFLOW] !== 1'(expected))
          tb_error($sformatf("instance %0d IRQ_STATUS.EGRESS_OVERFLOW reads %b, expected %0d", group,
                             data[IRQ_EGRESS_OVERFLOW], expected));
        env.apb.read(group, REG_COUNTERS + 4 * CNT_EGRESS_OVERFLOW, data);
        tb_info($sformatf("instance %0d CNT_EGRESS_OVERFLOW reads %0d", group, data));
      end
      if (env.vif.irq !== 1'b1) tb_error("irq_o low after an egress overflow");

      // the unicast area restarts at the reported total and takes traffic again
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].dest_mask[uc_port] = 1'b1;
      for (int row = 0; row < NUM_INPUTS; row += 3) env.ingress[row].enqueue_unicast(uc_port, 0, 1, 6);
      env.wait_slots(400);
      env.sources_on = 0;
      env.wait_drained(drain_timeout);
      env.check_counters();
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.write(group, REG_IRQ_STATUS, 32'h1 << IRQ_EGRESS_OVERFLOW);
        env.model.irq[group][IRQ_EGRESS_OVERFLOW] = 1'b0;
        env.model.irq[group][IRQ_DRAIN_DONE] = 1'b0;
        env.apb.write(group, REG_IRQ_STATUS, 32'h1 << IRQ_DRAIN_DONE);
      end
      env.wait_slots(2);
      if (env.vif.irq !== 1'b0) tb_error("irq_o still high after the overflow status was cleared");
    endtask

    // Fence one crosspoint by a double error in the next link word its
    // bank writes. With the scrubber off that write is the enqueue of the
    // row's next cell behind a queued one, so only the row's field fails.
    // The fence slot is not seen outside: the output is followed loosely,
    // and a store command without the crosspoint's bit shows the fence.
    task inject_link_double(int group, int row, int output_number, int bit_index);
      logic [31:0] request = '0;
      int port = group * NUM_OUTPUTS + output_number;
      env.model.sched_loose[port] = 1;
      env.model.fence_risk[env.model.xp_index(port, row)] = 1;
      request[0] = 1'b1;
      request[2] = 1'b1;
      request[15:8] = 8'((row / BANK_ROWS) * NUM_OUTPUTS + output_number);
      request[23:16] = 8'(bit_index);
      env.apb.write(group, REG_ERR_INJECT, request);
    endtask

    // Poll FENCE until the crosspoint shows, then hand the fence to the model
    task wait_fence(int group, int row, int output_number, int pointer_memory);
      logic [31:0] fences = '0;
      logic [31:0] data;
      int port = group * NUM_OUTPUTS + output_number;
      int xp = env.model.xp_index(port, row);
      for (int attempt = 0; attempt < 200 && !fences[row]; attempt++) begin
        env.wait_slots(2);
        read_register(group, REG_FENCE + 8 * output_number, fences);
      end
      if (fences != (32'h1 << row)) begin
        tb_error($sformatf("FENCE[%0d] of instance %0d reads %h, expected row %0d alone", output_number, group, fences, row));
        return;
      end
      if (!env.model.fenced[xp]) begin
        env.model.fenced[xp] = 1;
        env.model.fenced_count[port]++;
      end
      env.model.fence_risk[xp] = 0;
      read_register(group, REG_RAM_ERROR_CAPTURE, data);
      if (!data[31] || data[30] !== 1'(pointer_memory) || data[21:16] != 6'(row) || data[11:8] != 4'(output_number))
        tb_error($sformatf("RAM_ERROR_CAPTURE reads %h, expected row %0d output %0d %s memory", data, row,
                           output_number, pointer_memory ? "pointer" : "link"));
      tb_info($sformatf("crosspoint (row %0d, output %0d) of instance %0d fenced, word %0d, %0d cells queued there",
                        row, output_number, group, data[7:0], env.model.slices.live_in(group, row, output_number)));
      env.model.irq[group][4] = 1'b1;
      env.model.counter_min[group][CNT_RAM_DOUBLE] = 1;
      env.model.counter_max[group][CNT_RAM_DOUBLE] = 1;
    endtask

    // A dequeue that meets the error is refused and its cell stays with the
    // crosspoint, counted lost or not
    function void lost_range(int group, int lost_before);
      int lost = env.model.counter[group][CNT_CELLS_LOST] - lost_before;
      tb_info($sformatf("the model counts %0d cells lost with the fenced crosspoint", lost));
      env.model.counter_min[group][CNT_CELLS_LOST] = lost > 0 ? env.model.counter[group][CNT_CELLS_LOST] - 1 : 0;
      env.model.counter_max[group][CNT_CELLS_LOST] = env.model.counter[group][CNT_CELLS_LOST];
    endfunction

    // A double error written by the first departure after the injection is
    // armed: the scrubber is off and the bank's only traffic is the row's
    // unicast cells to the output, held while it is armed. In the link
    // memory that write is the departure's free-list push, and the pop that
    // later reaches the word fences the crosspoint. In the pointer memory it
    // is the new head, and the next dequeue fences it.
    task fence_by_departure(int group, int row, int output_number, bit pointer_memory);
      int port = group * NUM_OUTPUTS + output_number;
      logic [31:0] request = '0;
      for (int other = 0; other < NUM_GROUPS; other++) env.apb.write(other, REG_SCRUB_CTRL, 32'h0);
      // every location of the crosspoint used once, so the free list is long
      env.ingress[row].enqueue_unicast(port, 0, 2, 2 * XP_DEPTH);
      env.wait_slots(2 * XP_DEPTH + 40);

      env.cfg.drain_ppm[port][0] = 0;
      env.ingress[row].enqueue_unicast(port, 0, 2, 12);
      env.wait_slots(40);
      env.model.sched_loose[port] = 1;
      env.model.fence_risk[env.model.xp_index(port, row)] = 1;
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) env.model.loose_until[row][port * NUM_SUBPORTS + subport] = 1 << 30;
      request[0] = 1'b1;
      request[1] = pointer_memory;
      request[2] = 1'b1;
      request[15:8] = 8'((row / BANK_ROWS) * NUM_OUTPUTS + output_number);
      request[23:16] = 8'd1;
      env.apb.write(group, REG_ERR_INJECT, request);
      env.cfg.drain_ppm[port][0] = 1000000;
      env.ingress[row].enqueue_unicast(port, 0, 2, 3 * XP_DEPTH);
      wait_fence(group, row, output_number, pointer_memory);
    endtask

    // The resync of the output reinitializes the fenced crosspoint, and the
    // model follows it exactly again
    task recover_by_resync(int group, int row, int output_number);
      int port = group * NUM_OUTPUTS + output_number;
      int lost_before = env.model.counter[group][CNT_CELLS_LOST];
      env.drain_request(group, DRAIN_RESYNC, port, 0);
      env.wait_drains_idle(drain_wait);
      lost_range(group, lost_before);
      env.model.sched_loose[port] = 0;
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) env.model.loose_until[row][port * NUM_SUBPORTS + subport] = -1;
    endtask

    task expect_no_violation();
      logic [31:0] data;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.read(group, REG_COUNTERS + 4 * CNT_VIOLATION, data);
        if (data != 0 || env.model.counter[group][CNT_VIOLATION] != 0)
          tb_error($sformatf("instance %0d CNT_VIOLATION reads %0d (model %0d), no compliant cell may be dropped", group,
                             data, env.model.counter[group][CNT_VIOLATION]));
      end
    endtask

    // Multicast load on every output of one instance: broadcasts from every
    // row outside the fenced row's bank, and the fenced row itself
    function void broadcast_load(int group, int row);
      for (int other = 0; other < NUM_INPUTS; other++) begin
        if (other / BANK_ROWS == row / BANK_ROWS && other != row) continue;
        feed_group[other] = group;
        feed_bitmap[other] = '0;
        feed_bitmap[other][NUM_OUTPUTS-1:0] = '1;
        feeding[other] = 1;
      end
    endfunction

    function void multicast_plan(int group, int row, int row_limit);
      for (int other_group = 0; other_group < NUM_GROUPS; other_group++)
        for (int other = 0; other < NUM_INPUTS; other++) begin
          plan.mc_area[other_group][other] = other_group == group ? MC_AREA_MAX : 0;
          plan.mc_limit[other_group][other] = 8;
        end
      plan.mc_limit[group][row] = row_limit;
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[group * NUM_OUTPUTS + output_number][area] = 32;
    endfunction

    // A double error fences a multicast crosspoint under broadcast load, and
    // the row is resized to a smaller area while every output of the
    // instance departs multicast cells. The reinit releases the fenced
    // crosspoint's addresses; their records wait for free lanes, and the
    // row's grant must not give the interface more than the new area.
    task test_resize_fence();
      int group = 1;
      int row = 9;
      int output_number = 2;
      int new_area = 4;
      int lost_before;
      int domain = MC_DOMAIN_BASE + group;
      set_modes("port");
      set_delays(2, 6);
      multicast_plan(group, row, MC_AREA_MAX);
      bring_up();
      for (int other = 0; other < NUM_GROUPS; other++) env.apb.write(other, REG_SCRUB_CTRL, 32'h0);
      broadcast_load(group, row);
      env.wait_slots(200);
      inject_link_double(group, row, output_number, 3);
      wait_fence(group, row, output_number, 0);
      env.wait_slots(100);

      lost_before = env.model.counter[group][CNT_CELLS_LOST];
      env.drain_request(group, DRAIN_RESIZE, row, new_area);
      while (!env.model.drains[group].idle() && env.model.drains[group].step != STEP_GRANT &&
             env.model.drains[group].step != STEP_HOLD) env.wait_slots(1);
      // every output of the instance decides a multicast cell while the
      // row's grants wait for the records
      begin
        int busy = 0;
        int slots = 0;
        while (env.model.drains[group].step == STEP_HOLD) begin
          env.wait_slots(1);
          slots++;
          if (env.model.mc_lanes_taken[group] == '1) busy++;
        end
        tb_info($sformatf("every output of instance %0d decided a multicast cell in %0d of the %0d slots of the hold", group,
                          busy, slots));
        if (busy * 10 < slots * 9) tb_error("the outputs were not kept busy with multicast cells during the hold");
      end
      lost_range(group, lost_before);
      tb_info($sformatf("resize applied in slot %0d with %0d release records of the reinit still to go",
                        env.model.drains[group].hold_base, env.model.reinit_records_pending(group, row)));
      env.wait_slots(200);
      if (env.model.reinit_records_pending(group, row) == 0)
        tb_info("every release record of the reinit went out under full multicast load");

      // lighter load lets the records out
      for (int other = 0; other < NUM_INPUTS; other++) if (other != row) feeding[other] = 0;
      env.wait_drains_idle(drain_wait);
      env.wait_slots(400);
      stop_feeding();
      env.wait_drained(drain_timeout);
      if (env.ingress[row].credit[domain] != new_area)
        tb_error($sformatf("input %0d holds %0d multicast credits of instance %0d after the resize to %0d", row,
                           env.ingress[row].credit[domain], group, new_area));
      expect_no_violation();
      begin
        logic [31:0] data;
        env.apb.read(group, REG_COUNTERS + 4 * CNT_CELLS_LOST, data);
        tb_info($sformatf("instance %0d CNT_CELLS_LOST reads %0d, the model %0d to %0d", group, data,
                          env.model.counter_min[group][CNT_CELLS_LOST], env.model.counter_max[group][CNT_CELLS_LOST]));
      end
    endtask

    // A multicast crosspoint fenced by a link double error and recovered by
    // a resync of its output: the queued copies are lost, the addresses
    // that only they held are released by the reinit. An early resync with
    // a short drain time meets copies of the fenced row's addresses still
    // queued elsewhere, whose last departure right after the reinit is
    // deferred.
    task test_fence_resync(bit early);
      int group = 2;
      int row = 3;
      int output_number = 1;
      int port = group * NUM_OUTPUTS + output_number;
      int lost_before;
      set_modes("random");
      set_delays(2, 8);
      multicast_plan(group, row, 12);
      // W + R - 3 for the 17 domains of an input in one instance
      if (early) for (int other = 0; other < NUM_GROUPS; other++) plan.drain_time[other] = 45;
      bring_up();
      for (int other = 0; other < NUM_GROUPS; other++) env.apb.write(other, REG_SCRUB_CTRL, 32'h0);
      broadcast_load(group, row);
      for (int other = 0; other < NUM_INPUTS; other += 2) feeding[other] = 0;
      feeding[row] = 1;
      env.wait_slots(200);
      inject_link_double(group, row, output_number, 6);
      wait_fence(group, row, output_number, 0);
      if (!early) env.wait_slots(100);
      lost_before = env.model.counter[group][CNT_CELLS_LOST];
      env.drain_request(group, DRAIN_RESYNC, port, 0);
      env.wait_drains_idle(drain_wait);
      lost_range(group, lost_before);
      env.wait_slots(300);
      stop_feeding();
      env.wait_drained(drain_timeout);
      expect_no_violation();
    endtask

    // Resyncs of a row in an instance that does not own its port cover the
    // row alone, and need no empty queues: the row's multicast copies keep
    // departing while its grants go out, and the release of each one that
    // departs in a slot of those grants is deferred
    task test_resync_deferred();
      int group = 2;
      int row = 1;
      set_modes("port");
      set_delays(2, 6);
      multicast_plan(group, row, MC_AREA_MAX);
      for (int other = 0; other < NUM_GROUPS; other++) plan.drain_time[other] = 60;
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        for (int area = 0; area < NUM_SUBPORTS; area++) plan.eg_limit[group * NUM_OUTPUTS + output_number][area] = 4;
      bring_up();
      for (int other = 0; other < NUM_INPUTS; other++) begin
        feed_group[other] = group;
        feed_bitmap[other] = '0;
        feed_bitmap[other][NUM_OUTPUTS-1:0] = other == row ? 4'b0011 : 4'b1100;
        feeding[other] = other == row || other % 3 == 0;
      end
      // unicast beside them keeps the outputs' turns shared
      for (int other = 4; other < NUM_INPUTS; other += 4) begin
        env.ingress[other].source = SOURCE_UNIFORM;
        env.ingress[other].load_ppm = 300000;
        env.ingress[other].dest_mask = '0;
        env.ingress[other].dest_mask[group * NUM_OUTPUTS +: NUM_OUTPUTS] = '1;
      end
      env.sources_on = 1;
      env.wait_slots(200);
      for (int round = 0; round < 6; round++) begin
        // slow egress areas keep the row's copies queued through the drain time
        for (int output_number = 0; output_number < 2; output_number++)
          env.cfg.drain_ppm[group * NUM_OUTPUTS + output_number][MC_AREA_INDEX] = 150000;
        env.wait_slots(40);
        env.drain_request(group, DRAIN_RESYNC, row, 0);
        env.wait_slots(plan.drain_time[group] - 10 + 2 * round);
        for (int output_number = 0; output_number < 2; output_number++)
          env.cfg.drain_ppm[group * NUM_OUTPUTS + output_number][MC_AREA_INDEX] = 1000000;
        env.wait_drains_idle(drain_wait);
        env.wait_slots(50);
      end
      env.sources_on = 0;
      stop_feeding();
      env.wait_slots(200);
      if (env.model.deferred_count == 0) tb_error("no multicast release was deferred by a grant of its row");
      expect_no_violation();
    endtask

    // A row's copies wait at a stopped egress area while another crosspoint
    // of the row is fenced under them. A resync of the fenced output
    // reinitializes that crosspoint in slot A, and the stopped area takes
    // one copy in slot A + 1, whose release is deferred. The row's
    // multicast domain is not revoked, so the deferred record shows in its
    // totals.
    task test_reinit_deferred();
      int group = 2;
      int row = 3;
      int fenced_output = 1;
      int fenced_port = group * NUM_OUTPUTS + fenced_output;
      int stopped_port = group * NUM_OUTPUTS + 3;
      int lost_before;
      int deferred_before;
      int apply_slot;
      set_modes("port");
      set_delays(2, 6);
      env.cfg.credit_delay[stopped_port] += env.cfg.header_delay[stopped_port];
      env.cfg.header_delay[stopped_port] = 0;
      multicast_plan(group, row, 12);
      plan.eg_limit[stopped_port][MC_AREA_INDEX] = 4;
      bring_up();
      for (int other = 0; other < NUM_GROUPS; other++) env.apb.write(other, REG_SCRUB_CTRL, 32'h0);
      feed_group[row] = group;
      feed_bitmap[row] = '0;
      feed_bitmap[row][fenced_output] = 1'b1;
      feed_bitmap[row][stopped_port % NUM_OUTPUTS] = 1'b1;
      feeding[row] = 1;
      env.cfg.drain_ppm[fenced_port][MC_AREA_INDEX] = 400000;
      env.wait_slots(100);
      inject_link_double(group, row, fenced_output, 5);
      env.cfg.drain_ppm[stopped_port][MC_AREA_INDEX] = 0;
      wait_fence(group, row, fenced_output, 0);
      env.wait_slots(20);

      lost_before = env.model.counter[group][CNT_CELLS_LOST];
      deferred_before = env.model.deferred_count;
      begin
        int started_before = env.model.drains[group].started;
        env.drain_request(group, DRAIN_RESYNC, fenced_port, 0);
        wait_running(group, started_before);
      end
      // one egress location frees in slot A, so one copy departs in A + 1
      apply_slot = env.model.drains[group].check_start;
      wait_until(apply_slot);
      env.cfg.drain_ppm[stopped_port][MC_AREA_INDEX] = 1000000;
      wait_until(apply_slot + 1);
      env.cfg.drain_ppm[stopped_port][MC_AREA_INDEX] = 0;
      env.wait_drains_idle(drain_wait);
      lost_range(group, lost_before);
      tb_info($sformatf("resync of port %0d applied in slot %0d, %0d multicast releases deferred since", fenced_port,
                        apply_slot, env.model.deferred_count - deferred_before));
      if (env.model.deferred_count == deferred_before)
        tb_error("no multicast release was deferred after the reinit");
      env.wait_slots(100);
      env.cfg.drain_ppm[stopped_port][MC_AREA_INDEX] = 1000000;
      env.wait_slots(200);
      stop_feeding();
      env.wait_drained(drain_timeout);
      expect_no_violation();
    endtask

    // A double error written by the first departure after the injection,
    // in the link memory or in the pointer memory
    task test_unicast_double(bit pointer_memory);
      int group = 3;
      int row = 5;
      int output_number = 0;
      int port = group * NUM_OUTPUTS + output_number;
      int domain;
      set_modes("port");
      set_delays(2, 4);
      plan.uc_limit[port] = 8;
      plan.eg_limit[port][0] = 4;
      bring_up();
      domain = env.cfg.uc_domain_of(port, 0);
      fence_by_departure(group, row, output_number, pointer_memory);
      env.wait_slots(50);
      recover_by_resync(group, row, output_number);
      env.ingress[row].enqueue_unicast(port, 0, 2, 2 * XP_DEPTH);
      env.wait_slots(2 * XP_DEPTH + 100);

      // With the egress stopped the output sends its area's credit
      env.cfg.drain_ppm[port][0] = 0;
      env.ingress[row].enqueue_unicast(port, 0, 2, env.cfg.eg_limit[port][0] + 4);
      env.wait_slots(60);
      tb_info($sformatf("port %0d sends %0d cells into its stopped egress area of limit %0d after the recovery", port,
                        env.egress[port].buffer[0].size(), env.cfg.eg_limit[port][0]));
      if (env.egress[port].buffer[0].size() != env.cfg.eg_limit[port][0])
        tb_error($sformatf("port %0d sent %0d cells into a stopped egress area of limit %0d", port,
                           env.egress[port].buffer[0].size(), env.cfg.eg_limit[port][0]));
      env.cfg.drain_ppm[port][0] = 1000000;
      env.wait_slots(60);
    endtask

    // An input on standby holds part of its multicast credits while copies
    // of its cells wait behind stopped egress areas of the last group, whose
    // multicast domain the coalescer revokes last. A marker with a CRC error
    // resyncs the row in all four instances at once, so every domain of the
    // input is frozen and the drain time is the rule's minimum for that. The
    // copies leave around the grant slots of the row, deferring releases.
    task test_crc_resync_inflight();
      int group = NUM_GROUPS - 1;
      int row = 2;
      int domain = MC_DOMAIN_BASE + group;
      int repeats = 2 * NUM_DOMAINS;
      int rounds = 4;
      int period;
      int drain_time;
      int deferred_before;
      set_modes("random");
      set_delays(2, 10);
      mixed_multicast(8, 8);
      plan.mc_area[group][row] = MC_AREA_MAX;
      plan.mc_limit[group][row] = MC_AREA_MAX;
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        plan.eg_limit[group * NUM_OUTPUTS + output_number][MC_AREA_INDEX] = 1;
      period = plan.refresh_period[group];
      drain_time = repeats + (repeats + period - 2) / (period - 1);
      if (env.cfg.round_trip(row) > 3) drain_time += env.cfg.round_trip(row) - 3;
      for (int other = 0; other < NUM_GROUPS; other++) plan.drain_time[other] = drain_time;
      tb_info($sformatf("DRAIN_TIME %0d for the %0d domains of input %0d, round trip %0d", drain_time, NUM_DOMAINS, row,
                        env.cfg.round_trip(row)));
      bring_up();

      // unicast from the other inputs beside it
      set_sources(SOURCE_UNIFORM, 300000, 0, 3);
      set_multicast_load(0, 0);
      env.ingress[row].source = SOURCE_NONE;
      env.sources_on = 1;
      env.wait_slots(100);
      deferred_before = env.model.deferred_count;

      for (int round = 0; round < rounds; round++) begin
        int started_before = env.model.drains[group].started;
        int live_at_start;
        int apply_slot;
        int start = env.slot;

        // One-bit fan-outs over the four outputs: the first copy of each
        // output leaves, two more per output stay in the core
        for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
          env.cfg.drain_ppm[group * NUM_OUTPUTS + output_number][MC_AREA_INDEX] = 0;
        if (round > 0) env.ingress[row].set_active(env.slot + 1);
        env.wait_slots(2);
        for (int index = 0; index < 3 * NUM_OUTPUTS; index++) begin
          logic [BITMAP_W-1:0] bitmap = '0;
          bitmap[index % NUM_OUTPUTS] = 1'b1;
          env.ingress[row].enqueue(env.ingress[row].make_multicast(group, bitmap, 1 + round));
        end
        while (!env.ingress[row].idle() && env.slot - start < 200) env.wait_slots(1);
        if (!env.ingress[row].idle()) tb_error($sformatf("input %0d did not send its multicast cells", row));
        env.wait_slots(4);

        // standby, and the first marker carries a CRC error
        env.ingress[row].marker_crc_errors = 1;
        env.ingress[row].set_standby(env.slot + 1);
        wait_running(group, started_before);
        live_at_start = env.model.mc_live[group][row];
        apply_slot = env.model.drains[group].check_start;
        tb_info($sformatf("round %0d: resync from slot %0d, %0d addresses live, %0d credits held, apply in slot %0d",
                          round, env.model.drains[group].start_slot, live_at_start, env.ingress[row].credit[domain],
                          apply_slot));
        if (live_at_start == 0)
          tb_error($sformatf("round %0d: no multicast copy of input %0d in the core at the resync", round, row));
        if (env.ingress[row].credit[domain] == 0)
          tb_error($sformatf("round %0d: input %0d holds no multicast credit at the resync", round, row));

        // each round opens the egress areas three slots later
        wait_until(apply_slot - 6 + 3 * round);
        for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
          env.cfg.drain_ppm[group * NUM_OUTPUTS + output_number][MC_AREA_INDEX] = 1000000;
        env.wait_drains_idle(drain_wait);
        env.wait_slots(100);
        if (env.ingress[row].credit[domain] != env.cfg.domain_limit(row, domain))
          tb_error($sformatf("round %0d: input %0d holds %0d credits of domain %0d after the resync, limit %0d", round,
                             row, env.ingress[row].credit[domain], domain, env.cfg.domain_limit(row, domain)));
      end

      tb_info($sformatf("%0d multicast releases deferred in %0d rounds", env.model.deferred_count - deferred_before,
                        rounds));
      if (env.model.deferred_count == deferred_before)
        tb_error("no multicast release was deferred by a grant of the row");
      env.ingress[row].set_active(env.slot + 1);
      env.wait_slots(100);
      env.sources_on = 0;
    endtask
  endclass
endpackage
