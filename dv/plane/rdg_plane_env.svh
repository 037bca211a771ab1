// One plane: the single-plane environment with its inputs and egress reads
// taken over by the two-plane bench

typedef class rdg_plane_bench;

class rdg_plane_env extends rdg_env;
  int plane;
  rdg_plane_bench bench;
  string label;

  function new(virtual rdg_chip_if vif, longint unsigned seed, int plane);
    super.new(vif, seed);
    this.plane = plane;
    label = plane == 0 ? "plane X" : "plane Y";
    // plane Y starts as the standby plane of every input
    if (plane != 0) for (int row = 0; row < NUM_INPUTS; row++) ingress[row].plane_state = PLANE_STANDBY;
  endfunction

  // One clock of the pin loop, called by the bench at every falling edge
  function void clock();
    int cut_phase;
    int cut_slot;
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

    check_quiet();
    plane_work(phase);

    if (cycle == reset_assert_cycle) begin
      vif.rst_n = 1'b0;
      model.note_reset_assert();
      bench.note_reset(plane);
    end
    if (cycle == reset_release_cycle) begin
      vif.rst_n = 1'b1;
      model.note_reset_release(cycle);
    end

    vif.hdr_valid = '0;
    vif.hdr = '0;
    vif.egress_field = '0;
    if (cycle == reset_release_cycle) finish_plane_slot(cut_slot, cut_phase);
    drive_strobe();
    if (phase == PH_HEADER) plane_inputs();
  endfunction

  function void plane_work(int at_phase);
    case (at_phase)
      PH_STORE: begin
        store_cmd_t commands[NUM_GROUPS * NUM_INPUTS];
        for (int index = 0; index < NUM_GROUPS * NUM_INPUTS; index++) commands[index] = vif.store_cmd[index];
        model.observe_store(slot, commands);
      end
      PH_EGRESS: plane_outputs();
      SLOT_CYCLES - 1: begin
        for (int row = 0; row < NUM_INPUTS; row++) ingress[row].take_snapshot();
        watchdog();
      end
      default: ;
    endcase
  endfunction

  function void finish_plane_slot(int cut_slot, int cut);
    int kept_slot = slot;
    if (cut < 0) return;
    slot = cut_slot;
    current_slot = slot;
    for (int rest = cut + 1; rest < SLOT_CYCLES; rest++) begin
      plane_work(rest);
      if (rest == PH_HEADER) plane_inputs();
    end
    slot = kept_slot;
    current_slot = slot;
  endfunction

  function void plane_outputs();
    retrieve_cmd_t retrieves[NUM_PORTS];
    bit egress_valid[NUM_PORTS];
    logic [32:0] words[NUM_PORTS];
    bit live = model.aligned_before(slot);
    for (int port = 0; port < NUM_PORTS; port++) begin
      retrieves[port] = vif.retrieve_cmd[port];
      egress_valid[port] = vif.egress_valid[port];
      words[port] = vif.egress_hdr[port];
      if (live) void'(egress[port].take_header(slot, words[port], egress_valid[port] === 1'b1));
    end
    model.process_slot(slot, retrieves, egress_valid, words);
    bench.evaluate_drained(plane, slot - 1);
    if (live)
      for (int port = 0; port < NUM_PORTS; port++)
        bench.check_drained(plane, port, slot, words[port], egress_valid[port] === 1'b1);
    bench.note_columns(plane, slot);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (live) ingress[row].receive_update(slot, words[row]);
      ingress[row].apply_due_updates(slot);
    end
    for (int port = 0; port < NUM_PORTS; port++) bench.egress_step(plane, port, slot);
  endfunction

  function void plane_inputs();
    rdg_cell cells[NUM_INPUTS];
    logic [31:0] words[NUM_INPUTS];
    bit valids[NUM_INPUTS];
    logic [15:0] fields[NUM_PORTS];
    bench.prepare_slot(slot);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (!bench.silent[row]) begin
        int sent_before = ingress[row].sent;
        if (sources_on && bench.active[row] == plane) bench.generate_cells(row, slot);
        ingress[row].send(slot);
        if (ingress[row].sent != sent_before) bench.note_sent(plane, ingress[row].header_line[$]);
      end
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
    bench.note_headers(plane, slot, words, valids, model.arrival_class[slot % RING]);
  endfunction
endclass
