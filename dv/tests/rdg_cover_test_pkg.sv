// Chip-level tests for cover points that the other tests miss, chosen by +test=NAME

package rdg_cover_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  localparam int IRQ_XCH_DOUBLE = 5;

  class rdg_cover_test extends rdg_drain_test_pkg::rdg_drain_test;
    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
    endfunction

    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
      join_none
      case (name)
        "cover_drain_outcomes": test_drain_outcomes();
        "cover_errors": test_errors_beside_multicast();
        "cover_class_extremes": test_class_extremes();
        "cover_ram_banks": test_ram_banks();
        "cover_flush_banks": test_flush_banks();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish();
    endtask

    // Refused, direct and aborted requests of the operations that the drain
    // tests run only to completion
    task test_drain_outcomes();
      int port = 9;
      int row = 3;
      int disabled_port = 12;
      int group = owner_of(port);
      enables[disabled_port] = 1'b0;
      set_modes("port");
      set_delays(2, 6);
      plan.eg_limit[port][0] = 2;
      bring_up();
      for (int index = 0; index < NUM_GROUPS; index++) env.regs.set_drain_timeout(index, 150);
      set_sources(SOURCE_UNIFORM, 300000, 0, 1);
      keep_off(port);
      env.sources_on = 1;
      env.wait_slots(100);

      // refused: a port beyond the last
      env.drain_request(group, DRAIN_ENABLE, NUM_PORTS + 1, 0);
      env.drain_request(group, DRAIN_ENABLE, NUM_PORTS + 1, 1);
      env.drain_request(group, DRAIN_RESYNC, NUM_PORTS + 2, 0);

      // direct: an area it already has, a disable of a disabled port
      env.drain_request(group, DRAIN_RESIZE, row, env.cfg.mc_area[group][row]);
      request_all(DRAIN_ENABLE, disabled_port, 0);
      settle();

      // Cells of the row wait behind a stopped egress area, so a resize of
      // the row and then a disable of the port of the row both time out in
      // the instance that holds them.
      env.cfg.drain_ppm[port][0] = 0;
      env.ingress[row].enqueue_unicast(port, 0, 2, 6);
      env.wait_slots(60);
      env.drain_request(group, DRAIN_RESIZE, row, 2);
      env.wait_slots(plan.drain_time[0] + 150 + 20);
      request_all(DRAIN_ENABLE, row, 0);
      env.wait_slots(plan.drain_time[0] + 150 + 20);
      env.cfg.drain_ppm[port][0] = 1000000;
      settle();

      // the port of the row comes back where the disable was applied
      request_all(DRAIN_ENABLE, row, 1);
      settle();
      env.wait_slots(300);
      env.sources_on = 0;
    endtask

    // Header errors in the slots of valid multicasts, a broadcast with one
    // output out of egress credit, an egress report beyond the limit, the
    // status bit of an exchange double error set through IRQ_TEST, and a
    // header sent before its domain was granted
    task test_errors_beside_multicast();
      int disabled_port = 14;
      int blocked_port = 4;
      enables[disabled_port] = 1'b0;
      set_modes("random");
      set_delays(2, 12);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = 6;
          plan.mc_limit[group][row] = 6;
        end
      plan.eg_limit[blocked_port][MC_AREA_INDEX] = 1;

      // the grants wait DRAIN_TIME slots after the enable
      env.reset_chip();
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      env.regs.set_port_enable(enables);
      env.ingress[2].inject("no_credit", 9);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      set_sources(SOURCE_UNIFORM, 500000, 0, 3);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        env.ingress[row].multicast_ppm = 400000;
        env.ingress[row].broadcast_ppm = 500000;
      end
      env.sources_on = 1;
      env.wait_slots(200);

      // header faults while multicasts flow
      for (int round = 0; round < 8; round++) begin
        int row = (disabled_port + 1 + round) % NUM_INPUTS;
        env.ingress[row].inject("bad_crc", rng.below(NUM_PORTS));
        env.ingress[(row + 4) % NUM_INPUTS].inject("disabled", disabled_port);
        env.wait_slots(30);
      end

      // the multicast area of one output stops draining
      env.cfg.drain_ppm[blocked_port][MC_AREA_INDEX] = 0;
      env.wait_slots(300);
      env.cfg.drain_ppm[blocked_port][MC_AREA_INDEX] = 1000000;

      // reports beyond what was sent, while the areas are empty
      for (int port = 0; port < NUM_PORTS; port += 5) env.egress[port].overflow_pending = 1;
      env.wait_slots(200);

      // a test write of the exchange double-error bit
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.write(group, REG_IRQ_TEST, 32'(1) << IRQ_XCH_DOUBLE);
        env.model.irq[group][IRQ_XCH_DOUBLE] = 1'b1;
      end

      env.wait_slots(200);
      env.sources_on = 0;
    endtask

    // Class modes all strict, all weighted and mixed, with minimums of 0
    // and 255, every decision checked against the model
    task test_class_extremes();
      rdg_class_regs class_regs = new(env.apb, env.model.classes, env.mark_regs);
      set_modes("random");
      set_delays(2, 8);
      bring_up();
      for (int port = 0; port < NUM_PORTS; port++) begin
        bit [NUM_CLASSES-1:0] mode;
        int min_bw[NUM_CLASSES];
        case (port % 3)
          0: mode = '1;
          1: mode = '0;
          default: mode = 8'b1010_0101;
        endcase
        for (int cls = 0; cls < NUM_CLASSES; cls++) min_bw[cls] = rng.range(0, 40);
        min_bw[port % NUM_CLASSES] = 255;
        min_bw[(port + 3) % NUM_CLASSES] = 0;
        class_regs.write_output(port, mode, min_bw);
      end
      class_regs.commit();
      set_sources(SOURCE_UNIFORM, 900000, 0, NUM_CLASSES - 1);
      traffic(1500);
    endtask

    // A single-bit error in the link memory and one in the pointer memory of
    // every queue bank in turn, under traffic. Each bank is its own module
    // after elaboration, so its injection and scrub cover points count apart.
    task test_ram_banks();
      int injected[NUM_GROUPS];
      logic [31:0] data;
      set_modes("random");
      set_delays(2, 16);
      bring_up();
      set_sources(SOURCE_UNIFORM, 800000, 0, 3);
      env.sources_on = 1;
      env.wait_slots(300);

      for (int bank = 0; bank < NUM_BANK_GROUPS * NUM_OUTPUTS; bank++)
        for (int memory = 0; memory < 2; memory++) begin
          int group = (bank + memory) % NUM_GROUPS;
          logic [31:0] request = '0;
          request[0] = 1'b1;
          request[1] = memory[0];
          request[15:8] = 8'(bank);
          request[23:16] = 8'(rng.below(10));
          env.apb.write(group, REG_ERR_INJECT, request);
          injected[group]++;
          for (int attempt = 0; attempt < 50; attempt++) begin
            env.apb.read(group, REG_ERR_INJECT, data);
            if (!data[0]) break;
          end
          if (data[0]) tb_error($sformatf("instance %0d: ERR_INJECT of bank %0d still armed", group, bank));
          env.wait_slots(rng.range(40, 80));
        end
      env.sources_on = 0;

      // a corrupted word written again before any read is never counted
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.model.counter_min[group][CNT_RAM_SINGLE] = 0;
        env.model.counter_max[group][CNT_RAM_SINGLE] = 2 * injected[group];
      end
    endtask

    // One output of each column is disabled, and so flushed, while it holds
    // cells of every input group behind a stopped egress, so that the queue
    // bank of every input group and column discards. The outputs come back
    // after. The inputs of the flushed ports send nothing, because their own
    // disable would wait for cells that the stopped egress holds.
    task test_flush_banks();
      int ports[NUM_OUTPUTS];
      int discarded_before;
      for (int column = 0; column < NUM_OUTPUTS; column++)
        ports[column] = ((column + 1) % NUM_GROUPS) * NUM_OUTPUTS + column;
      set_modes("random");
      set_delays(2, 6);
      foreach (ports[index])
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[ports[index]][area] = 1;
      bring_up();
      foreach (ports[index]) begin
        for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[ports[index]][area] = 0;
        for (int row = 0; row < NUM_INPUTS; row++)
          if (!(row inside {ports}))
            env.ingress[row].enqueue_unicast(ports[index], row % NUM_SUBPORTS, row % NUM_CLASSES, 3);
      end
      env.wait_slots(80);

      discarded_before = env.model.discarded;
      foreach (ports[index]) begin
        enables[ports[index]] = 1'b0;
        request_all(DRAIN_ENABLE, ports[index], 0);
      end
      settle();
      if (env.model.discarded - discarded_before < NUM_INPUTS * NUM_OUTPUTS)
        tb_error($sformatf("the flushes discarded %0d cells, expected at least %0d",
                           env.model.discarded - discarded_before, NUM_INPUTS * NUM_OUTPUTS));

      foreach (ports[index]) begin
        for (int area = 0; area < NUM_AREAS; area++) env.cfg.drain_ppm[ports[index]][area] = 1000000;
        enables[ports[index]] = 1'b1;
        request_all(DRAIN_ENABLE, ports[index], 1);
      end
      settle();
      env.wait_slots(200);
    endtask
  endclass
endpackage
