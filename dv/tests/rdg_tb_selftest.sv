// Self-test of the testbench models against hand-worked cases

module rdg_tb_selftest;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  function automatic logic [32:0] update_word(int domain, int total, bit revoke, bit spoil = 0);
    egress_header_t header = '0;
    logic [32:0] word;
    header.update.revoke = revoke;
    header.update.domain = DOMAIN_FIELD_W'(domain);
    header.update.total = TOTAL_W'(total);
    word = header;
    word[7:0] = egress_crc_of(word[32:8]) ^ (spoil ? 8'h10 : 8'h00);
    return word;
  endfunction

  // Checks that must fail. Their errors are counted apart from the run's,
  // and quietly, because the runner fails a log with any error line.
  int unsigned saved_errors;
  int unsigned saved_print_limit;

  function automatic void quiet_begin();
    saved_errors = error_count;
    saved_print_limit = error_print_limit;
    error_count = 1000;
    error_print_limit = 0;
  endfunction

  function automatic int quiet_end();
    int caught = error_count - 1000;
    error_count = saved_errors;
    error_print_limit = saved_print_limit;
    return caught;
  endfunction

  task automatic expect_int(string what, int seen, int expected);
    if (seen != expected) tb_error($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endtask

  // Phase counter from a reset release: one strobe level a clock ('1' or
  // '0') in, one phase a clock ('-' for a waiting clock) out
  function automatic string phase_trace(string strobes, output int first, output int counted);
    rdg_slot_tracker timer = new();
    string phases = "";
    first = 0;
    counted = 0;
    for (int clock = 0; clock < strobes.len(); clock++) begin
      int phase = timer.next_clock(clock == 0);
      strobe_edge_e kind = timer.sample(strobes[clock] == "1", 0);
      phases = {phases, phase < 0 ? "-" : $sformatf("%0d", phase)};
      if (kind == EDGE_FIRST) first++;
      if (kind == EDGE_OUT_OF_PHASE) counted++;
    end
    return phases;
  endfunction

  task automatic expect_phases(string what, string strobes, string expected, int expected_counted);
    int first, counted;
    string phases = phase_trace(strobes, first, counted);
    if (phases != expected) tb_error($sformatf("%s: phases %s, expected %s", what, phases, expected));
    expect_int({what, ": first edges"}, first, strobes.len() > 0 && strobes != {strobes.len(){"0"}});
    expect_int({what, ": edges counted"}, counted, expected_counted);
  endtask

  // Declarations with initial values must be automatic, so the body is a task
  task automatic run_all();
    rdg_cfg cfg = new();
    rdg_data_slice_model slices = new();
    rdg_ingress_model link = new(2, cfg, 1);
    rdg_egress_model egress = new(3, cfg, 2);
    rdg_ref_model model = new(cfg, slices);
    logic [NUM_OUTPUTS-1:0] fanout;
    cell_header_t header;
    int order[$];

    // CRC examples
    expect_int("CRC-8 of 123456", crc8_of(24'h123456), 'h57);
    expect_int("CRC-8 of 000000", crc8_of(24'h000000), 'h2B);
    expect_int("CRC-4 of 123", crc4_of(12'h123), 'hA);
    expect_int("CRC-4 of FFF", crc4_of(12'hFFF), 'h4);
    expect_int("egress CRC unmarked", egress_crc_of(25'h0_02A5_56), 'h01);
    expect_int("egress CRC marked", egress_crc_of(25'h1_02A5_56), 'h17);
    expect_int("egress CRC of a clear mark", egress_crc_of({1'b0, 24'h123456}), crc8_of(24'h123456));

    // Egress headers: the line card drops a bad CRC, the scoreboard catches
    // a wrong mark and a marked idle header
    begin
      logic [32:0] good_marked = 33'h1_02A5_5617;
      logic [32:0] good_unmarked = 33'h0_02A5_5601;
      logic [32:0] idle_marked = seal_egress(33'h1_0000_0000 | update_word(3, 4, 0));
      expect_int("sealed example", seal_egress(33'h1_02A5_5600) == good_marked, 1);
      quiet_begin();
      expect_int("marked header taken", egress.take_header(1, good_marked, 1), 1);
      expect_int("unmarked header taken", egress.take_header(1, good_unmarked, 1), 1);
      expect_int("checks of good headers", quiet_end(), 0);
      expect_int("marks received", egress.marks_received, 1);
      quiet_begin();
      expect_int("mark flipped under its CRC", egress.take_header(2, good_unmarked ^ 33'h1_0000_0000, 1), 0);
      expect_int("errors of a flipped mark", quiet_end(), 1);
      quiet_begin();
      expect_int("header of the 32-bit CRC", egress.take_header(2, {1'b1, good_unmarked[31:8], crc8_of(good_unmarked[31:8])}, 1), 0);
      expect_int("errors of a 32-bit CRC", quiet_end(), 1);
      expect_int("headers dropped", egress.headers_dropped, 2);
      quiet_begin();
      model.check_header_mark(0, null, 1, good_unmarked);
      model.check_header_mark(0, null, 0, update_word(3, 4, 0));
      expect_int("checks of unmarked headers", quiet_end(), 0);
      quiet_begin();
      model.check_header_mark(0, null, 1, good_marked);
      expect_int("errors of a wrong mark", quiet_end(), 1);
      quiet_begin();
      model.check_header_mark(0, null, 0, idle_marked);
      expect_int("errors of a marked idle header", quiet_end(), 1);
      quiet_begin();
      link.apply_update(idle_marked ^ 33'h1_0000_0000);
      expect_int("update with a bad CRC dropped", link.bad_updates, 1);
      link.bad_updates = 0;
      void'(quiet_end());
    end

    // Ingress credits: running totals, wrap, revoke, bad CRC
    link.apply_update(update_word(5, 3, 0));
    expect_int("credit after total 3", link.credit[5], 3);
    link.apply_update(update_word(5, 3, 0));
    expect_int("credit after a repeated total", link.credit[5], 3);
    link.last_total[6] = 250;
    link.apply_update(update_word(6, 4, 0));
    expect_int("credit across the wrap", link.credit[6], 10);
    link.apply_update(update_word(5, 7, 1));
    expect_int("credit after revoke", link.credit[5], 0);
    expect_int("last total after revoke", link.last_total[5], 7);
    link.apply_update(update_word(5, 9, 0));
    expect_int("credit after grant", link.credit[5], 2);
    link.apply_update(update_word(5, 20, 0, 1));
    expect_int("credit after a bad CRC", link.credit[5], 2);
    expect_int("bad updates", link.bad_updates, 1);

    // Credit delay line: an update of slot 10 with a delay of 3 counts in slot 13
    cfg.credit_delay[2] = 3;
    link.receive_update(10, update_word(7, 1, 0));
    link.apply_due_updates(12);
    expect_int("credit before the delay", link.credit[7], 0);
    link.apply_due_updates(13);
    expect_int("credit after the delay", link.credit[7], 1);

    // Header delay line and credit use
    cfg.port_enable = '1;
    cfg.header_delay[2] = 4;
    link.credit[cfg.uc_domain_of(9, 0)] = 1;
    link.enqueue_unicast(9, 0, 0, 2);
    link.send(20);
    link.send(21);
    expect_int("cells sent with one credit", link.sent, 1);
    if (link.arriving(23) != null) tb_error("header arrived before its delay");
    if (link.arriving(24) == null) tb_error("header did not arrive after its delay");

    // Egress reports: changed areas first, then round robin
    for (int slot = 0; slot < 5; slot++) egress.make_field(slot);
    egress.freed_total[3] = 1;
    egress.freed_total[1] = 2;
    for (int slot = 5; slot < 9; slot++) egress.make_field(slot);
    foreach (egress.field_line[position]) begin
      egress_field_t field = egress.field_line[position].word;
      order.push_back(field.area);
      if (!field_check_good(egress.field_line[position].word)) tb_error("egress field with a bad check");
    end
    if (order != '{0, 1, 2, 3, 4, 1, 3, 4, 0})
      tb_error($sformatf("egress report order %p", order));

    // Arrival checks in order
    header = '0;
    header.group = 1;
    header.bitmap = 16'h0002;
    header.subport = 2;
    header.cls = 3;
    header = seal_header(header);
    cfg.port_enable = '1;
    cfg.subport_mode[NUM_OUTPUTS + 1] = 1;
    expect_int("domain not granted", model.evaluate(1, 4, header, fanout), FATE_DROP);
    expect_int("not granted count", model.counter[1][CNT_DISABLED_INPUT], 1);
    model.granted[4][(NUM_OUTPUTS + 1) * NUM_SUBPORTS + 2] = 1;
    expect_int("good unicast", model.evaluate(1, 4, header, fanout), FATE_ACCEPT);
    expect_int("fan-out", fanout, 2);
    expect_int("header for another group", model.evaluate(0, 4, header, fanout), FATE_NONE);
    model.uc_occ[model.xp_index(NUM_OUTPUTS + 1, 4)][2] = XP_DEPTH / 4;
    expect_int("full area", model.evaluate(1, 4, header, fanout), FATE_VIOLATION);
    expect_int("violations", model.counter[1][CNT_VIOLATION], 1);
    expect_int("capture", model.violation_capture[1], 32'h8004_0102);
    cfg.port_enable[NUM_OUTPUTS + 1] = 1'b0;
    expect_int("disabled output", model.evaluate(1, 4, header, fanout), FATE_DROP);
    expect_int("disabled output count", model.counter[1][CNT_DISABLED_OUTPUT], 1);
    cfg.port_enable[4] = 1'b0;
    expect_int("disabled input", model.evaluate(1, 4, header, fanout), FATE_DROP);
    expect_int("disabled input count", model.counter[1][CNT_DISABLED_INPUT], 2);
    cfg.port_enable = '1;
    header.crc ^= 8'h80;
    expect_int("bad CRC", model.evaluate(3, 4, header, fanout), FATE_DROP);
    expect_int("CRC count", model.crc_input[3][4], 1);
    header.bitmap = 16'h0006;
    header = seal_header(header);
    expect_int("two bits", model.evaluate(1, 4, header, fanout), FATE_DROP);
    header.bitmap = 16'h1000;
    header = seal_header(header);
    expect_int("high bit", model.evaluate(1, 4, header, fanout), FATE_DROP);
    expect_int("malformed count", model.counter[1][CNT_MALFORMED], 2);

    // Smooth WRR over rows 0 and 1 with weights 1 and 2: 1, 0, 1, 1, 0, 1
    begin
      rdg_ingress_model links[2];
      int picks[$];
      cfg.subport_mode[0] = 0;
      cfg.weight[0][0] = 1;
      cfg.weight[0][1] = 2;
      model.eg_waiting[0] = 0;
      cfg.eg_limit[0][0] = 255;
      for (int row = 0; row < 2; row++) begin
        rdg_cell item = new();
        item.input_port = row;
        item.port = 0;
        item.cls = 0;
        item.subport = 0;
        repeat (8) model.enqueue_cell(0, item, 1);
      end
      repeat (6) begin
        choice_t choice = model.decide(0);
        picks.push_back(choice.row);
        model.advance_arbiter(0, choice.dest, choice.cls, choice.row);
      end
      if (picks != '{1, 0, 1, 1, 0, 1}) tb_error($sformatf("WRR order %p", picks));
    end

    // Crosspoint contexts: start rows, equal weights in the tie order, and a
    // parity error read back with the fallback pointer
    begin
      rdg_class_model classes = model.classes;
      int weight[NUM_INPUTS];
      int rows[$];
      int picks[$];
      int errors[$];
      for (int row = 0; row < NUM_INPUTS; row++) weight[row] = 1;
      if (NUM_INPUTS == 16) begin
        expect_int("start row of SP1 class 2", classes.contexts[1][1][2].start_row, 4);
        expect_int("start row of MC class 7", classes.contexts[1][4][7].start_row, 0);
        expect_int("start row of SP3 class 5", classes.contexts[1][3][5].start_row, 11);
        rows = '{0, 3, 4, 9};
        repeat (8) begin
          int row = classes.pick_row(1, 1, 2, rows, weight);
          picks.push_back(row);
          void'(classes.advance_rows(1, 1, 2, row, rows, weight));
        end
        if (picks != '{4, 9, 0, 3, 4, 9, 0, 3}) tb_error($sformatf("context order %p", picks));
        picks.delete();
        rows = '{0, 1, 2, 3};
        classes.arm_injection(1, 5, 0, 2);
        for (int decision = 0; decision < 12; decision++) begin
          int row = classes.pick_row(1, 0, 0, rows, weight);
          picks.push_back(row);
          errors.push_back(classes.advance_rows(1, 0, 0, row, rows, weight));
          if (decision == 3) classes.arm_injection(1, classes.context_word_bits() - 1, 0, 2);
          if (decision == 7) classes.arm_injection(1, classes.context_word_bits(), 0, 2);
        end
        if (picks != '{0, 0, 1, 2, 3, 1, 0, 2, 3, 0, 1, 2} || errors != '{0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0})
          tb_error($sformatf("context parity picks %p, errors %p", picks, errors));
        expect_int("context word bits", classes.context_word_bits(), 212);
      end
    end

    // Marking measures and rule at port 5: row 0 holds three class 5 cells,
    // row 1 one, so N = 2 for both heads, A = 3 for row 0 and row 1 is last
    begin
      rdg_cell heads[2];
      mark_measure_t measure;
      bit contended, backlogged;
      int port = NUM_OUTPUTS + 1;
      for (int row = 0; row < 2; row++)
        repeat (row == 0 ? 3 : 1) begin
          rdg_cell item = new();
          item.input_port = row;
          item.port = port;
          item.cls = 5;
          item.subport = 0;
          model.enqueue_cell(1, item, 4'b0010);
          if (heads[row] == null) heads[row] = item;
        end
      measure = model.measure_mark(port, heads[0]);
      expect_int("contention of row 0", measure.contention, 2);
      expect_int("backlog of row 0", measure.backlog, 3);
      expect_int("row 0 not last", measure.last, 0);
      model.marks.live[port] = '{mc_backlog: 8'd0, uc_backlog: 8'd3, contention: 8'd3, class_mask: 8'h20};
      expect_int("backlog at its threshold marks", model.marks.predict(port, 0, 5, measure, contended, backlogged), 1);
      expect_int("contention below its threshold", contended, 0);
      expect_int("class masked out", model.marks.predict(port, 0, 4, measure, contended, backlogged), 0);
      measure = model.measure_mark(port, heads[1]);
      expect_int("contention of row 1", measure.contention, 2);
      expect_int("row 1 last", measure.last, 1);
      expect_int("last cell not marked for backlog", model.marks.predict(port, 0, 5, measure, contended, backlogged), 0);
      model.marks.live[port].contention = 8'd2;
      expect_int("contention at its threshold marks", model.marks.predict(port, 0, 5, measure, contended, backlogged), 1);
      model.mark_measure[port] = measure;
      quiet_begin();
      model.check_header_mark(port, heads[1], 1, seal_egress(33'h1_0000_1400));
      expect_int("checks of a right mark", quiet_end(), 0);
      quiet_begin();
      model.check_header_mark(port, heads[1], 1, seal_egress(33'h0_0000_1400));
      expect_int("errors of a missing mark", quiet_end(), 1);
      expect_int("CNT_MARKED of the model", model.marks.cnt_marked[port], 2);
      expect_int("marks of the flow", model.marks.flow_marked(1, port), 2);
      expect_int("contention marks of the flow", model.marks.flow_contention(1, port, 0, 5), 2);
    end

    // Phase counter, cases worked by hand from the slot rules
    expect_phases("free-running", "0000000000000000", "0123456701234567", 0);
    expect_phases("strobe in the first clock after reset", "1000000000000000", "0123456701234567", 0);
    expect_phases("first strobe in phase 3", "0001000000000000", "01234567---01234", 0);
    expect_phases("strobe in phase 5 of an aligned slot", "100000001000010000000000",
                  "0123456701234567-----012", 1);
    expect_phases("strobe in phase 7, then in a waiting clock", "100000000000000100100000000000",
                  "0123456701234567----------0123", 2);
    expect_phases("strobe held for 12 clocks from phase 2", "100000000011111111111100000",
                  "0123456701234567--012345670", 1);
    expect_phases("strobes three clocks apart", "10000000010010010000000000",
                  "0123456701234567-------012", 3);
    begin
      rdg_slot_tracker timer = new();
      void'(timer.next_clock(1));
      for (int clock = 1; clock <= 2; clock++) void'(timer.next_clock(0));
      expect_int("free-running phase 2, clocks to phase 0", timer.clocks_to(0), 6);
      expect_int("free-running phase 2, clocks to phase 2", timer.clocks_to(2), 8);
      expect_int("free-running, no waiting clock", timer.clocks_to(-1), -1);
      expect_int("a release 3 clocks on", timer.clocks_to(1, 3), 4);
      for (int clock = 3; clock <= 5; clock++) void'(timer.next_clock(0));
      expect_int("first edge in phase 5", timer.sample(1, 0), EDGE_FIRST);
      expect_int("edge in phase 5, its phase", timer.phase, 5);
      expect_int("edge in phase 5, clocks to phase 7", timer.clocks_to(7), 2);
      expect_int("edge in phase 5, clocks to a waiting clock", timer.clocks_to(-1), 3);
      expect_int("edge in phase 5, clocks to phase 0", timer.clocks_to(0), 8);
    end

    // Dynamic sharing, by hand: output port 1 in sub-port mode, row 2, U = 32
    begin
      rdg_share_model share = model.share;
      int xp = model.xp_index(1, 2);
      recall_offer_t item;
      int occupancy[NUM_XP][NUM_SUBPORTS];
      cfg.subport_mode[1] = 1;
      cfg.uc_limit[1] = 20;
      cfg.mc_area[0][2] = 0;
      cfg.live_enable[1] = 1;
      cfg.live_g[1] = 2;
      cfg.live_k[1] = 1;
      expect_int("G from the field", share.guarantee(xp), 2);
      share.apply_reset(xp);
      // F = 32 - 8 = 24, T = 2 + 24 * 2 = 50: lend
      expect_int("lend counts 2", share.depart(xp, 0, 10), 2);
      expect_int("loan raises A", share.alloc[xp][0], 3);
      expect_int("CNT_LOAN", share.cnt_loan[1], 1);
      // A_0 = 20, others 2: F = 6, T = 2 + 12 = 14, so take
      share.alloc[xp][0] = 20;
      expect_int("take counts 0", share.depart(xp, 0, 11), 0);
      expect_int("take-back lowers A", share.alloc[xp][0], 19);
      expect_int("CNT_TAKE", share.cnt_take[1], 1);
      // UC_LIMIT 10 with A_0 = 10: F = 16, T = 34, at the limit so neither
      cfg.uc_limit[1] = 10;
      share.alloc[xp][0] = 10;
      expect_int("neither counts 1", share.depart(xp, 0, 12), 1);
      expect_int("neither keeps A", share.alloc[xp][0], 10);
      // the guarantee is clamped by U / 4 and by UC_LIMIT
      cfg.live_g[1] = 8;
      cfg.mc_area[0][2] = 16;
      expect_int("G clamped to U / 4", share.guarantee(xp), 4);
      cfg.uc_limit[1] = 3;
      expect_int("G clamped to UC_LIMIT", share.guarantee(xp), 3);
      cfg.uc_limit[1] = 20;
      cfg.mc_area[0][2] = 0;
      cfg.live_g[1] = 2;
      // grant to max(G, n), then the apply reset
      share.alloc[xp][1] = 9;
      share.grant(xp, 1, 5);
      expect_int("grant to the occupancy", share.alloc[xp][1], 5);
      share.grant(xp, 1, 0);
      expect_int("grant to G", share.alloc[xp][1], 2);
      share.alloc[xp][3] = 7;
      share.apply_reset(xp);
      expect_int("apply reset", share.alloc[xp][3], 2);
      // a sharing crosspoint is full at its allocation
      model.granted[2][1 * NUM_SUBPORTS + 3] = 1;
      cfg.port_enable[1] = 1;
      cfg.port_enable[2] = 1;
      header = '0;
      header.cell_type = CELL_UNICAST;
      header.group = 0;
      header.bitmap = '0;
      header.bitmap[1] = 1'b1;
      header.subport = 3;
      header = seal_header(header);
      model.uc_occ[xp][3] = 2;
      expect_int("full at the allocation", model.evaluate(0, 2, header, fanout), FATE_VIOLATION);
      model.uc_occ[xp][3] = 1;
      expect_int("room below the allocation", model.evaluate(0, 2, header, fanout), FATE_ACCEPT);
      model.uc_occ[xp][3] = 0;
      // a look marks a granted, idle domain above G; an arrival clears it
      share.alloc[xp][3] = 5;
      share.granted[xp][3] = 1;
      cfg.recall_idle[0] = 2;
      share.slot_end(20, 1, occupancy);
      expect_int("no look after one slot", share.mark[xp][3], 0);
      share.slot_end(21, 1, occupancy);
      expect_int("look marks", share.mark[xp][3], 1);
      share.slot_end(22, 1, occupancy);
      item = share.offer(0);
      expect_int("offer by the marks of two slots before", item.valid, 1);
      expect_int("offered sub-port", item.subport, 3);
      share.arrival(xp, 3);
      share.slot_end(23, 1, occupancy);
      expect_int("arrival clears the mark", share.mark_holds(item), 0);
      share.alloc[xp][2] = 4;
      share.granted[xp][2] = 1;
      share.slot_end(24, 1, occupancy);
      share.slot_end(25, 1, occupancy);
      expect_int("the look after the arrival's marks again", share.mark[xp][3], 1);
      expect_int("look marks sub-port 2", share.mark[xp][2], 1);
      share.take_offer(0, '{1, 1, 2, 2});
      expect_int("pointer past the domain", share.recall_pointer[0], (1 * NUM_INPUTS + 2) * NUM_SUBPORTS + 3);
      share.revoke(xp, 2);
      expect_int("revoke clears the mark", share.mark[xp][2], 0);
      // a lone backlogged domain with G 2, k 1, U 32: T = 54 - 2A, so it
      // lends up to A = 18 = T and then departs with neither flag
      share.apply_reset(xp);
      begin
        int loans_before = share.cnt_loan[1];
        int counts = 0;
        for (int departure = 0; departure < 20; departure++) counts += share.depart(xp, 0, 30 + departure);
        expect_int("settled allocation", share.alloc[xp][0], 18);
        expect_int("loans to settle", share.cnt_loan[1] - loans_before, 16);
        expect_int("credits returned", counts, 20 + 16);
      end
      // recall turns of instance 0 with DRAIN_TIME 3: the look of slot L
      // offers the domain to the recall of slot L + 2, whose check uses the
      // marks of L + 1; its revoke goes in L + 2 and its grant in L + 6
      begin
        rdg_drain_model drain = model.drains[0];
        int domain = 1 * NUM_SUBPORTS + 3;
        int look_slot = -1;
        int start_slot = -1;
        int grant_slot = -1;
        cfg.drain_time[0] = 3;
        model.uc_occ[xp][3] = 0;
        model.frozen[2][domain] = 0;
        model.granted[2][domain] = 1;
        share.apply_reset(xp);
        share.slot_end(38, 1, model.uc_occ);
        share.slot_end(39, 1, model.uc_occ);
        share.alloc[xp][3] = 5;
        share.granted[xp][3] = 1;
        // an arrival in the slot after the look drops the first recall
        for (int slot = 40; slot < 60; slot++) begin
          drain.slot_start(slot);
          if (drain.running && start_slot < 0) start_slot = slot;
          if (slot == look_slot + 1 && drain.recalls_dropped == 0) share.arrival(xp, 3);
          drain.slot_end(slot);
          if (start_slot >= 0 && !drain.running && grant_slot < 0) grant_slot = slot;
          begin
            bit marked_before = share.mark[xp][3];
            share.slot_end(slot, 1, model.uc_occ);
            if (share.mark[xp][3] && !marked_before && start_slot < 0) look_slot = slot;
          end
        end
        expect_int("recall dropped by its check", drain.recalls_dropped, 1);
        expect_int("recall started two slots after the look", start_slot - look_slot, 2);
        expect_int("recall grant slot", grant_slot - start_slot, 3 + 1);
        expect_int("CNT_RECALL", share.cnt_recall[1], 1);
        expect_int("recall froze the domain", model.frozen[2][domain], 1);
        expect_int("recall grant to G", share.alloc[xp][3], 2);
        expect_int("recall grant in place before its update", share.grant_placed[xp][3], 1);
        expect_int("sequencer busy from the start slot", drain.busy_from[drain.busy_from.size() - 1], start_slot);
      end
    end


    // Plane switch-over: the examples of the specification, the marker
    // rule, left and drained bits and register reads by clock
    begin
      rdg_plane_model plane = new(model.coverage);
      bit valids[NUM_INPUTS];
      logic [31:0] words[NUM_INPUTS];
      logic [31:0] marker_word = 32'h0000_002B;
      logic [31:0] cell_word;
      cell_header_t cell_header;
      int errors_before;
      expect_int("egress CRC of an idle header", egress_crc_of(25'h0_02A5_40), 'h63);
      expect_int("egress CRC of a drained idle header", egress_crc_of(25'h0_82A5_40), 'h68);
      expect_int("marker example", rdg_plane_model::is_marker(1, marker_word), 1);
      expect_int("marker with a group field", rdg_plane_model::is_marker(1, seal_header(32'h6000_0000)), 1);
      expect_int("marker with a bad CRC", rdg_plane_model::is_marker(1, marker_word ^ 32'h1), 0);
      expect_int("multicast with no bit", rdg_plane_model::is_marker(1, seal_header(32'h8000_0000)), 0);
      expect_int("marker not valid", rdg_plane_model::is_marker(0, marker_word), 0);

      // a marker counts nowhere, from an enabled or a disabled input
      for (int index = 0; index < NUM_COUNTERS; index++) model.counter[1][index] = 0;
      cfg.port_enable = '1;
      expect_int("marker at an enabled input", model.evaluate(1, 4, marker_word, fanout), FATE_NONE);
      cfg.port_enable[4] = 1'b0;
      expect_int("marker at a disabled input", model.evaluate(1, 4, marker_word, fanout), FATE_NONE);
      expect_int("bad marker at a disabled input", model.evaluate(1, 4, marker_word ^ 32'h1, fanout), FATE_DROP);
      expect_int("disabled count of the bad marker", model.counter[1][CNT_DISABLED_INPUT], 1);
      cfg.port_enable = '1;
      expect_int("bad marker at an enabled input", model.evaluate(1, 4, marker_word ^ 32'h1, fanout), FATE_DROP);
      expect_int("CRC count of the bad marker", model.counter[1][CNT_CRC_ERROR], 1);
      expect_int("no malformed count", model.counter[1][CNT_MALFORMED], 0);

      // slot 10: input 0 marker, input 1 idle, input 2 a cell of group 3,
      // input 3 a marker with a CRC error
      cell_header = '0;
      cell_header.group = 3;
      cell_header.bitmap[0] = 1'b1;
      cell_header = seal_header(cell_header);
      cell_word = cell_header;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        valids[row] = 1;
        words[row] = marker_word;
      end
      plane.take_headers(0, 9, 1, valids, words, '1, 70);
      expect_int("left after markers", plane.left[0], (1 << NUM_INPUTS) - 1);
      valids[1] = 0;
      words[2] = cell_word;
      words[3] = marker_word ^ 32'h100;
      plane.take_headers(0, 10, 1, valids, words, '1, 78);
      expect_int("marker sets, idle and a cell clear, a CRC error holds", plane.left[0], ((1 << NUM_INPUTS) - 1) & ~32'h6);
      plane.take_headers(0, 11, 0, valids, words, '1, 86);
      expect_int("ignored slot holds", plane.left[0], ((1 << NUM_INPUTS) - 1) & ~32'h6);
      plane.take_headers(0, 12, 2, valids, words, '1, 94);
      expect_int("uncertain slot marks the changed bits unknown", plane.left_unknown[0], 0);
      valids[1] = 1;
      plane.take_headers(0, 13, 2, valids, words, '1, 102);
      expect_int("uncertain slot with a change", plane.left_unknown[0], 32'h2);

      // drained: inputs 1 and 2 enabled with their bits clear, then disabled
      plane.evaluate(0, 13, '1, '0, '0, 102, 0);
      expect_int("drained with enabled inputs left clear", plane.drained[0], 0);
      plane.evaluate(0, 14, ~16'h6, 4'b0010, '0, 110, 0);
      expect_int("drained with those inputs disabled and column 1 busy", plane.drained[0], (1 << NUM_OUTPUTS) - 1 & ~4'b0010);
      expect_int("no rise with a column busy", plane.rises[0], 0);
      plane.evaluate(0, 15, ~16'h6, 4'b0000, '0, 118, 0);
      expect_int("rise of every drained bit", plane.rises[0], 1);
      plane.evaluate(0, 16, ~16'h6, 4'b0000, 4'b0001, 126, 0);
      expect_int("a column in doubt is unknown", plane.drained_unknown[0], 1);

      // reads by setup clock: the drained bits and the status from the
      // clock after phase 7, the left bits from phase 7
      plane.note_read(0, REG_PLANE_DRAINED, 118, 32'((1 << NUM_OUTPUTS) - 1) & ~32'h2);
      plane.note_read(0, REG_PLANE_DRAINED, 119, 32'((1 << NUM_OUTPUTS) - 1));
      plane.note_read(0, REG_PLANE_LEFT_LO, 77, 32'((1 << NUM_INPUTS) - 1));
      plane.note_read(0, REG_PLANE_LEFT_LO, 78, 32'((1 << NUM_INPUTS) - 1) & ~32'h6);
      plane.note_read(0, REG_PLANE_LEFT_HI, 78, 32'h0);
      plane.note_read(0, REG_IRQ_STATUS, 118, 32'h0);
      plane.note_read(0, REG_IRQ_STATUS, 119, 32'h400);
      plane.note_write(0, REG_IRQ_STATUS, 32'h400, 130);
      plane.note_read(0, REG_IRQ_STATUS, 131, 32'h400);
      plane.note_read(0, REG_IRQ_STATUS, 132, 32'h0);
      plane.check_reads(200);
      expect_int("reads checked", plane.reads_checked, 9);
      expect_int("reads wrong", plane.wrong, 0);
      quiet_begin();
      plane.note_read(0, REG_PLANE_DRAINED, 118, 32'((1 << NUM_OUTPUTS) - 1));
      plane.note_read(0, REG_IRQ_STATUS, 118, 32'h400);
      plane.check_reads(200);
      expect_int("errors of early reads", quiet_end(), 2);

      // bit 31 of the idle headers of the next slot
      plane.start_slot();
      plane.evaluate(0, 17, ~16'h6, 4'b0100, '0, 134, 0);
      quiet_begin();
      plane.check_idle_header(0, seal_egress(33'h0_8000_0000 | update_word(3, 4, 0)));
      plane.check_idle_header(2, update_word(3, 4, 0));
      expect_int("checks of good idle headers", quiet_end(), 0);
      quiet_begin();
      plane.check_idle_header(1, update_word(3, 4, 0));
      plane.check_idle_header(2, seal_egress(33'h0_8000_0000 | update_word(3, 4, 0)));
      expect_int("errors of wrong drained bits", quiet_end(), 2);
    end

    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  endtask

  initial run_all();
endmodule
