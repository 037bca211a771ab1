// Testbench environment: the outside models on the chip pins, cycle by cycle

class rdg_env;
  virtual rdg_chip_if vif;
  rdg_cfg cfg;
  rdg_data_slice_model slices;
  rdg_ingress_model ingress[NUM_INPUTS];
  rdg_egress_model egress[NUM_PORTS];
  rdg_ref_model model;
  rdg_apb apb;
  rdg_regs regs;
  rdg_shape_regs shape_regs;
  rdg_mark_regs mark_regs;

  int cycle = -1;
  int slot = -1;
  int phase;
  rdg_slot_tracker tracker;
  bit sources_on;
  int watchdog_slots = 3000;
  int max_slots = 200000;
  int last_departure_slot;
  int last_delivered;

  // reset requests, in cycles
  int reset_assert_cycle = -1;
  int reset_release_cycle = -1;

  // Slot strobe program
  //   regular_strobes      one-clock strobe at phase 0 of every cfg.sync_every-th slot
  //   first_strobe_phase   after each reset release, the first strobe goes in the first
  //                        clock of that free-running phase (0 to 7) and the regular
  //                        strobes wait for it; -1 leaves it to the regular strobes
  //   strobe_pulse(at_cycle), strobe_hold(from_cycle, clocks) and
  //   strobe_train(from_cycle, period, count) drive the strobe high in later cycles,
  //                        on top of the regular strobes
  //   next_cycle_in_phase(wanted)   next cycle in that phase (-1: next waiting clock)
  //                        with no further rising edge, or -1 when none comes
  // phase is -1 in a waiting clock and slot goes up at every phase 0. The model
  // follows every edge: the aligned slot, and for an edge out of phase in
  // clock c IRQ_STATUS.SLOT_PHASE from clock c + 3 and CNT_SLOT_PHASE from
  // clock c + 4. At a negedge the model holds the registers of the clock
  // that begins there, and a test applies a clear of IRQ_STATUS at the end
  // of its access phase.
  bit regular_strobes = 1;
  int first_strobe_phase = -1;
  bit strobe_high[int];
  int strobe_high_clocks;
  bit last_edge_out_of_phase;

  longint unsigned seed;

  function new(virtual rdg_chip_if vif, longint unsigned seed);
    this.vif = vif;
    this.seed = seed;
    cfg = new();
    tracker = new();
    slices = new();
    model = new(cfg, slices);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      ingress[row] = new(row, cfg, seed * 1000 + row);
      model.ingress[row] = ingress[row];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      egress[port] = new(port, cfg, seed * 1000 + 500 + port);
      model.egress[port] = egress[port];
    end
    apb = new(vif, seed * 1000 + 999);
    apb.share = model.share;
    apb.plane = model.plane;
    regs = new(apb, cfg);
    regs.share = model.share;
    regs.plane = model.plane;
    mark_regs = new(apb, model);
    shape_regs = new(apb, model, mark_regs);
    if ($test$plusargs("no_exact_schedule")) model.check_scheduling = 0;
  endfunction

  function void drive_idle();
    vif.rst_n = 1'b0;
    vif.slot_sync = 1'b0;
    vif.hdr_valid = '0;
    vif.hdr = '0;
    vif.egress_field = '0;
    apb.idle();
  endfunction

  // Valid outputs are high only in their own phase, and never in a waiting
  // clock, in reset or before the instance is aligned
  function void check_valid(logic valid, bit allowed, string what, int index, bit live);
    if (valid === 1'b0 || (allowed && valid === 1'b1)) return;
    tb_error($sformatf("%s %0d valid is %b in %s%s", what, index, valid,
                       phase < 0 ? "a waiting clock" : $sformatf("phase %0d", phase), live ? "" : " (reset or unaligned)"));
  endfunction

  function void check_quiet();
    bit live = vif.rst_n === 1'b1 && model.aligned_slot >= 0 && model.aligned_slot <= slot;
    // the first clocks of the run go by before any reset edge
    if (cycle < 2) return;
    for (int index = 0; index < NUM_GROUPS * NUM_INPUTS; index++)
      check_valid(vif.store_cmd[index].valid, live && phase == PH_STORE, "store command", index, live);
    for (int port = 0; port < NUM_PORTS; port++) begin
      check_valid(vif.retrieve_cmd[port].valid, live && phase == PH_EGRESS, "retrieve command", port, live);
      check_valid(vif.egress_valid[port], live && phase == PH_EGRESS, "egress", port, live);
    end
  endfunction

  task run();
    int cut_phase;
    int cut_slot;
    forever begin
      @(negedge vif.clk);
      cycle++;
      model.note_clock(cycle);
      cut_phase = phase;
      cut_slot = slot;
      phase = tracker.next_clock(cycle == reset_release_cycle);
      if (phase == 0) slot++;
      current_slot = slot;
      current_phase = phase;
      current_cycle = cycle;
      if (phase < 0) model.plane.note_stretch(slot);

      // outputs of this clock first, then the reset request and the inputs
      check_quiet();
      slot_work(phase);

      if (cycle == reset_assert_cycle) begin
        vif.rst_n = 1'b0;
        model.note_reset_assert();
      end
      if (cycle == reset_release_cycle) begin
        vif.rst_n = 1'b1;
        model.note_reset_release(cycle);
      end

      vif.hdr_valid = '0;
      vif.hdr = '0;
      vif.egress_field = '0;
      if (cycle == reset_release_cycle) finish_slot(cut_slot, cut_phase);
      drive_strobe();
      if (phase == PH_HEADER) slot_inputs();
    end
  endtask

  function void slot_work(int at_phase);
    case (at_phase)
      PH_STORE: begin
        store_cmd_t commands[NUM_GROUPS * NUM_INPUTS];
        for (int index = 0; index < NUM_GROUPS * NUM_INPUTS; index++) commands[index] = vif.store_cmd[index];
        model.observe_store(slot, commands);
      end
      PH_EGRESS: slot_outputs();
      SLOT_CYCLES - 1: begin
        for (int row = 0; row < NUM_INPUTS; row++) ingress[row].take_snapshot();
        watchdog();
      end
      default: ;
    endcase
  endfunction

  // The reset release restarts the counter at phase 0. The rest of the slot
  // it cuts is run here at once, with the instance still in reset, because
  // the line cards and the links must see every slot: a line card that
  // missed a slot would take two cells in one. It runs after the pins of the
  // clock are cleared, so a header of the cut slot's header phase is on the
  // pins in the first clock after the reset.
  function void finish_slot(int cut_slot, int cut);
    int kept_slot = slot;
    if (cut < 0) return;
    slot = cut_slot;
    current_slot = slot;
    for (int rest = cut + 1; rest < SLOT_CYCLES; rest++) begin
      slot_work(rest);
      if (rest == PH_HEADER) slot_inputs();
    end
    slot = kept_slot;
    current_slot = slot;
  endfunction

  // The strobe of this clock and what its rising edge does to the counter.
  // An edge out of phase counts once in every instance.
  function void drive_strobe();
    bit live = vif.rst_n === 1'b1;
    bit level = strobe_high.exists(cycle);
    bit close;
    strobe_edge_e kind;
    strobe_high.delete(cycle);
    if (live && tracker.aligning && first_strobe_phase >= 0) level |= phase == first_strobe_phase;
    else if (regular_strobes && phase == 0 && slot % cfg.sync_every == 0) level = 1'b1;
    vif.slot_sync = level;
    close = tracker.edge_age >= 0 && last_edge_out_of_phase;
    kind = tracker.sample(level, !live);
    case (kind)
      EDGE_FIRST: model.note_sync(slot);
      EDGE_OUT_OF_PHASE: model.note_strobe_out_of_phase(cycle);
      default: ;
    endcase

    strobe_high_clocks = live && level ? strobe_high_clocks + 1 : 0;
    model.coverage.strobe_clock(kind, phase, close, strobe_high_clocks);
    if (kind != EDGE_NONE) last_edge_out_of_phase = kind == EDGE_OUT_OF_PHASE;
  endfunction

  function void strobe_hold(int from_cycle, int clocks);
    if (from_cycle <= cycle)
      tb_error($sformatf("strobe for cycle %0d asked in cycle %0d, too late to drive", from_cycle, cycle));
    for (int offset = 0; offset < clocks; offset++) strobe_high[from_cycle + offset] = 1'b1;
  endfunction

  function void strobe_pulse(int at_cycle);
    strobe_hold(at_cycle, 1);
  endfunction

  function void strobe_train(int from_cycle, int period, int count);
    if (period < 1) tb_error($sformatf("strobe train with period %0d", period));
    for (int pulse = 0; pulse < count; pulse++) strobe_hold(from_cycle + pulse * period, 1);
  endfunction

  function int next_cycle_in_phase(int wanted);
    int release_ahead = reset_release_cycle > cycle ? reset_release_cycle - cycle : -1;
    int ahead = tracker.clocks_to(wanted, release_ahead);
    return ahead < 0 ? -1 : cycle + ahead;
  endfunction

  function void slot_outputs();
    retrieve_cmd_t retrieves[NUM_PORTS];
    bit egress_valid[NUM_PORTS];
    logic [32:0] words[NUM_PORTS];
    for (int port = 0; port < NUM_PORTS; port++) begin
      retrieves[port] = vif.retrieve_cmd[port];
      egress_valid[port] = vif.egress_valid[port];
      words[port] = vif.egress_hdr[port];
      if (model.aligned_before(slot)) void'(egress[port].take_header(slot, words[port], egress_valid[port] === 1'b1));
    end
    model.process_slot(slot, retrieves, egress_valid, words);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (model.aligned_before(slot)) ingress[row].receive_update(slot, words[row]);
      ingress[row].apply_due_updates(slot);
    end
    for (int port = 0; port < NUM_PORTS; port++) egress[port].step(slot);
  endfunction

  function void slot_inputs();
    rdg_cell cells[NUM_INPUTS];
    logic [31:0] words[NUM_INPUTS];
    bit valids[NUM_INPUTS];
    logic [15:0] fields[NUM_PORTS];
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (sources_on) ingress[row].generate_cells(slot);
      ingress[row].send(slot);
      cells[row] = ingress[row].arriving(slot);
      valids[row] = cells[row] != null;
      words[row] = valids[row] ? cells[row].header : '0;
      vif.hdr_valid[row] = valids[row];
      vif.hdr[row] = words[row];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      egress[port].make_field(slot);
      fields[port] = egress[port].field_at(slot);
      vif.egress_field[port] = fields[port];
    end
    model.record_arrivals(slot, cycle, cells, words, valids, fields);
  endfunction

  function void watchdog();
    if (model.delivered != last_delivered) begin
      last_delivered = model.delivered;
      last_departure_slot = slot;
    end
    if (model.queued_total() > 0 && slot - last_departure_slot > watchdog_slots)
      $fatal(1, "watchdog: %0d cells queued and no departure for %0d slots", model.queued_total(), watchdog_slots);
    if (slot > max_slots) $fatal(1, "watchdog: test passed %0d slots", max_slots);
  endfunction

  // Helpers for the tests
  task wait_slots(int count);
    int target = slot + count;
    while (slot < target) @(negedge vif.clk);
  endtask

  task wait_phase(int wanted);
    do @(negedge vif.clk); while (phase != wanted);
  endtask

  task reset_chip(int length_cycles = 5);
    @(negedge vif.clk);
    reset_assert_cycle = cycle + 1;
    reset_release_cycle = cycle + 1 + length_cycles;
    while (cycle < reset_release_cycle) @(negedge vif.clk);
  endtask

  task wait_granted(int timeout_slots);
    int start = slot;
    while (!model.all_granted() && slot - start < timeout_slots) wait_slots(1);
    if (!model.all_granted()) tb_error($sformatf("live domains still not granted after %0d slots", timeout_slots));
    else tb_info($sformatf("all live domains granted after %0d slots", slot - start));
  endtask

  task wait_drained(int timeout_slots);
    int start = slot;
    while (!model.drained() && slot - start < timeout_slots) wait_slots(1);
    if (!model.drained()) tb_error($sformatf("traffic did not drain in %0d slots", timeout_slots));
    wait_slots(4);
  endtask

  // Counters, interrupt status and capture against the model
  task check_counters();
    logic [31:0] data;
    bit irq_expected = 0;
    string names[NUM_COUNTERS];
    for (int index = 0; index < NUM_COUNTERS; index++) names[index] = counter_name(index);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        apb.read(group, REG_COUNTERS + 4 * index, data);
        if (model.counter_max[group][index] >= 0) begin
          if (data < model.counter_min[group][index] || data > model.counter_max[group][index])
            tb_error($sformatf("instance %0d %s reads %0d, expected %0d to %0d", group, names[index], data,
                               model.counter_min[group][index], model.counter_max[group][index]));
        end else if (data !== 32'(model.counter[group][index]))
          tb_error($sformatf("instance %0d %s reads %0d, expected %0d", group, names[index], data, model.counter[group][index]));
      end
      for (int row = 0; row < NUM_INPUTS; row++) begin
        apb.read(group, REG_CNT_CRC_INPUT + 4 * row, data);
        if (data !== 32'(model.crc_input[group][row]))
          tb_error($sformatf("instance %0d CNT_CRC_INPUT[%0d] reads %0d, expected %0d", group, row, data, model.crc_input[group][row]));
      end
      for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
        int port = group * NUM_OUTPUTS + output_index;
        apb.read(group, REG_CNT_MARKED + 4 * output_index, data);
        if (data !== 32'(model.marks.cnt_marked[port]))
          tb_error($sformatf("instance %0d CNT_MARKED[%0d] reads %0d, expected %0d", group, output_index, data,
                             model.marks.cnt_marked[port]));
      end
      apb.read(group, REG_IRQ_STATUS, data);
      if (data[9:0] !== model.irq[group])
        tb_error($sformatf("instance %0d IRQ_STATUS[9:0] reads %b, expected %b", group, data[9:0], model.irq[group]));
      else for (int cause = 0; cause < 10; cause++) if (data[cause]) model.coverage.irq_cg.sample(cause);
      // the plan enables bits 8 to 0
      if (model.irq[group][8:0] != 0) irq_expected = 1;
      apb.read(group, REG_PLANE_LEFT_LO, data);
      apb.read(group, REG_PLANE_LEFT_HI, data);
      apb.read(group, REG_PLANE_DRAINED, data);
      apb.read(group, REG_VIOLATION_CAPTURE, data);
      if (data[31] !== model.violation_capture[group][31] ||
          (data[31] && {data[21:16], data[11:8], data[2:0]} !==
           {model.violation_capture[group][21:16], model.violation_capture[group][11:8], model.violation_capture[group][2:0]}))
        tb_error($sformatf("instance %0d VIOLATION_CAPTURE reads %h, expected %h", group, data, model.violation_capture[group]));
    end
    if ((vif.irq === 1'b1) != irq_expected)
      tb_error($sformatf("irq_o is %b with the interrupt status expected %b %b %b %b", vif.irq,
                         model.irq[3], model.irq[2], model.irq[1], model.irq[0]));
    check_plane_reads();
  endtask

  // The plane registers read so far, once the model has passed their clocks
  task check_plane_reads();
    wait_slots(2);
    model.plane.check_reads(cycle);
    if (model.plane.pending_reads() != 0)
      tb_error($sformatf("%0d plane register reads left unchecked", model.plane.pending_reads()));
  endtask

  // Drain requests and status
  // The access phase ends in phase 2, so a request is queued well before
  // the next slot boundary, where the sequencer can start it.
  task timed_access(bit write, int group, int offset, logic [31:0] write_data, output logic [31:0] read_data,
                    output bit error, output int access_slot);
    apb.lock.get();
    do @(posedge vif.clk); while (phase != 0);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = {2'(group), 16'(offset)};
    vif.pwdata = write_data;
    vif.pstrb = write ? 4'hF : 4'h0;
    vif.pprot = '0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    access_slot = slot;
    read_data = vif.prdata;
    error = vif.pslverr === 1'b1;
    if (!error && !write) model.plane.note_read(group, offset, cycle - 1, read_data);
    if (!error && write) model.plane.note_write(group, offset, write_data, cycle - 1);
    @(negedge vif.clk);
    apb.idle();
    apb.accesses++;
    apb.lock.put();
  endtask

  task drain_request(int group, int op, int port, int value);
    logic [31:0] word = {8'h00, 8'(value), 2'b00, 6'(port), 5'b00000, 3'(op)};
    logic [31:0] data;
    bit error;
    bit refused = model.drains[group].refuses(op, port, value);
    int written;
    timed_access(1, group, REG_DRAIN_REQ, word, data, error, written);
    if (error != refused)
      tb_error($sformatf("instance %0d DRAIN_REQ write %h gave pslverr %0d, expected %0d", group, word, error, refused));
    else if (refused) model.coverage.drain_outcome(op, value, 0, OUTCOME_REFUSED);
    if (!error) model.drains[group].enqueue(op, port, value, written);
  endtask

  task read_drain_status(int group, output logic [31:0] data);
    bit error;
    int read_slot;
    timed_access(0, group, REG_DRAIN_STATUS, '0, data, error, read_slot);
    if (error) tb_error($sformatf("instance %0d DRAIN_STATUS read gave pslverr", group));
    model.drains[group].note_read(read_slot, data, 1);
  endtask

  function bit drains_idle();
    for (int group = 0; group < NUM_GROUPS; group++) if (!model.drains[group].idle()) return 0;
    return 1;
  endfunction

  // Poll DRAIN_STATUS until every sequencer is idle; the reads are checked
  // against the model once it has passed their slot
  task wait_drains_idle(int timeout_slots);
    int start = slot;
    logic [31:0] data;
    while (!drains_idle() && slot - start < timeout_slots) begin
      for (int group = 0; group < NUM_GROUPS; group++) read_drain_status(group, data);
      wait_slots(6);
    end
    if (!drains_idle()) begin
      tb_error($sformatf("drain sequencers still busy after %0d slots", timeout_slots));
      return;
    end
    wait_slots(4);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      read_drain_status(group, data);
      if (data[0] !== 1'b0 || data[15:8] !== 8'd0 || data[16] !== 1'b0)
        tb_error($sformatf("instance %0d DRAIN_STATUS reads %h with its sequencer idle", group, data));
      apb.read(group, REG_DRAIN_REQ, data);
      if (data !== model.drains[group].last_request)
        tb_error($sformatf("instance %0d DRAIN_REQ reads %h, expected the last request %h", group, data,
                           model.drains[group].last_request));
    end
  endtask

  // Dynamic sharing
  // SHARE[o] of one output port: the enable, the guarantee field and the
  // shift. A G of 0 stores 1 and one above XP_DEPTH / 4 stores XP_DEPTH / 4.
  // While the output is disabled SHARE_LIVE follows at once, and the
  // allocations of its column are reset.
  task set_share(int port, bit enable, int guarantee, int shift);
    int group = port / NUM_OUTPUTS;
    logic [31:0] word = cfg.share_word(enable, guarantee & 'h3F, shift & 3);
    logic [31:0] data;
    bit error;
    int written;
    timed_access(1, group, REG_SHARE + 4 * (port % NUM_OUTPUTS), word, data, error, written);
    if (error) tb_error($sformatf("instance %0d SHARE[%0d] write gave pslverr", group, port % NUM_OUTPUTS));
    else model.share.note_write(group, REG_SHARE + 4 * (port % NUM_OUTPUTS), word, 4'hF, written, 2);
  endtask

  // RECALL_IDLE of one instance, or of all four with group -1
  task set_recall_idle(int value, int group = -1);
    logic [31:0] data;
    bit error;
    int written;
    for (int index = 0; index < NUM_GROUPS; index++) begin
      if (group >= 0 && index != group) continue;
      timed_access(1, index, REG_RECALL_IDLE, 32'(value & 'hFFFF), data, error, written);
      if (error) tb_error($sformatf("instance %0d RECALL_IDLE write gave pslverr", index));
      else model.share.note_write(index, REG_RECALL_IDLE, 32'(value & 'hFFFF), 4'hF, written, 2);
    end
  endtask

  // Expected allocation of unicast domain (input, output port, sub-port)
  function int get_alloc(int row, int port, int subport);
    return model.share.alloc[model.xp_index(port, row)][subport];
  endfunction

  function int get_guarantee(int row, int port);
    return cfg.guarantee(port, row);
  endfunction

  // Every granted domain of a sharing crosspoint at or above its guarantee
  function bit allocations_hold_guarantee();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!cfg.shares(port)) continue;
      for (int row = 0; row < NUM_INPUTS; row++)
        for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
          int xp = model.xp_index(port, row);
          if (model.share.granted[xp][subport] && model.share.alloc[xp][subport] < cfg.guarantee(port, row)) return 0;
        end
    end
    return 1;
  endfunction

  // Departures of a domain since reset, for shares of traffic
  function int departures_of(int row, int port, int subport);
    return model.domain_departures[row][port * NUM_SUBPORTS + subport];
  endfunction

  // CNT_LOAN, CNT_TAKE and CNT_RECALL of every output, SHARE, SHARE_LIVE and
  // RECALL_IDLE against the model
  task check_share_counters();
    logic [31:0] data;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
        int port = group * NUM_OUTPUTS + output_index;
        apb.read(group, REG_CNT_LOAN + 4 * output_index, data);
        if (data !== 32'(model.share.cnt_loan[port]))
          tb_error($sformatf("instance %0d CNT_LOAN[%0d] reads %0d, expected %0d", group, output_index, data,
                             model.share.cnt_loan[port]));
        apb.read(group, REG_CNT_TAKE + 4 * output_index, data);
        if (data !== 32'(model.share.cnt_take[port]))
          tb_error($sformatf("instance %0d CNT_TAKE[%0d] reads %0d, expected %0d", group, output_index, data,
                             model.share.cnt_take[port]));
        apb.read(group, REG_CNT_RECALL + 4 * output_index, data);
        if (data !== 32'(model.share.cnt_recall[port]))
          tb_error($sformatf("instance %0d CNT_RECALL[%0d] reads %0d, expected %0d", group, output_index, data,
                             model.share.cnt_recall[port]));
        apb.read(group, REG_SHARE + 4 * output_index, data);
        if (data !== cfg.share_word(cfg.share_enable[port], cfg.share_g[port], cfg.share_k[port]))
          tb_error($sformatf("instance %0d SHARE[%0d] reads %h, expected %h", group, output_index, data,
                             cfg.share_word(cfg.share_enable[port], cfg.share_g[port], cfg.share_k[port])));
        apb.read(group, REG_SHARE_LIVE + 4 * output_index, data);
        if (data !== cfg.share_word(cfg.live_enable[port], cfg.live_g[port], cfg.live_k[port]))
          tb_error($sformatf("instance %0d SHARE_LIVE[%0d] reads %h, expected %h", group, output_index, data,
                             cfg.share_word(cfg.live_enable[port], cfg.live_g[port], cfg.live_k[port])));
      end
      apb.read(group, REG_RECALL_IDLE, data);
      if (data !== 32'(cfg.recall_idle[group]))
        tb_error($sformatf("instance %0d RECALL_IDLE reads %0d, expected %0d", group, data, cfg.recall_idle[group]));
    end
    tb_info($sformatf("sharing: %0d loans, %0d take-backs, %0d looks, %0d recalls dropped, %0d granted",
                      model.share.loans, model.share.takes, model.share.looks, recalls_dropped(), recalls_granted()));
  endtask

  function int recalls_dropped();
    int count = 0;
    for (int group = 0; group < NUM_GROUPS; group++) count += model.drains[group].recalls_dropped;
    return count;
  endfunction

  function int recalls_granted();
    int count = 0;
    for (int group = 0; group < NUM_GROUPS; group++) count += model.drains[group].recalls_granted;
    return count;
  endfunction

  function void report();
    int total_busy = 0;
    tb_info($sformatf("cells accepted %0d, copies delivered %0d, copies lost %0d, model mismatches %0d",
                      model.accepted, model.delivered, model.lost, model.mismatches));
    if (model.all_latency_count > 0)
      tb_info($sformatf("latency header to retrieve: mean %.2f, max %0d slots over %0d cells",
                        real'(model.all_latency_sum) / model.all_latency_count, model.all_latency_max, model.all_latency_count));
    if (model.latency_count > 0)
      tb_info($sformatf("latency at an empty crosspoint with credit: min %0d, max %0d slots over %0d cells (target 3)",
                        model.latency_min, model.latency_max, model.latency_count));
    tb_info(model.plane.summary());
    tb_info({"plane events:", model.coverage.plane_report()});
    tb_info($sformatf("largest stored crosspoint value %0d (NUM_INPUTS * 255 is %0d)", model.wrr_peak, NUM_INPUTS * 255));
    if (model.share_count > 0)
      tb_info($sformatf("core share of the credit loop: min %0d, max %0d slots over %0d credits (specified 2)",
                        model.share_min, model.share_max, model.share_count));
  endfunction
endclass
