// Line cards of two planes: sources, plane choice per input, markers, egress
// readers, the end-to-end scoreboard and our own drained-bit prediction

class rdg_plane_bench;
  rdg_plane_env planes[2];
  rdg_rand rng;

  // ingress side: the plane that carries an input's cells, and its switch
  int active[NUM_INPUTS];
  int switch_slot[NUM_INPUTS];
  int switch_to[NUM_INPUTS];
  int prepared_slot = -1;
  // readers follow our prediction instead of the headers, to run the bench
  // on a core without the drained bit
  bit follow_prediction;

  // sources: bursts of unicast or multicast cells at load_ppm
  bit source_on[NUM_INPUTS];
  // a silent input sends nothing on either plane, markers included
  bit silent[NUM_INPUTS];
  int load_ppm = 900000;
  int mean_burst = 12;
  int multicast_ppm = 150000;
  int broadcast_ppm = 0;
  int queue_cap = 32;
  int class_low = 0;
  int class_high = NUM_CLASSES - 1;
  bit [NUM_PORTS-1:0] dest_mask = '1;
  bit in_burst[NUM_INPUTS];
  bit burst_mc[NUM_INPUTS];
  int burst_port[NUM_INPUTS];
  int burst_subport[NUM_INPUTS];
  int burst_group[NUM_INPUTS];
  logic [BITMAP_W-1:0] burst_bitmap[NUM_INPUTS];
  int burst_class[NUM_INPUTS];

  // egress readers
  int reading[NUM_PORTS];
  int target;
  bit finishing[NUM_PORTS];
  int notices[2][NUM_PORTS][$];
  int reads_switched[NUM_PORTS];

  // scoreboard
  rdg_cell sent_cells[int unsigned];
  bit [NUM_PORTS-1:0] got[int unsigned];
  int unsigned last_id[int];
  int unsigned cells_sent;
  int unsigned copies_read;
  int unsigned copies_excused;
  // outputs disabled for a while, whose multicast copies may have been
  // filtered or flushed
  bit [NUM_PORTS-1:0] copies_in_doubt;
  bit [NUM_PORTS-1:0] row_copies_in_doubt[NUM_INPUTS];

  // drained prediction per plane: left bits (-1 unknown), the column state
  // at the sample of the last slot, and drained(o, t) of the last slot
  int left[2][NUM_INPUTS];
  bit column_empty[2][NUM_PORTS];
  int column_slot[2] = '{-1, -1};
  int drained_now[2][NUM_PORTS];
  int drained_slot[2] = '{-1, -1};
  int headers_slot[2] = '{-1, -1};
  int group_and[2][NUM_GROUPS];
  int drained_rises[2][NUM_GROUPS];
  bit rise_unsure[2][NUM_GROUPS];
  int unsigned drained_checks;
  int unsigned drained_set_checks;
  int unsigned drained_unknown;
  int first_drained_slot[2][NUM_PORTS];
  int first_drained_header[2][NUM_PORTS];
  int left_set_slot[2][NUM_INPUTS];
  int switch_start_slot;

  function new(rdg_plane_env plane_x, rdg_plane_env plane_y, longint unsigned seed);
    planes[0] = plane_x;
    planes[1] = plane_y;
    rng = new(seed * 31 + 17);
    foreach (planes[plane]) planes[plane].bench = this;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      active[row] = 0;
      switch_slot[row] = -1;
      source_on[row] = 1;
    end
    for (int port = 0; port < NUM_PORTS; port++) reading[port] = 0;
    target = 0;
    for (int plane = 0; plane < 2; plane++) reset_prediction(plane);
  endfunction

  // The pin loop of both planes
  task run();
    forever begin
      @(negedge planes[0].vif.clk);
      planes[0].clock();
      planes[1].clock();
    end
  endtask

  function int now();
    return planes[0].slot;
  endfunction

  // Ingress side
  function void prepare_slot(int slot);
    if (slot == prepared_slot) return;
    prepared_slot = slot;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (switch_slot[row] < 0 || switch_slot[row] > slot) continue;
      planes[active[row]].ingress[row].set_standby(slot);
      planes[switch_to[row]].ingress[row].set_active(slot);
      move_queues(planes[active[row]].ingress[row], planes[switch_to[row]].ingress[row]);
      active[row] = switch_to[row];
      switch_slot[row] = -1;
    end
  endfunction

  // Cells not yet sent go to the new plane in their order
  function void move_queues(rdg_ingress_model from, rdg_ingress_model to);
    if (from.urgent.size() != 0 || from.fault_queue.size() != 0)
      tb_error($sformatf("input %0d switches with urgent or faulty headers queued", from.index));
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int position = 0; position < from.active[cls].size(); position++) begin
        int domain = from.active[cls][position];
        int slot_index = domain * NUM_CLASSES + cls;
        if (to.voq[slot_index].size() == 0) to.active[cls].push_back(domain);
        while (from.voq[slot_index].size() > 0) begin
          to.voq[slot_index].push_back(from.voq[slot_index].pop_front());
          from.queued--;
          to.queued++;
        end
      end
      from.active[cls].delete();
    end
  endfunction

  function void generate_cells(int row, int slot);
    rdg_ingress_model link = planes[active[row]].ingress[row];
    rdg_cfg cfg = planes[active[row]].cfg;
    int gap_ppm;
    if (!source_on[row] || !cfg.port_enable[row]) return;
    if (!in_burst[row]) begin
      gap_ppm = load_ppm >= 1000000 ? 1000000 :
                int'(longint'(load_ppm) * 1000000 / (longint'(load_ppm) + longint'(mean_burst) * (1000000 - load_ppm)));
      if (rng.chance(gap_ppm)) begin
        burst_class[row] = rng.range(class_low, class_high);
        burst_group[row] = rng.below(NUM_GROUPS);
        burst_mc[row] = rng.chance(multicast_ppm) && cfg.domain_live(row, MC_DOMAIN_BASE + burst_group[row]);
        if (burst_mc[row]) begin
          burst_bitmap[row] = '0;
          burst_bitmap[row][NUM_OUTPUTS-1:0] = NUM_OUTPUTS'(rng.range(1, (1 << NUM_OUTPUTS) - 1));
          if (rng.chance(broadcast_ppm)) burst_bitmap[row][NUM_OUTPUTS-1:0] = '1;
          in_burst[row] = 1;
        end else begin
          int candidates[$];
          for (int port = 0; port < NUM_PORTS; port++)
            if (cfg.port_enable[port] && dest_mask[port]) candidates.push_back(port);
          in_burst[row] = candidates.size() > 0;
          if (in_burst[row]) burst_port[row] = candidates[rng.below(candidates.size())];
          burst_subport[row] = rng.below(NUM_SUBPORTS);
        end
      end
    end
    if (!in_burst[row]) return;
    if (link.queued < queue_cap) begin
      if (burst_mc[row]) link.enqueue(link.make_multicast(burst_group[row], burst_bitmap[row], burst_class[row]));
      else link.enqueue_unicast(burst_port[row], burst_subport[row], burst_class[row]);
    end
    if (rng.chance(1000000 / mean_burst)) in_burst[row] = 0;
  endfunction

  function void note_sent(int plane, rdg_cell item);
    if (item.fault != "" || !item.credited) return;
    sent_cells[item.id] = item;
    got[item.id] = '0;
    cells_sent++;
  endfunction

  // Switch every input at its own slot; the bench reads old plane egress
  // until its drained idle header, port by port
  function void schedule_switch(int to, int row, int slot);
    switch_to[row] = to;
    switch_slot[row] = slot;
  endfunction

  function bit switch_done();
    for (int row = 0; row < NUM_INPUTS; row++) if (active[row] != target || switch_slot[row] >= 0) return 0;
    for (int port = 0; port < NUM_PORTS; port++) if (reading[port] != target) return 0;
    return 1;
  endfunction

  // Egress side
  function void egress_step(int plane, int port, int slot);
    rdg_egress_model link = planes[plane].egress[port];
    rdg_cfg cfg = planes[plane].cfg;
    while (link.cell_line.size() > 0 && link.cell_line[0].due <= slot) begin
      egress_entry_t entry = link.cell_line.pop_front();
      link.buffer[entry.area].push_back(entry.item.id);
      link.received++;
      if (link.buffer[entry.area].size() > cfg.eg_limit[port][entry.area])
        tb_error($sformatf("%s egress port %0d area %0d holds %0d cells over its limit %0d", planes[plane].label,
                           port, entry.area, link.buffer[entry.area].size(), cfg.eg_limit[port][entry.area]));
    end
    while (notices[plane][port].size() > 0 && notices[plane][port][0] <= slot) begin
      void'(notices[plane][port].pop_front());
      if (reading[port] == plane && target != plane) finishing[port] = 1;
    end
    if (reading[port] != plane) return;
    if (!link.stalled)
      for (int area = 0; area < NUM_AREAS; area++)
        if (link.buffer[area].size() > 0 && link.rng.chance(cfg.drain_ppm[port][area])) begin
          int unsigned id = link.buffer[area].pop_front();
          link.freed_total[area] = mod256(link.freed_total[area] + 1);
          read_cell(plane, port, id);
        end
    if (finishing[port] && link.held() == 0) begin
      reading[port] = target;
      finishing[port] = 0;
      reads_switched[port]++;
    end
  endfunction

  function int flow_key(rdg_cell item, int port);
    return (((item.input_port * NUM_PORTS + port) * 2 + item.multicast) * NUM_SUBPORTS + item.subport) * NUM_CLASSES + item.cls;
  endfunction

  function void read_cell(int plane, int port, int unsigned id);
    rdg_cell item;
    int key;
    if (!sent_cells.exists(id)) begin
      tb_error($sformatf("%s port %0d: read item %0d that no input sent", planes[plane].label, port, id));
      return;
    end
    item = sent_cells[id];
    if (!expected_at(item, port))
      tb_error($sformatf("%s port %0d: %s read at a port it was not sent to", planes[plane].label, port, item.describe()));
    if (got[id][port]) tb_error($sformatf("%s port %0d: %s read twice", planes[plane].label, port, item.describe()));
    if (item.lost_copies[port])
      tb_error($sformatf("%s port %0d: %s read, though its copy there was counted lost", planes[plane].label, port,
                         item.describe()));
    got[id][port] = 1'b1;
    key = flow_key(item, port);
    if (last_id.exists(key) && last_id[key] > id)
      tb_error($sformatf("%s port %0d: %s read after cell %0d of its flow", planes[plane].label, port, item.describe(),
                         last_id[key]));
    last_id[key] = id;
    copies_read++;
  endfunction

  function bit expected_at(rdg_cell item, int port);
    if (!item.multicast) return port == item.port;
    return port / NUM_OUTPUTS == item.group && item.bitmap[port % NUM_OUTPUTS];
  endfunction

  // Every credited cell read once at each port of its fan-out, but for the
  // copies that the model of its plane lost, the cells that it flushed and
  // those that a test excuses
  function void final_check(ref bit excused[int unsigned]);
    int missing = 0;
    foreach (sent_cells[id]) begin
      rdg_cell item = sent_cells[id];
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!expected_at(item, port) || got[id][port]) continue;
        if (item.lost_copies[port] || item.flushed || excused.exists(id)) begin
          copies_excused++;
          continue;
        end
        if (item.multicast && (copies_in_doubt[port] || row_copies_in_doubt[item.input_port][port] ||
                               !planes[0].cfg.port_enable[port])) continue;
        missing++;
        if (missing <= 5) tb_error($sformatf("%s never read at port %0d", item.describe(), port));
      end
    end
    if (missing > 0) tb_error($sformatf("%0d copies never read", missing));
    foreach (got[id])
      if (got[id] != 0 && excused.exists(id)) tb_error($sformatf("%s read though excused", sent_cells[id].describe()));
    tb_info($sformatf("scoreboard: %0d cells sent, %0d copies read, %0d excused, %0d switches of the egress reads",
                      cells_sent, copies_read, copies_excused, reads_total()));
  endfunction

  function int reads_total();
    int count = 0;
    for (int port = 0; port < NUM_PORTS; port++) count += reads_switched[port];
    return count;
  endfunction

  function bit lines_idle();
    for (int port = 0; port < NUM_PORTS; port++)
      for (int plane = 0; plane < 2; plane++) if (planes[plane].egress[port].held() != 0) return 0;
    return 1;
  endfunction

  // Drained prediction
  function void reset_prediction(int plane);
    for (int row = 0; row < NUM_INPUTS; row++) left[plane][row] = 0;
    for (int port = 0; port < NUM_PORTS; port++) drained_now[plane][port] = 1;
    forget_drained(plane);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_and[plane][group] = 1;
      drained_rises[plane][group] = 0;
      rise_unsure[plane][group] = 0;
    end
    drained_slot[plane] = -1;
    column_slot[plane] = -1;
    headers_slot[plane] = -1;
  endfunction

  // First slot predicted drained and first drained idle header seen, from
  // here on
  function void forget_drained(int plane);
    for (int port = 0; port < NUM_PORTS; port++) begin
      first_drained_slot[plane][port] = -1;
      first_drained_header[plane][port] = -1;
    end
  endfunction

  function void note_reset(int plane);
    reset_prediction(plane);
  endfunction

  // Column state at the sample of slot t, after its egress headers
  function void note_columns(int plane, int slot);
    rdg_ref_model model = planes[plane].model;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int group = port / NUM_OUTPUTS;
      int count = 0;
      for (int row = 0; row < NUM_INPUTS; row++)
        if (!model.fenced[model.xp_index(port, row)]) count += model.slices.live_in(group, row, port % NUM_OUTPUTS);
      column_empty[plane][port] = count == 0;
    end
    column_slot[plane] = slot;
  endfunction

  function bit is_marker(logic [31:0] word);
    cell_header_t header = word;
    return header_crc_good(word) && header.cell_type == CELL_UNICAST && header.bitmap == '0;
  endfunction

  // Left bits after the headers of slot t, then drained(o, t)
  function void note_headers(int plane, int slot, logic [31:0] words[NUM_INPUTS], bit valids[NUM_INPUTS], int arrival_class);
    rdg_plane_env env = planes[plane];
    for (int row = 0; row < NUM_INPUTS; row++) begin
      int next = left[plane][row];
      if (!valids[row]) next = 0;
      else if (is_marker(words[row])) next = 1;
      else if (header_crc_good(words[row])) next = 0;
      if (arrival_class == 1 && next == 1 && left[plane][row] != 1) left_set_slot[plane][row] = slot;
      if (arrival_class == 1) left[plane][row] = next;
      else if (arrival_class == 2 && next != left[plane][row]) left[plane][row] = -1;
    end
    headers_slot[plane] = env.model.in_reset || env.model.aligned_slot < 0 || env.model.aligned_slot > slot ? -1 : slot;
  endfunction

  // drained(o, t) once the model has taken the arrival checks of slot t,
  // which apply the enable changes of the drains
  function void evaluate_drained(int plane, int slot);
    rdg_plane_env env = planes[plane];
    bit enable_doubt;
    if (headers_slot[plane] != slot || slot < 0) return;
    // an enable write reaches the four instances over several slots
    enable_doubt = env.model.plane.enable_writing || slot <= env.model.plane.enable_doubt_until;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int group = port / NUM_OUTPUTS;
      int all_left = 1;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (!enable_doubt && !env.cfg.enabled_in(group, row)) continue;
        if (left[plane][row] == 0) all_left = 0;
        else if (left[plane][row] < 0 && all_left == 1) all_left = -1;
      end
      if (enable_doubt && all_left == 0) all_left = -1;
      if (column_slot[plane] != slot) drained_now[plane][port] = -1;
      else if (!column_empty[plane][port]) drained_now[plane][port] = 0;
      else drained_now[plane][port] = all_left;
      if (drained_now[plane][port] == 1 && first_drained_slot[plane][port] < 0) first_drained_slot[plane][port] = slot;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int all_drained = 1;
      for (int index = 0; index < NUM_OUTPUTS; index++) begin
        int value = drained_now[plane][group * NUM_OUTPUTS + index];
        if (value == 0) all_drained = 0;
        else if (value < 0 && all_drained == 1) all_drained = -1;
      end
      if (all_drained == 1 && group_and[plane][group] == 0) drained_rises[plane][group]++;
      if (all_drained == 1 && group_and[plane][group] < 0) rise_unsure[plane][group] = 1;
      group_and[plane][group] = all_drained;
    end
    drained_slot[plane] = slot;
  endfunction

  // The egress header of slot t + 1 carries drained(o, t) on an idle header
  function void check_drained(int plane, int port, int slot, logic [32:0] word, bit cell_valid);
    int expected;
    if (!cell_valid && word[31] === 1'b1 && egress_crc_good(word)) begin
      if (first_drained_header[plane][port] < 0) first_drained_header[plane][port] = slot;
      if (!follow_prediction) notices[plane][port].push_back(slot + planes[plane].cfg.credit_delay[port]);
    end
    if (drained_slot[plane] != slot - 1) return;
    expected = drained_now[plane][port];
    if (expected < 0) begin
      drained_unknown++;
      return;
    end
    if (follow_prediction) begin
      if (expected == 1) notices[plane][port].push_back(slot + planes[plane].cfg.credit_delay[port]);
      return;
    end
    drained_checks++;
    if (expected == 1) drained_set_checks++;
    if (cell_valid && expected == 1)
      tb_error($sformatf("%s port %0d: cell departed in slot %0d from a column empty at the sample of slot %0d",
                         planes[plane].label, port, slot - 1, slot - 1));
    else if (!cell_valid && word[31] !== 1'(expected))
      tb_error($sformatf("%s port %0d: idle header %h of slot %0d has drained bit %b, expected %0d", planes[plane].label,
                         port, word, slot, word[31], expected));
  endfunction

  function bit [NUM_INPUTS-1:0] left_bits(int plane, output bit known);
    bit [NUM_INPUTS-1:0] bits = '0;
    known = 1;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (left[plane][row] < 0) known = 0;
      bits[row] = left[plane][row] == 1;
    end
    return bits;
  endfunction

  function void report();
    tb_info($sformatf("drained bit: %0d idle headers checked, %0d of them drained, %0d not predictable",
                      drained_checks, drained_set_checks, drained_unknown));
  endfunction
endclass
