// Ingress fabric interface of one input port

typedef enum int {
  SOURCE_NONE,
  SOURCE_DIRECTED,
  SOURCE_UNIFORM,
  SOURCE_PERMUTATION,
  SOURCE_BURSTY,
  SOURCE_SATURATE
} source_kind_e;

typedef struct {
  int due;
  logic [32:0] word;
} credit_entry_t;

// Plane state of an input: active sends cells and idle slots, standby sends
// a plane marker in every slot instead
typedef enum int {
  PLANE_ACTIVE,
  PLANE_STANDBY
} plane_state_e;

typedef struct {
  int slot;
  plane_state_e state;
} plane_switch_t;

class rdg_ingress_model;
  int index;
  rdg_cfg cfg;
  rdg_rand rng;

  // credits per domain
  int credit[NUM_DOMAINS];
  int last_total[NUM_DOMAINS];
  int inflight[NUM_DOMAINS];
  int excess[NUM_DOMAINS];
  int credit_snap[NUM_DOMAINS];
  int last_snap[NUM_DOMAINS];
  int inflight_snap[NUM_DOMAINS];
  int excess_snap[NUM_DOMAINS];

  // VOQs per (domain, class), and the domains with cells per class in service order
  rdg_cell voq[NUM_DOMAINS * NUM_CLASSES][$];
  int active[NUM_CLASSES][$];
  int queued;

  // delay lines
  credit_entry_t credit_line[$];
  rdg_cell header_line[$];
  rdg_cell fault_queue[$];
  rdg_cell urgent[$];

  // updates to lose on the link, per domain
  int lose_revoke[NUM_DOMAINS];
  int lose_grant[NUM_DOMAINS];
  bit revoke_on_link[NUM_DOMAINS];
  int unsigned lost_updates;

  // source
  source_kind_e source = SOURCE_NONE;
  int load_ppm;
  int queue_cap = 32;
  int dest_port;
  int dest_subport;
  int class_low;
  int class_high;
  int multicast_ppm;
  int broadcast_ppm;
  bit [NUM_PORTS-1:0] dest_mask;
  int burst_left;
  int burst_port;
  int burst_subport;
  int burst_class;
  bit in_burst;
  int mean_burst = 30;

  // plane state, and the switches still to come by send slot
  plane_state_e plane_state = PLANE_ACTIVE;
  plane_switch_t plane_switches[$];
  int marker_crc_errors;
  int marker_crc_ppm;

  // statistics
  int unsigned generated;
  int unsigned sent;
  int unsigned bad_updates;
  int unsigned purged;
  int unsigned offered_port[NUM_PORTS];
  int unsigned markers_sent;
  int unsigned bad_markers_sent;

  function new(int index, rdg_cfg cfg, longint unsigned seed);
    this.index = index;
    this.cfg = cfg;
    rng = new(seed);
    class_low = 0;
    class_high = 0;
    dest_mask = '1;
    clear_credits();
  endfunction

  function void clear_credits();
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      credit[domain] = 0;
      last_total[domain] = 0;
      inflight[domain] = 0;
      excess[domain] = 0;
    end
    take_snapshot();
  endfunction

  // Cell creation
  function rdg_cell make_unicast(int port, int subport, int cls);
    rdg_cell item = new();
    item.input_port = index;
    item.multicast = 0;
    item.port = port;
    item.group = port / NUM_OUTPUTS;
    item.bitmap = '0;
    item.bitmap[port % NUM_OUTPUTS] = 1'b1;
    item.cls = cls;
    item.subport = cfg.subport_mode[port] ? subport : 0;
    // In port mode the field is ignored, so we send any value there.
    item.subport_field = cfg.subport_mode[port] ? subport : rng.below(NUM_SUBPORTS);
    item.domain = port * NUM_SUBPORTS + item.subport;
    return item;
  endfunction

  function rdg_cell make_multicast(int group, logic [BITMAP_W-1:0] bitmap, int cls);
    rdg_cell item = new();
    item.input_port = index;
    item.multicast = 1;
    item.group = group;
    item.bitmap = bitmap;
    item.cls = cls;
    item.subport = 0;
    item.subport_field = 0;
    item.domain = MC_DOMAIN_BASE + group;
    return item;
  endfunction

  function void enqueue(rdg_cell item);
    int slot_index = item.domain * NUM_CLASSES + item.cls;
    if (voq[slot_index].size() == 0) active[item.cls].push_back(item.domain);
    voq[slot_index].push_back(item);
    queued++;
    generated++;
    if (!item.multicast) offered_port[item.port]++;
  endfunction

  // A credited cell that goes out ahead of the queues as soon as its domain
  // has credit, so that a test can place it in a chosen slot
  function void enqueue_urgent(rdg_cell item);
    urgent.push_back(item);
    queued++;
    generated++;
  endfunction

  // Cells queued for a domain that is no longer live would wait for ever,
  // and a unicast cell made in the other mode carries the wrong sub-port.
  // Unicast cells of a port whose mode changed move to the domain of the
  // new mode; the others are dropped before they are sent.
  function void requeue_dead();
    rdg_cell keep[$];
    for (int slot_index = 0; slot_index < NUM_DOMAINS * NUM_CLASSES; slot_index++) begin
      int domain = slot_index / NUM_CLASSES;
      bit stale = 0;
      if (voq[slot_index].size() == 0) continue;
      for (int position = 0; position < voq[slot_index].size(); position++)
        if (!voq[slot_index][position].multicast &&
            cfg.uc_domain_of(voq[slot_index][position].port, voq[slot_index][position].subport_field) != domain) stale = 1;
      if (cfg.domain_live(index, domain) && !stale) continue;
      while (voq[slot_index].size() > 0) keep.push_back(voq[slot_index].pop_front());
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++)
      for (int position = active[cls].size() - 1; position >= 0; position--)
        if (voq[active[cls][position] * NUM_CLASSES + cls].size() == 0) active[cls].delete(position);
    foreach (keep[position]) begin
      rdg_cell item = keep[position];
      queued--;
      if (!item.multicast && cfg.domain_live(index, cfg.uc_domain_of(item.port, item.subport_field))) begin
        rdg_cell moved = make_unicast(item.port, item.subport_field, item.cls);
        int slot_index = moved.domain * NUM_CLASSES + moved.cls;
        if (voq[slot_index].size() == 0) active[moved.cls].push_back(moved.domain);
        voq[slot_index].push_back(moved);
        queued++;
      end else begin
        purged++;
      end
    end
  endfunction

  function void enqueue_unicast(int port, int subport, int cls, int count = 1);
    repeat (count) enqueue(make_unicast(port, subport, cls));
  endfunction

  // Faulty headers go out ahead of the queues and spend no credit
  function void inject(string fault, int port, int subport = 0, int cls = 0);
    rdg_cell item = make_unicast(port, subport, cls);
    item.fault = fault;
    item.credited = 0;
    // Only a item sent beyond credit belongs to a domain
    if (fault != "no_credit") item.domain = -1;
    if (fault == "malformed_two_bits") item.bitmap[(port + 1) % NUM_OUTPUTS] = 1'b1;
    if (fault == "malformed_high_bit") item.bitmap[NUM_OUTPUTS + rng.below(BITMAP_W - NUM_OUTPUTS)] = 1'b1;
    fault_queue.push_back(item);
  endfunction

  // A multicast cell beyond the domain's credit
  function void inject_multicast(int group, logic [BITMAP_W-1:0] bitmap, int cls);
    rdg_cell item = make_multicast(group, bitmap, cls);
    item.fault = "no_credit";
    item.credited = 0;
    fault_queue.push_back(item);
  endfunction

  // Plane markers
  // A marker is a good unicast header with an empty bitmap. The group,
  // class and sub-port fields are ignored, so we fill them at random.
  function rdg_cell make_marker(bit bad_crc);
    rdg_cell item = new();
    item.input_port = index;
    item.marker = 1;
    item.credited = 0;
    item.group = rng.below(NUM_GROUPS);
    item.bitmap = '0;
    item.cls = rng.below(NUM_CLASSES);
    item.subport_field = rng.below(NUM_SUBPORTS);
    if (bad_crc) item.fault = "marker_bad_crc";
    return item;
  endfunction

  // A marker ahead of the queues, in either plane state
  function void inject_marker(bit bad_crc = 0);
    fault_queue.push_back(make_marker(bad_crc));
  endfunction

  // The input goes to the given state from the header it sends in slot
  // at_slot on; the core sees that header cfg.header_delay slots later.
  // Switches take effect in the order of their slots.
  function void switch_plane(plane_state_e state, int at_slot);
    plane_switch_t entry = '{at_slot, state};
    int position = plane_switches.size();
    while (position > 0 && plane_switches[position - 1].slot > at_slot) position--;
    plane_switches.insert(position, entry);
  endfunction

  function void set_standby(int at_slot);
    switch_plane(PLANE_STANDBY, at_slot);
  endfunction

  function void set_active(int at_slot);
    switch_plane(PLANE_ACTIVE, at_slot);
  endfunction

  // State of the header sent in a given slot, switches still to come included
  function plane_state_e plane_state_at(int slot);
    plane_state_e state = plane_state;
    foreach (plane_switches[position]) if (plane_switches[position].slot <= slot) state = plane_switches[position].state;
    return state;
  endfunction

  function void apply_plane_switches(int slot);
    while (plane_switches.size() > 0 && plane_switches[0].slot <= slot) plane_state = plane_switches.pop_front().state;
  endfunction

  function bit next_marker_bad();
    if (marker_crc_errors > 0) begin
      marker_crc_errors--;
      return 1;
    end
    return rng.chance(marker_crc_ppm);
  endfunction

  // Sources
  function int pick_dest_port();
    int candidates[$];
    for (int port = 0; port < NUM_PORTS; port++)
      if (cfg.port_enable[port] && dest_mask[port]) candidates.push_back(port);
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  function void generate_cells(int slot);
    if (!cfg.port_enable[index] || plane_state == PLANE_STANDBY) return;
    case (source)
      SOURCE_UNIFORM: begin
        if (queued < queue_cap && rng.chance(load_ppm)) begin
          int group = rng.below(NUM_GROUPS);
          if (rng.chance(multicast_ppm) && cfg.domain_live(index, MC_DOMAIN_BASE + group)) begin
            logic [BITMAP_W-1:0] bitmap = '0;
            bitmap[NUM_OUTPUTS-1:0] = NUM_OUTPUTS'(rng.range(1, (1 << NUM_OUTPUTS) - 1));
            if (rng.chance(broadcast_ppm)) bitmap[NUM_OUTPUTS-1:0] = '1;
            enqueue(make_multicast(group, bitmap, rng.range(class_low, class_high)));
          end else begin
            int port = pick_dest_port();
            if (port >= 0)
              enqueue_unicast(port, rng.below(NUM_SUBPORTS), rng.range(class_low, class_high));
          end
        end
      end
      SOURCE_PERMUTATION: begin
        if (queued < queue_cap && rng.chance(load_ppm))
          enqueue_unicast(dest_port, dest_subport, rng.range(class_low, class_high));
      end
      SOURCE_BURSTY: begin
        // On and off periods with geometric lengths: bursts of mean 30 cells
        // and gaps sized to the load. A burst starts in an idle slot and
        // sends in it, so a start chance of L / (L + 30 (1 - L)) gives load L.
        if (!in_burst) begin
          int gap_ppm;
          if (load_ppm >= 1000000) gap_ppm = 1000000;
          else gap_ppm = int'(longint'(load_ppm) * 1000000 /
                             (longint'(load_ppm) + longint'(mean_burst) * (1000000 - load_ppm)));
          if (gap_ppm > 1000000) gap_ppm = 1000000;
          if (rng.chance(gap_ppm)) begin
            burst_port = pick_dest_port();
            burst_subport = rng.below(NUM_SUBPORTS);
            burst_class = rng.range(class_low, class_high);
            in_burst = burst_port >= 0;
          end
        end
        if (in_burst) begin
          if (queued < queue_cap)
            enqueue_unicast(burst_port, burst_subport, burst_class);
          if (rng.chance(1000000 / mean_burst)) in_burst = 0;
        end
      end
      // every VOQ of the destination set kept non-empty
      SOURCE_SATURATE: begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          int domain = cfg.uc_domain_of(port, dest_subport);
          if (!cfg.port_enable[port] || !dest_mask[port]) continue;
          if (voq[domain * NUM_CLASSES + class_low].size() < 4) enqueue_unicast(port, dest_subport, class_low);
        end
      end
      default: ;
    endcase
  endfunction

  // Credit path: an egress header of output port index, after the delay line
  function void receive_update(int slot, logic [32:0] word);
    credit_entry_t entry;
    egress_header_t header = word;
    int domain = header.update.domain;
    if (egress_crc_good(word) && domain < NUM_DOMAINS) begin
      // the first update after a revoke is the grant
      bit is_grant = !header.update.revoke && revoke_on_link[domain];
      revoke_on_link[domain] = header.update.revoke;
      if (header.update.revoke && lose_revoke[domain] > 0) begin
        lose_revoke[domain]--;
        lost_updates++;
        return;
      end
      if (is_grant && lose_grant[domain] > 0) begin
        lose_grant[domain]--;
        lost_updates++;
        return;
      end
    end
    entry.due = slot + cfg.credit_delay[index];
    entry.word = word;
    credit_line.push_back(entry);
  endfunction

  function void apply_update(logic [32:0] word);
    egress_header_t header = word;
    int domain = header.update.domain;
    int total = header.update.total;
    if (!egress_crc_good(word)) begin
      bad_updates++;
      return;
    end
    if (domain >= NUM_DOMAINS) return;
    // A revoke starts the accounting of the domain afresh, so the cells still
    // on the link no longer count against it
    if (header.update.revoke) begin
      credit[domain] = 0;
      excess[domain] = 0;
      inflight[domain] = 0;
      foreach (header_line[position])
        if (header_line[position].domain == domain) header_line[position].counted = 0;
    end else begin
      credit[domain] += mod256(total - last_total[domain]);
      // with sharing a domain may hold up to UC_LIMIT credits, loans included
      if (domain < MC_DOMAIN_BASE && cfg.shares(domain / NUM_SUBPORTS) && lost_updates == 0 &&
          credit[domain] > cfg.credit_bound(index, domain))
        tb_error($sformatf("input %0d holds %0d credits of domain %0d, above UC_LIMIT %0d", index, credit[domain], domain,
                           cfg.credit_bound(index, domain)));
    end
    last_total[domain] = total;
  endfunction

  function void apply_due_updates(int slot);
    while (credit_line.size() > 0 && credit_line[0].due <= slot) begin
      apply_update(credit_line[0].word);
      void'(credit_line.pop_front());
    end
  endfunction

  // Header path: pick one item with credit, strict class priority and round
  // robin over the domains of a class
  function rdg_cell pick(int slot);
    if (fault_queue.size() > 0) return fault_queue.pop_front();
    if (plane_state == PLANE_STANDBY) return make_marker(next_marker_bad());
    if (urgent.size() > 0 && credit[urgent[0].domain] > 0) begin
      credit[urgent[0].domain]--;
      queued--;
      return urgent.pop_front();
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int position = 0; position < active[cls].size(); position++) begin
        int domain = active[cls][position];
        if (credit[domain] > 0) begin
          int slot_index = domain * NUM_CLASSES + cls;
          rdg_cell item = voq[slot_index].pop_front();
          credit[domain]--;
          queued--;
          active[cls].delete(position);
          if (voq[slot_index].size() > 0) active[cls].push_back(domain);
          return item;
        end
      end
    end
    return null;
  endfunction

  function void send(int slot);
    rdg_cell item;
    cell_header_t header;
    apply_plane_switches(slot);
    item = pick(slot);
    if (item == null) return;
    header.cell_type = item.multicast ? CELL_MULTICAST : CELL_UNICAST;
    header.group = GROUP_W'(item.group);
    header.bitmap = item.bitmap;
    header.cls = CLASS_W'(item.cls);
    header.subport = SUBPORT_W'(item.subport_field);
    header.crc = '0;
    header = seal_header(header);
    if (item.fault inside {"bad_crc", "marker_bad_crc"}) header.crc ^= 8'h01 << rng.below(8);
    if (item.marker) begin
      markers_sent++;
      if (item.fault != "") bad_markers_sent++;
    end
    item.header = header;
    item.send_slot = slot;
    item.core_slot = slot + cfg.header_delay[index];
    if (item.domain >= 0) begin
      item.counted = 1;
      inflight[item.domain]++;
      if (!item.credited) excess[item.domain]++;
    end
    header_line.push_back(item);
    if (!item.marker) sent++;
  endfunction

  // The header that reaches the core in this slot, if any
  function rdg_cell arriving(int slot);
    if (header_line.size() > 0 && header_line[0].core_slot <= slot) begin
      rdg_cell item = header_line.pop_front();
      if (item.counted) inflight[item.domain]--;
      return item;
    end
    return null;
  endfunction

  // A dropped item loses its credit, so it no longer counts against the limit
  // The drop belongs to the slot of the last snapshot, so the snapshot moves too
  function void cell_dropped(rdg_cell item);
    if (item.counted) begin
      excess[item.domain]--;
      excess_snap[item.domain]--;
    end
  endfunction

  function void take_snapshot();
    credit_snap = credit;
    last_snap = last_total;
    inflight_snap = inflight;
    excess_snap = excess;
  endfunction

  // After a reset of the core the revokes restart the accounting, so the
  // cells still on the link no longer count
  function void forget_inflight();
    foreach (header_line[position]) header_line[position].counted = 0;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      inflight[domain] = 0;
      excess[domain] = 0;
    end
  endfunction

  // Markers on the link hold no cell, so a standby input can be idle
  function int cells_on_link();
    int count = 0;
    foreach (header_line[position]) if (!header_line[position].marker) count++;
    return count;
  endfunction

  function bit idle();
    foreach (fault_queue[position]) if (!fault_queue[position].marker) return 0;
    return queued == 0 && cells_on_link() == 0 && urgent.size() == 0;
  endfunction
endclass
