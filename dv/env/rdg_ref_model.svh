// Reference model of the four instances, scoreboards and measurements

typedef enum int {
  CNT_CRC_ERROR,
  CNT_DISABLED_INPUT,
  CNT_DISABLED_OUTPUT,
  CNT_MALFORMED,
  CNT_VIOLATION,
  CNT_FENCE_DROP,
  CNT_ECF_ERROR,
  CNT_EGRESS_OVERFLOW,
  CNT_RAM_SINGLE,
  CNT_RAM_DOUBLE,
  CNT_XCH_SINGLE,
  CNT_XCH_DOUBLE,
  CNT_SLOT_PHASE,
  CNT_MC_EMPTY,
  CNT_CELLS_LOST,
  CNT_DRAIN_ABORT,
  CNT_ARRIVALS,
  CNT_DEPARTURES,
  CNT_CONTEXT_PARITY,
  NUM_COUNTERS
} counter_e;

typedef enum int {
  IRQ_CRC_ERROR = 0,
  IRQ_ECF_ERROR = 1,
  IRQ_VIOLATION = 2,
  IRQ_EGRESS_OVERFLOW = 3,
  IRQ_SLOT_PHASE = 6,
  IRQ_CONTEXT_PARITY = 9
} irq_bit_e;

typedef enum int {
  FATE_NONE,
  FATE_DROP,
  FATE_VIOLATION,
  FATE_MC_EMPTY,
  FATE_ACCEPT,
  FATE_UNKNOWN
} fate_e;

typedef struct {
  bit valid;
  int dest;
  int cls;
  int row;
} choice_t;

typedef struct {
  int land_slot;
  int row;
  int domain;
  bit reinit;
  int header_slot;
} record_t;

typedef struct {
  int total;
  int core_slot;
} share_wait_t;

function automatic string counter_name(int index);
  counter_e value = counter_e'(index);
  return value.name();
endfunction

localparam int NUM_XP = NUM_PORTS * NUM_INPUTS;
localparam int RING = 4;

`include "rdg_class_model.svh"
`include "rdg_share_model.svh"

class rdg_ref_model;
  rdg_cfg cfg;
  rdg_data_slice_model slices;
  rdg_coverage coverage;
  arrival_reason_e reason;
  rdg_ingress_model ingress[NUM_INPUTS];
  rdg_egress_model egress[NUM_PORTS];
  rdg_drain_model drains[NUM_GROUPS];

  // timeline
  bit in_reset;
  int release_cycle;
  int aligned_slot = -1;
  bit check_scheduling = 1;

  // pins recorded per slot
  rdg_cell arrival_cell[RING][NUM_INPUTS];
  logic [31:0] arrival_word[RING][NUM_INPUTS];
  bit arrival_valid[RING][NUM_INPUTS];
  int arrival_slot[RING];
  int arrival_class[RING];   // 0 ignored, 1 normal, 2 not predictable
  int arrival_cycle[RING];
  logic [15:0] field_word[RING][NUM_PORTS];
  store_cmd_t store_seen[RING][NUM_GROUPS * NUM_INPUTS];

  // queues and pools
  rdg_cell xq[NUM_XP * XP_QUEUES][$];
  int dest_count[NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int port_queued[NUM_PORTS];
  int uc_occ[NUM_XP][NUM_SUBPORTS];
  int fresh[NUM_XP];
  bit addr_free[NUM_XP][XP_DEPTH];
  logic [NUM_OUTPUTS-1:0] mc_fanout[NUM_GROUPS][NUM_INPUTS][XP_DEPTH];
  int mc_live[NUM_GROUPS][NUM_INPUTS];
  rdg_cell cell_by_id[int unsigned];

  // egress credit tracker
  int eg_sent[NUM_PORTS][NUM_AREAS];
  int eg_reported[NUM_PORTS][NUM_AREAS];
  bit eg_waiting[NUM_PORTS];
  bit [NUM_AREAS-1:0] eg_empty_seen[NUM_PORTS];

  // arbiter, and the turn position of its last decision
  rdg_class_model classes;
  int turn[NUM_PORTS];
  int turn_served[NUM_PORTS];
  rdg_shape_model shape;
  rdg_mark_model marks;
  mark_measure_t mark_measure[NUM_PORTS];
  rdg_share_model share;
  rdg_plane_model plane;
  int now_cycle = -1;
  bit fenced_holding[NUM_PORTS];

  // coalescer, per input and domain
  int total[NUM_INPUTS][NUM_DOMAINS];
  int frozen_total[NUM_INPUTS][NUM_DOMAINS];
  bit frozen[NUM_INPUTS][NUM_DOMAINS];
  bit granted[NUM_INPUTS][NUM_DOMAINS];
  int reported[NUM_INPUTS][NUM_DOMAINS];
  int dirty_since[NUM_INPUTS][NUM_DOMAINS];
  record_t mc_records[$];
  share_wait_t share_wait[NUM_INPUTS][NUM_DOMAINS][$];

  // Reinit and deferred release records still to go: the first slot in
  // which each may be on the exchange. The lanes of outputs that decide a
  // multicast cell are taken, and so is a row's immediate record by an
  // immediate release.
  int release_from[NUM_GROUPS][NUM_INPUTS][$];
  int release_reinit_slot[NUM_GROUPS][NUM_INPUTS];
  bit [NUM_OUTPUTS-1:0] mc_lanes_taken[NUM_GROUPS];
  bit immediate_used[NUM_GROUPS][NUM_INPUTS];
  int deferred_now[NUM_GROUPS][NUM_INPUTS];
  int reinit_cleared[NUM_GROUPS][NUM_INPUTS][XP_DEPTH];
  int deferred_count;
  int late_records_sent;

  // crosspoints that a double error may fence in a slot not seen outside,
  // and fences seen in this slot's store commands
  bit fence_risk[NUM_XP];
  int fence_seen[$];

  // drain sequencers: flush, fences, egress reload, revokes and grants
  bit flush_on[NUM_PORTS];
  rdg_cell flush_pick[NUM_PORTS];
  bit fenced[NUM_XP];
  int fenced_count[NUM_PORTS];
  bit sched_loose[NUM_PORTS];
  bit eg_reload[NUM_PORTS];
  int revokes_seen[NUM_INPUTS][NUM_DOMAINS];
  int revoke_seen_slot[NUM_INPUTS][NUM_DOMAINS];
  int domain_departures[NUM_INPUTS][NUM_DOMAINS];
  int grant_earliest[NUM_INPUTS][NUM_DOMAINS];
  // a grant the core has sent and the egress headers have not yet shown,
  // and whether it was an enable grant
  bit grant_unseen[NUM_INPUTS][NUM_DOMAINS];
  bit enable_unseen[NUM_INPUTS][NUM_DOMAINS];
  // a domain that a test lets follow its updates, where the model cannot
  // tell a fence's slot
  int loose_until[NUM_INPUTS][NUM_DOMAINS];
  int discarded;

  // counters and interrupts per instance; a counter with a range instead of
  // an exact value has its bounds here
  int counter[NUM_GROUPS][NUM_COUNTERS];
  int counter_min[NUM_GROUPS][NUM_COUNTERS];
  int counter_max[NUM_GROUPS][NUM_COUNTERS];
  int crc_input[NUM_GROUPS][NUM_INPUTS];
  bit [9:0] irq[NUM_GROUPS];
  logic [31:0] violation_capture[NUM_GROUPS];

  // clocks in which edges out of phase set IRQ_STATUS.SLOT_PHASE and
  // raise CNT_SLOT_PHASE, oldest first
  int slot_phase_set_due[$];
  int slot_phase_count_due[$];

  // weights committed in mid-traffic, live from a given slot
  int weight_change_slot[NUM_GROUPS] = '{default: -1};
  int next_weight[NUM_PORTS][NUM_INPUTS];

  // measurements
  int busy_start = -1;
  int busy_end = -1;
  int busy_slots[NUM_PORTS];
  int window_departures[NUM_PORTS][NUM_INPUTS];
  int latency_count;
  int latency_min = 1 << 30;
  int latency_max;
  longint latency_sum;
  longint all_latency_sum;
  int all_latency_count;
  int all_latency_max;
  int share_count;
  int share_min = 1 << 30;
  int share_max;
  int mc_share_count;
  int mc_share_min = 1 << 30;
  int mc_share_max;
  int delivered;
  int delivered_port[NUM_PORTS];
  int accepted;
  // copies lost to a reset, a reinit or an arrival of unknown fate
  int lost;
  int mismatches;
  int dirty_limit;
  longint wrr_peak;

  function new(rdg_cfg cfg, rdg_data_slice_model slices);
    this.cfg = cfg;
    this.slices = slices;
    coverage = new();
    shape = new(coverage);
    marks = new(coverage);
    share = new(cfg, coverage);
    plane = new(coverage);
    for (int group = 0; group < NUM_GROUPS; group++) drains[group] = new(group, this);
    classes = new();
    dirty_limit = 2 * NUM_DOMAINS + 8;
    reset_core();
  endfunction

  // Indices
  function int xp_index(int port, int row);
    return port * NUM_INPUTS + row;
  endfunction

  function int queue_index(int port, int row, int dest, int cls);
    int queue_number = (dest == MC_AREA_INDEX) ? UC_QUEUES + cls : dest * NUM_CLASSES + cls;
    return xp_index(port, row) * XP_QUEUES + queue_number;
  endfunction

  function int dest_of(rdg_cell item);
    return item.multicast ? MC_AREA_INDEX : item.subport;
  endfunction

  // Reset of the whole chip
  // A reset loses the copies still queued. A multicast cell may have left
  // at some of its outputs already, and those copies stay delivered.
  function void reset_core();
    foreach (cell_by_id[id]) begin
      rdg_cell item = cell_by_id[id];
      item.lost_copies |= item.pending;
      lost += $countones(item.pending);
      item.pending = '0;
    end
    cell_by_id.delete();
    for (int index = 0; index < NUM_XP * XP_QUEUES; index++) xq[index].delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_queued[port] = 0;
      turn[port] = 0;
      eg_waiting[port] = 1;
      eg_empty_seen[port] = '0;
      for (int area = 0; area < NUM_AREAS; area++) begin
        eg_sent[port][area] = 0;
        eg_reported[port][area] = 0;
        for (int cls = 0; cls < NUM_CLASSES; cls++) dest_count[port][area][cls] = 0;
      end
    end
    cfg.reset_registers();
    classes.reset();
    shape.reset();
    marks.reset();
    if (share != null) share.reset();
    if (plane != null) plane.reset(now_cycle);
    for (int xp = 0; xp < NUM_XP; xp++) begin
      fresh[xp] = -1;
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) uc_occ[xp][subport] = 0;
      for (int addr = 0; addr < XP_DEPTH; addr++) addr_free[xp][addr] = 0;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int row = 0; row < NUM_INPUTS; row++) begin
        mc_live[group][row] = 0;
        crc_input[group][row] = 0;
        for (int addr = 0; addr < XP_DEPTH; addr++) mc_fanout[group][row][addr] = '0;
      end
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        counter[group][index] = 0;
        counter_min[group][index] = -1;
        counter_max[group][index] = -1;
      end
      irq[group] = '0;
      violation_capture[group] = '0;
    end
    slot_phase_set_due.delete();
    slot_phase_count_due.delete();
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        total[row][domain] = 0;
        frozen_total[row][domain] = 0;
        frozen[row][domain] = 1;
        granted[row][domain] = 0;
        reported[row][domain] = 0;
        dirty_since[row][domain] = -1;
        share_wait[row][domain].delete();
      end
    end
    mc_records.delete();
    reset_releases();
    for (int index = 0; index < RING; index++) begin
      arrival_slot[index] = -1;
      arrival_class[index] = 0;
    end
    aligned_slot = -1;
    for (int group = 0; group < NUM_GROUPS; group++) drains[group].reset();
    for (int port = 0; port < NUM_PORTS; port++) begin
      flush_on[port] = 0;
      flush_pick[port] = null;
      fenced_count[port] = 0;
      eg_reload[port] = 0;
    end
    for (int xp = 0; xp < NUM_XP; xp++) fenced[xp] = 0;
    for (int row = 0; row < NUM_INPUTS; row++)
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        revokes_seen[row][domain] = 0;
        revoke_seen_slot[row][domain] = -1;
        domain_departures[row][domain] = 0;
        grant_earliest[row][domain] = -1;
        grant_unseen[row][domain] = 0;
        enable_unseen[row][domain] = 0;
        loose_until[row][domain] = -1;
      end
  endfunction

  // Timeline
  function void note_reset_assert();
    if (queued_total() > 0) coverage.event_cg.sample(0);
    in_reset = 1;
    reset_core();
    slices.tag.delete();
    for (int row = 0; row < NUM_INPUTS; row++) if (ingress[row] != null) ingress[row].forget_inflight();
  endfunction

  function void note_reset_release(int cycle);
    in_reset = 0;
    release_cycle = cycle;
  endfunction

  // The first rising edge of the strobe after reset, in slot or in the
  // waiting clocks after it: the next phase 0 begins the first aligned slot
  function void note_sync(int slot);
    if (!in_reset && aligned_slot < 0) aligned_slot = slot + 1;
  endfunction

  // A later edge in another phase or in a waiting clock, in the given
  // clock c. The status bit is set from clock c + 3 and the count is one
  // higher from c + 4, in every instance.
  function void note_strobe_out_of_phase(int cycle);
    coverage.event_cg.sample(1);
    slot_phase_set_due.push_back(cycle + 3);
    slot_phase_count_due.push_back(cycle + 4);
  endfunction

  // Start of a clock, before anything of the clock is taken. A clear of
  // IRQ_STATUS at the end of the clock before has already been applied, so
  // a set due in this clock wins over it.
  function void note_clock(int cycle);
    now_cycle = cycle;
    while (slot_phase_set_due.size() > 0 && slot_phase_set_due[0] <= cycle) begin
      void'(slot_phase_set_due.pop_front());
      for (int group = 0; group < NUM_GROUPS; group++) irq[group][IRQ_SLOT_PHASE] = 1'b1;
    end
    while (slot_phase_count_due.size() > 0 && slot_phase_count_due[0] <= cycle) begin
      void'(slot_phase_count_due.pop_front());
      for (int group = 0; group < NUM_GROUPS; group++) counter[group][CNT_SLOT_PHASE]++;
    end
  endfunction

  function bit aligned_before(int slot);
    return !in_reset && aligned_slot >= 0 && aligned_slot < slot;
  endfunction

  // Pins, recorded in the slot they were sampled
  function void record_arrivals(int slot, int sample_cycle, rdg_cell cells[NUM_INPUTS], logic [31:0] words[NUM_INPUTS],
                                bit valids[NUM_INPUTS], logic [15:0] fields[NUM_PORTS]);
    int ring = slot % RING;
    arrival_slot[ring] = slot;
    arrival_cycle[ring] = sample_cycle;
    if (in_reset || aligned_slot < 0 || aligned_slot > slot) arrival_class[ring] = 0;
    else if (sample_cycle < release_cycle + XP_DEPTH + 8) arrival_class[ring] = 2;
    else arrival_class[ring] = 1;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      arrival_cell[ring][row] = cells[row];
      arrival_word[ring][row] = words[row];
      arrival_valid[ring][row] = valids[row];
    end
    for (int port = 0; port < NUM_PORTS; port++) field_word[ring][port] = fields[port];
  endfunction

  // Store commands of slot s belong to the headers of slot s - 1; the data
  // slices take the payload that came with those headers.
  function void observe_store(int slot, store_cmd_t commands[NUM_GROUPS * NUM_INPUTS]);
    int ring = (slot - 1) % RING;
    for (int index = 0; index < NUM_GROUPS * NUM_INPUTS; index++) begin
      int group = index / NUM_INPUTS;
      int row = index % NUM_INPUTS;
      store_seen[slot % RING][index] = commands[index];
      if (commands[index].valid !== 1'b1) continue;
      if (arrival_slot[ring] != slot - 1 || !arrival_valid[ring][row] || arrival_cell[ring][row] == null) begin
        tb_error($sformatf("store command of instance %0d row %0d with no header in the slot before", group, row));
        continue;
      end
      slices.store(group, row, commands[index].fanout, commands[index].addr, arrival_cell[ring][row].id);
    end
  endfunction

  // Egress credit
  function bit area_has_credit(int port, int area);
    if (eg_waiting[port]) return 0;
    if (eg_reload[port] && area < NUM_SUBPORTS) return 0;
    return mod256(eg_sent[port][area] - eg_reported[port][area]) < cfg.eg_limit[port][area];
  endfunction

  // Ignored while disabled or flushed
  function void apply_field(int port, logic [15:0] word, bit flushing);
    egress_field_t field = word;
    int group = port / NUM_OUTPUTS;
    int area = field.area;
    if (!cfg.enabled_in(group, port) || flushing) return;
    if (!field_check_good(word) || area >= NUM_AREAS) begin
      coverage.event_cg.sample(4);
      counter[group][CNT_ECF_ERROR]++;
      irq[group][IRQ_ECF_ERROR] = 1;
      return;
    end
    // After a mode change the unicast areas wait for an empty report again
    if (eg_reload[port] && !eg_waiting[port] && area < NUM_SUBPORTS) begin
      eg_reported[port][area] = field.total;
      if (field.empty) eg_empty_seen[port][area] = 1'b1;
      if (eg_empty_seen[port][NUM_SUBPORTS-1:0] == '1) begin
        eg_reload[port] = 0;
        for (int index = 0; index < NUM_SUBPORTS; index++) eg_sent[port][index] = eg_reported[port][index];
      end
      return;
    end
    if (eg_waiting[port]) begin
      eg_reported[port][area] = field.total;
      if (field.empty) eg_empty_seen[port][area] = 1'b1;
      if (eg_empty_seen[port] == '1) begin
        eg_waiting[port] = 0;
        for (int index = 0; index < NUM_AREAS; index++) eg_sent[port][index] = eg_reported[port][index];
      end
      return;
    end
    if (mod256(field.total - eg_reported[port][area]) > mod256(eg_sent[port][area] - eg_reported[port][area])) begin
      tb_info($sformatf("egress overflow expected: port %0d area %0d reports %0d, sent %0d, last report %0d",
                        port, area, field.total, eg_sent[port][area], eg_reported[port][area]));
      counter[group][CNT_EGRESS_OVERFLOW]++;
      irq[group][IRQ_EGRESS_OVERFLOW] = 1;
      eg_sent[port][area] = field.total;
      eg_reported[port][area] = field.total;
      return;
    end
    eg_reported[port][area] = field.total;
  endfunction

  // Arbiter of one output: destination turn, strict class, smooth WRR.
  // A flush ignores egress credit and the buckets.
  function bit dest_ready(int port, int dest, bit buckets = 1);
    if (!flush_on[port] && !area_has_credit(port, dest)) return 0;
    if (!flush_on[port] && buckets && !shape.open(port, dest, cfg.subport_mode[port])) return 0;
    if (fenced_count[port] > 0) begin
      coverage.corner_cg.sample(CORNER_FENCE);
      return eligible_classes(port, dest) != '0;
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) if (dest_count[port][dest][cls] > 0) return 1;
    return 0;
  endfunction

  // One pointer of eight turns in both modes; in port mode its parity picks
  // SP0 or MC
  function int turn_positions(int port);
    return 2 * NUM_SUBPORTS;
  endfunction

  function int dest_at(int port, int position);
    if (position % 2) return MC_AREA_INDEX;
    return cfg.subport_mode[port] ? position / 2 : 0;
  endfunction

  // Destinations of the output's mode with an eligible queue, by every rule
  // but the buckets
  function bit [NUM_AREAS-1:0] backlog_mask(int port);
    bit [NUM_AREAS-1:0] mask = '0;
    if (port_queued[port] == 0) return mask;
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      if (dest != MC_AREA_INDEX && dest != 0 && !cfg.subport_mode[port]) continue;
      mask[dest] = dest_ready(port, dest, 0);
    end
    return mask;
  endfunction

  function void eligible_rows(int port, int dest, int cls, ref int rows[$]);
    rows.delete();
    for (int row = 0; row < NUM_INPUTS; row++)
      if (xq[queue_index(port, row, dest, cls)].size() > 0 && !fenced[xp_index(port, row)]) rows.push_back(row);
  endfunction

  // Classes of a destination with an eligible crosspoint
  function bit [NUM_CLASSES-1:0] eligible_classes(int port, int dest);
    bit [NUM_CLASSES-1:0] mask = '0;
    int rows[$];
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      eligible_rows(port, dest, cls, rows);
      mask[cls] = rows.size() > 0;
    end
    return mask;
  endfunction

  function choice_t decide(int port);
    choice_t choice;
    int positions = turn_positions(port);
    int rows[$];
    choice.valid = 0;
    if (port_queued[port] == 0) return choice;
    for (int step_index = 0; step_index < positions; step_index++) begin
      int dest = dest_at(port, (turn[port] + step_index) % positions);
      if (dest_ready(port, dest)) begin
        choice.valid = 1;
        choice.dest = dest;
        break;
      end
    end
    if (!choice.valid) begin
      coverage.event_cg.sample(2);
      return choice;
    end
    choice.cls = classes.pick(port, choice.dest, eligible_classes(port, choice.dest));
    if (choice.cls < 0) begin
      choice.valid = 0;
      return choice;
    end
    eligible_rows(port, choice.dest, choice.cls, rows);
    choice.row = classes.pick_row(port, choice.dest, choice.cls, rows, cfg.weight[port]);
    return choice;
  endfunction

  // Move the arbiter state past a departure, whether or not we predicted it
  function void advance_arbiter(int port, int dest, int cls, int row);
    int positions = turn_positions(port);
    int rows[$];
    bit [NUM_CLASSES-1:0] eligible = eligible_classes(port, dest);
    rdg_class_sched sched = classes.sched[port][dest];
    coverage.class_cg.sample(sched.strict, sched.step_of(eligible), sched.min_bw[cls]);
    classes.advance(port, dest, cls, eligible);
    eligible_rows(port, dest, cls, rows);
    if (classes.advance_rows(port, dest, cls, row, rows, cfg.weight[port])) begin
      counter[port / NUM_OUTPUTS][CNT_CONTEXT_PARITY]++;
      irq[port / NUM_OUTPUTS][IRQ_CONTEXT_PARITY] = 1'b1;
    end
    wrr_peak = classes.xp_peak;
    turn[port] = turn[port] % positions;
    for (int step_index = 0; step_index < positions; step_index++) begin
      int position = (turn[port] + step_index) % positions;
      if (dest_at(port, position) == dest) begin
        turn[port] = (position + 1) % positions;
        turn_served[port] = position;
        break;
      end
    end
  endfunction

  // Arrival checks in the order of the specification
  function fate_e evaluate(int group, int row, logic [31:0] word, output logic [NUM_OUTPUTS-1:0] fanout);
    cell_header_t header = word;
    logic [NUM_OUTPUTS-1:0] filtered;
    fanout = '0;
    reason = REASON_ACCEPT;
    if (rdg_plane_model::is_marker(1, word)) return FATE_NONE;
    if (!cfg.enabled_in(group, row)) begin
      counter[group][CNT_DISABLED_INPUT]++;
      reason = REASON_DISABLED_INPUT;
      return FATE_DROP;
    end
    if (!header_crc_good(word)) begin
      counter[group][CNT_CRC_ERROR]++;
      crc_input[group][row]++;
      irq[group][IRQ_CRC_ERROR] = 1;
      start_resync(group, row);
      reason = REASON_CRC;
      return FATE_DROP;
    end
    if (int'(header.group) != group) return FATE_NONE;
    if ((header.bitmap >> NUM_OUTPUTS) != 0 ||
        (header.cell_type == CELL_UNICAST && popcount16(header.bitmap) > 1)) begin
      counter[group][CNT_MALFORMED]++;
      reason = REASON_MALFORMED;
      return FATE_DROP;
    end
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++)
      filtered[output_index] = header.bitmap[output_index] && cfg.enabled_in(group, group * NUM_OUTPUTS + output_index) &&
                               !flush_on[group * NUM_OUTPUTS + output_index];
    if (filtered != header.bitmap[NUM_OUTPUTS-1:0]) begin
      counter[group][CNT_DISABLED_OUTPUT]++;
      reason = REASON_DISABLED_OUTPUT;
    end
    if (filtered == '0) begin
      if (header.cell_type == CELL_UNICAST) return FATE_DROP;
      counter[group][CNT_MC_EMPTY]++;
      reason = REASON_MC_EMPTY;
      return FATE_MC_EMPTY;
    end
    fanout = filtered;
    if (header.cell_type == CELL_UNICAST) begin
      int output_index = 0;
      int port, xp, subport;
      for (int index = 0; index < NUM_OUTPUTS; index++) if (filtered[index]) output_index = index;
      port = group * NUM_OUTPUTS + output_index;
      xp = xp_index(port, row);
      subport = cfg.subport_mode[port] ? int'(header.subport) : 0;
      // Our grant flag is set when the grant shows in an egress header, which
      // is later than in the chip; no credited cell can come in between.
      if (!granted[row][port * NUM_SUBPORTS + subport]) begin
        counter[group][CNT_DISABLED_INPUT]++;
        reason = REASON_NOT_GRANTED;
        fanout = '0;
        return FATE_DROP;
      end
      if (fenced[xp]) begin
        counter[group][CNT_FENCE_DROP]++;
        fanout = '0;
        return FATE_DROP;
      end
      if (cfg.shares(port) ? uc_occ[xp][subport] >= share.alloc[xp][subport]
                           : uc_occ[xp][subport] >= cfg.uc_area(port, row)) begin
        note_violation(group, row, output_index, subport);
        return FATE_VIOLATION;
      end
    end else begin
      if (!granted[row][MC_DOMAIN_BASE + group]) begin
        counter[group][CNT_DISABLED_INPUT]++;
        reason = REASON_NOT_GRANTED;
        fanout = '0;
        return FATE_DROP;
      end
      if (mc_live[group][row] >= cfg.mc_area[group][row]) begin
        note_violation(group, row, 0, MC_AREA_INDEX);
        return FATE_VIOLATION;
      end
      mc_fence_filter(group, row, fanout);
      if (fanout == '0) return FATE_MC_EMPTY;
    end
    counter[group][CNT_ARRIVALS]++;
    return FATE_ACCEPT;
  endfunction

  function void note_violation(int group, int row, int output_index, int area);
    tb_info($sformatf("credit violation expected: instance %0d row %0d output %0d area %0d", group, row, output_index, area));
    counter[group][CNT_VIOLATION]++;
    reason = REASON_VIOLATION;
    irq[group][IRQ_VIOLATION] = 1;
    if (!violation_capture[group][31]) begin
      violation_capture[group] = '0;
      violation_capture[group][31] = 1'b1;
      violation_capture[group][21:16] = 6'(row);
      violation_capture[group][11:8] = 4'(output_index);
      violation_capture[group][2:0] = 3'(area);
    end
  endfunction

  // A header CRC error asks the drain sequencer for a resync of the input
  function void start_resync(int group, int row);
    drains[group].hardware_resync(row);
  endfunction

  // Allocation check of one accepted item
  function void check_store(int group, int row, rdg_cell item, logic [NUM_OUTPUTS-1:0] fanout, store_cmd_t command);
    if (command.valid !== 1'b1) begin
      tb_error($sformatf("instance %0d accepted %s but gave no store command", group, item.describe()));
      return;
    end
    if (command.cell_type != (item.multicast ? CELL_MULTICAST : CELL_UNICAST) || command.fanout !== fanout)
      tb_error($sformatf("store command of instance %0d row %0d: type %0d fan-out %b, expected type %0d fan-out %b",
                         group, row, command.cell_type, command.fanout, item.multicast, fanout));
    item.addr = command.addr;
    if (!item.multicast) begin
      int port = item.port;
      int xp = xp_index(port, row);
      if (fresh[xp] < 0) fresh[xp] = cfg.mc_area[group][row];
      if (fresh[xp] < XP_DEPTH) begin
        if (int'(command.addr) != fresh[xp])
          tb_error($sformatf("instance %0d row %0d output %0d: address %0d, expected fresh address %0d",
                             group, row, port % NUM_OUTPUTS, command.addr, fresh[xp]));
        fresh[xp]++;
      end else if (!addr_free[xp][command.addr]) begin
        tb_error($sformatf("instance %0d row %0d output %0d: address %0d is not free",
                           group, row, port % NUM_OUTPUTS, command.addr));
      end
      addr_free[xp][command.addr] = 0;
    end else begin
      if (int'(command.addr) >= cfg.mc_area[group][row] || mc_fanout[group][row][command.addr] != '0)
        tb_error($sformatf("instance %0d row %0d: multicast address %0d not free in an area of %0d",
                           group, row, command.addr, cfg.mc_area[group][row]));
      mc_fanout[group][row][command.addr] = fanout;
      mc_live[group][row]++;
    end
  endfunction

  function void enqueue_cell(int group, rdg_cell item, logic [NUM_OUTPUTS-1:0] fanout);
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
      int port = group * NUM_OUTPUTS + output_index;
      int dest = dest_of(item);
      if (!fanout[output_index]) continue;
      xq[queue_index(port, item.input_port, dest, item.cls)].push_back(item);
      dest_count[port][dest][item.cls]++;
      port_queued[port]++;
      item.pending[port] = 1'b1;
      if (!item.multicast) begin
        uc_occ[xp_index(port, item.input_port)][item.subport]++;
        share.arrival(xp_index(port, item.input_port), item.subport);
      end
    end
    item.accepted = 1;
    cell_by_id[item.id] = item;
    accepted++;
  endfunction

  // Coalescer records
  function void credit_record(int row, int domain, int count);
    if (frozen[row][domain] || count == 0) return;
    total[row][domain] = mod256(total[row][domain] + count);
    if (dirty_since[row][domain] < 0) dirty_since[row][domain] = current_slot;
  endfunction

  // Multicast releases whose record has not landed yet
  function int releases_pending(int row, int domain);
    int count = release_from[domain - MC_DOMAIN_BASE][row].size();
    foreach (mc_records[position])
      if (mc_records[position].row == row && mc_records[position].domain == domain) count++;
    return count;
  endfunction

  // The limit of a domain, or its allocation where its crosspoint shares
  function int domain_bound(int row, int domain);
    if (share.domain_shares(domain)) return share.alloc[xp_index(domain / NUM_SUBPORTS, row)][domain % NUM_SUBPORTS];
    return cfg.domain_limit(row, domain);
  endfunction

  // A unicast departure or discard: its record counts by the flags
  function int unicast_departure(int port, rdg_cell item, int core_slot);
    int xp = xp_index(port, item.input_port);
    int count = share.depart(xp, item.subport, core_slot);
    uc_occ[xp][item.subport]--;
    addr_free[xp][item.addr] = 1;
    credit_record(item.input_port, item.domain, count);
    return count;
  endfunction

  function int domain_occupancy(int row, int domain);
    if (domain >= MC_DOMAIN_BASE) return mc_live[domain - MC_DOMAIN_BASE][row];
    return uc_occ[xp_index(domain / NUM_SUBPORTS, row)][domain % NUM_SUBPORTS];
  endfunction

  // Grant of slot u, after the departures and credit records of u: the
  // limit, or A = max(G, n) at a sharing crosspoint, less the occupancy,
  // which counts the release records of the row still to go out. The domain
  // takes records from slot u + 1.
  function void grant_sent(int row, int domain, int u, bit enable_grant = 0);
    int bound, occupancy, amount;
    int group = domain >= MC_DOMAIN_BASE ? domain - MC_DOMAIN_BASE : domain / NUM_SUBPORTS / NUM_OUTPUTS;
    if (!frozen[row][domain])
      tb_error($sformatf("input %0d domain %0d: grant in slot %0d of a domain that is not frozen", row, domain, u));
    if (share.domain_shares(domain))
      share.grant(xp_index(domain / NUM_SUBPORTS, row), domain % NUM_SUBPORTS, domain_occupancy(row, domain));
    bound = domain_bound(row, domain);
    occupancy = domain_occupancy(row, domain);
    if (domain >= MC_DOMAIN_BASE) occupancy += row_records_pending(domain - MC_DOMAIN_BASE, row, u);
    amount = bound > occupancy ? bound - occupancy : 0;
    if (!cfg.domain_live(row, domain))
      tb_error($sformatf("input %0d domain %0d: grant in slot %0d of a domain that is not live", row, domain, u));
    coverage.grant_cg.sample(cfg.round_trip(row), bound, cfg.subport_mode[domain / NUM_SUBPORTS], !enable_grant);
    if (bound == 1 && cfg.round_trip(row) == 64) coverage.corner_cg.sample(CORNER_LIMIT1_RTT64);
    total[row][domain] = mod256(frozen_total[row][domain] + amount);
    frozen[row][domain] = 0;
    grant_earliest[row][domain] = -1;
    grant_unseen[row][domain] = 1;
    enable_unseen[row][domain] = enable_grant;
    drains[group].walk_granted[row][domain] = 1;
    dirty_since[row][domain] = u;
  endfunction

  // Core slot u. We run one slot behind the pins, because the store commands
  // and the retrieve commands of slot u + 1 are what show the arrivals and
  // decisions of slot u; those are predicted, compared and applied here.
  function void process_slot(int slot, retrieve_cmd_t retrieves[NUM_PORTS], bit egress_valid[NUM_PORTS],
                             logic [32:0] egress_words[NUM_PORTS]);
    int core_slot = slot - 1;
    int ring = core_slot % RING;
    choice_t predicted[NUM_PORTS];
    rdg_cell departing[NUM_PORTS];
    int dest_seen[NUM_PORTS];
    fate_e fates[NUM_GROUPS][NUM_INPUTS];
    logic [NUM_OUTPUTS-1:0] fanouts[NUM_GROUPS][NUM_INPUTS];
    bit crc_seen[NUM_GROUPS];
    bit disabled_seen[NUM_GROUPS];
    bit multicast_seen[NUM_GROUPS];
    bit field_flush[NUM_PORTS];
    bit decisions_live = aligned_before(core_slot);
    bit [NUM_OUTPUTS-1:0] column_busy[NUM_GROUPS];
    bit [NUM_OUTPUTS-1:0] column_doubt[NUM_GROUPS];

    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (weight_change_slot[group] < 0 || core_slot < weight_change_slot[group]) continue;
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
        for (int row = 0; row < NUM_INPUTS; row++) cfg.weight[port][row] = next_weight[port][row];
      weight_change_slot[group] = -1;
    end

    marks.start_slot(core_slot, classes.commit_slot, shape.commit_slot);
    shape.start_slot(core_slot, classes.commit_slot);
    classes.start_slot(core_slot);

    share.now = core_slot;
    for (int group = 0; group < NUM_GROUPS; group++) drains[group].slot_start(core_slot);
    for (int port = 0; port < NUM_PORTS; port++)
      classes.output_settings(port, cfg.subport_mode[port], cfg.enabled_in(port / NUM_OUTPUTS, port));

    plane.start_slot();
    plane_sample(column_busy, column_doubt);

    // Decisions of slot u
    for (int port = 0; port < NUM_PORTS; port++) begin
      int group = port / NUM_OUTPUTS;
      departing[port] = null;
      mark_measure[port].valid = 0;
      predicted[port].valid = 0;
      flush_pick[port] = null;
      if (decisions_live && flush_on[port]) begin
        drains[group].flush_decision(port, retrieves[port], egress_valid[port]);
        if (flush_pick[port] != null) shape.note_flush(port);
        continue;
      end
      if (decisions_live) begin
        predicted[port] = decide(port);
        mark_immediate(port, core_slot);
        shape_sample(port, core_slot, predicted[port].valid);
      end
      if (retrieves[port].valid !== 1'b1) begin
        if (egress_valid[port] === 1'b1)
          tb_error($sformatf("port %0d: egress header has item valid without a retrieve command", port));
        if (predicted[port].valid && check_scheduling && !sched_loose[port]) begin
          tb_error($sformatf("port %0d idle in slot %0d while destination %0d class %0d row %0d is eligible",
                             port, core_slot, predicted[port].dest, predicted[port].cls, predicted[port].row));
          mismatches++;
        end
        // work conservation under shaping, also where the schedule is not checked
        if (predicted[port].valid && shape.any_enabled(port)) begin
          shape.idle_open[port]++;
          if (!check_scheduling && !sched_loose[port])
            tb_error($sformatf("port %0d idle in slot %0d while destination %0d is open", port, core_slot,
                               predicted[port].dest));
        end
        continue;
      end
      departing[port] = take_departure(port, retrieves[port], egress_valid[port], egress_words[port]);
      if (departing[port] == null) continue;
      mark_measure[port] = measure_mark(port, departing[port]);
      dest_seen[port] = dest_of(departing[port]);
      if (!shape.open(port, dest_seen[port], cfg.subport_mode[port])) begin
        shape.nonconform_departures++;
        tb_error($sformatf("port %0d departed %s in slot %0d while its %s bucket held %0d of 65,536 tokens",
                           port, departing[port].describe(), core_slot,
                           shape.conforms(port, PORT_BUCKET) ? "sub-port" : "port",
                           shape.conforms(port, PORT_BUCKET) ? shape.held(port, 1 + dest_seen[port])
                                                             : shape.held(port, PORT_BUCKET)));
      end
      if (!predicted[port].valid) begin
        tb_error($sformatf("port %0d departed %s in slot %0d when the model saw nothing eligible",
                           port, departing[port].describe(), core_slot));
        mismatches++;
      end else if (check_scheduling && !sched_loose[port] && (predicted[port].dest != dest_seen[port] ||
                   predicted[port].cls != departing[port].cls || predicted[port].row != departing[port].input_port)) begin
        tb_error($sformatf("port %0d slot %0d: departed destination %0d class %0d row %0d, model picked destination %0d class %0d row %0d",
                           port, core_slot, dest_seen[port], departing[port].cls, departing[port].input_port,
                           predicted[port].dest, predicted[port].cls, predicted[port].row));
        mismatches++;
      end
    end

    // Flush state of the slot's headers, for its fields
    for (int port = 0; port < NUM_PORTS; port++) field_flush[port] = flush_on[port];

    // Arrivals of slot u, against the occupancy before the departures of u
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int row = 0; row < NUM_INPUTS; row++) begin
        store_cmd_t command = store_seen[slot % RING][group * NUM_INPUTS + row];
        fates[group][row] = FATE_NONE;
        fanouts[group][row] = '0;
        if (arrival_slot[ring] != core_slot || !arrival_valid[ring][row]) begin
          if (command.valid === 1'b1 && arrival_slot[ring] == core_slot)
            tb_error($sformatf("instance %0d row %0d: store command with no header", group, row));
          continue;
        end
        if (arrival_class[ring] == 0) fates[group][row] = FATE_NONE;
        else if (arrival_class[ring] == 2) fates[group][row] = FATE_UNKNOWN;
        else begin
          cell_header_t header = arrival_word[ring][row];
          fates[group][row] = evaluate(group, row, arrival_word[ring][row], fanouts[group][row]);
          if (fates[group][row] == FATE_MC_EMPTY) immediate_used[group][row] = 1;
          if (fates[group][row] != FATE_NONE) begin
            coverage.arrival_cg.sample(reason, header.cell_type == CELL_MULTICAST);
            note_arrival(group, fates[group][row], header.cell_type == CELL_MULTICAST, fanouts[group][row]);
          end
          if (reason == REASON_CRC) crc_seen[group] = 1;
          if (reason inside {REASON_DISABLED_INPUT, REASON_DISABLED_OUTPUT} && fates[group][row] != FATE_ACCEPT)
            disabled_seen[group] = 1;
          if (fates[group][row] == FATE_ACCEPT && header.cell_type == CELL_MULTICAST) multicast_seen[group] = 1;
        end
        // A cell sent while a double error may already have fenced its
        // crosspoint is accepted or dropped, as the store command shows
        if (fates[group][row] == FATE_ACCEPT && arrival_cell[ring][row].uncertain && command.valid !== 1'b1) begin
          tb_info($sformatf("instance %0d row %0d: cell dropped at a fenced crosspoint", group, row));
          counter[group][CNT_ARRIVALS]--;
          counter[group][CNT_FENCE_DROP]++;
          fates[group][row] = FATE_DROP;
        end
        if (fates[group][row] == FATE_ACCEPT) infer_fence(group, row, arrival_cell[ring][row], command, fates[group][row],
                                                         fanouts[group][row]);
        if (fates[group][row] == FATE_ACCEPT) begin
          check_store(group, row, arrival_cell[ring][row], fanouts[group][row], command);
        end else if (fates[group][row] != FATE_UNKNOWN && command.valid === 1'b1) begin
          tb_error($sformatf("instance %0d row %0d: store command for a header that must be dropped (fate %s, word %h)",
                             group, row, fates[group][row].name(), arrival_word[ring][row]));
        end
      end
    end

    plane_slot(core_slot, ring, column_busy, column_doubt, predicted);

    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (multicast_seen[group] && crc_seen[group]) coverage.corner_cg.sample(CORNER_CRC_BESIDE_MC);
      if (multicast_seen[group] && disabled_seen[group]) coverage.corner_cg.sample(CORNER_DISABLED_BESIDE_MC);
    end

    // Apply departures
    for (int port = 0; port < NUM_PORTS; port++) begin
      rdg_cell item = departing[port];
      int group = port / NUM_OUTPUTS;
      int dest;
      if (item == null) continue;
      dest = dest_seen[port];
      advance_arbiter(port, dest, item.cls, item.input_port);
      shape.window_departure(core_slot, port, dest, turn_served[port]);
      remove_from_queue(port, item);
      eg_sent[port][dest] = mod256(eg_sent[port][dest] + 1);
      counter[group][CNT_DEPARTURES]++;
      if (item.multicast) begin
        mc_fanout[group][item.input_port][item.addr][port % NUM_OUTPUTS] = 1'b0;
        if (mc_fanout[group][item.input_port][item.addr] == '0) begin
          mc_live[group][item.input_port]--;
          mc_release(group, item.input_port, item.addr, core_slot, core_slot == item.core_slot + 1 ? item.core_slot : -1);
        end
      end else begin
        int count = unicast_departure(port, item, core_slot);
        domain_departures[item.input_port][item.domain]++;
        if (item.immediate && count > 0) share_wait[item.input_port][item.domain].push_back('{total[item.input_port][item.domain], item.core_slot});
      end
      deliver(port, item, core_slot);
    end

    for (int port = 0; port < NUM_PORTS; port++)
      if (flush_pick[port] != null) drains[port / NUM_OUTPUTS].apply_discard(port, flush_pick[port], core_slot);
    apply_fences_seen();
    releases_out(core_slot, departing);

    // Buckets at the end of phase 4; a flushed decision charges nothing
    if (!in_reset && aligned_slot >= 0 && aligned_slot <= core_slot)
      for (int port = 0; port < NUM_PORTS; port++)
        shape.update(core_slot, port, departing[port] != null ? dest_seen[port] : -1, cfg.subport_mode[port]);

    // Apply arrivals
    for (int row = 0; row < NUM_INPUTS; row++) begin
      rdg_cell item = arrival_cell[ring][row];
      bit any_accept = 0;
      bit any_unknown = 0;
      if (arrival_slot[ring] != core_slot || !arrival_valid[ring][row] || item == null) continue;
      if (item.fault != "")
        tb_info($sformatf("header %h (%s) from input %0d sampled in slot %0d", arrival_word[ring][row],
                          item.fault, row, core_slot));
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (fates[group][row] == FATE_ACCEPT) begin
          enqueue_cell(group, item, fanouts[group][row]);
          any_accept = 1;
        end
        if (fates[group][row] == FATE_MC_EMPTY) begin
          mc_records.push_back('{core_slot + 1, row, MC_DOMAIN_BASE + group, 0, -1});
          any_accept = 1;
        end
        if (fates[group][row] == FATE_UNKNOWN) any_unknown = 1;
      end
      if (any_unknown) begin
        item.lost_copies |= item.fan_out();
        lost += $countones(item.fan_out());
      end else if (!any_accept) begin
        ingress[row].cell_dropped(item);
      end
    end

    // Multicast releases that land in this slot
    for (int position = mc_records.size() - 1; position >= 0; position--) begin
      if (mc_records[position].land_slot <= core_slot) begin
        int row = mc_records[position].row;
        int domain = mc_records[position].domain;
        credit_record(row, domain, 1);
        // the credit of a cell that departed at once, for the core share
        if (mc_records[position].header_slot >= 0 && !frozen[row][domain])
          share_wait[row][domain].push_back('{total[row][domain], mc_records[position].header_slot});
        mc_records.delete(position);
      end
    end

    for (int group = 0; group < NUM_GROUPS; group++) drains[group].slot_end(core_slot);

    // Egress credit fields of slot u serve the decisions of u + 1
    if (arrival_slot[ring] == core_slot && arrival_class[ring] != 0)
      for (int port = 0; port < NUM_PORTS; port++) apply_field(port, field_word[ring][port], field_flush[port]);

    // Mark and fields of every egress header of slot u + 1
    if (aligned_before(slot))
      for (int port = 0; port < NUM_PORTS; port++) check_header_mark(port, departing[port], egress_valid[port], egress_words[port]);

    // Ingress credit updates of slot u + 1
    if (aligned_before(slot))
      for (int row = 0; row < NUM_INPUTS; row++) check_update(slot, row, egress_words[row]);

    // Looks see the state at the end of slot u, grants of u included
    share.slot_end(core_slot, aligned_before(core_slot + 1), uc_occ);
    share.check_bounds(slot, uc_occ);
    check_invariant(slot);
    plane.check_reads(now_cycle);
  endfunction

  // Columns at the arbiter's phase 0 sample: busy where a crosspoint that
  // is not fenced holds a cell, in doubt where a double error may have
  // fenced a crosspoint that holds one
  function void plane_sample(output bit [NUM_OUTPUTS-1:0] busy[NUM_GROUPS], output bit [NUM_OUTPUTS-1:0] doubt[NUM_GROUPS]);
    for (int port = 0; port < NUM_PORTS; port++) begin
      int group = port / NUM_OUTPUTS;
      int output_index = port % NUM_OUTPUTS;
      busy[group][output_index] = 0;
      doubt[group][output_index] = 0;
      fenced_holding[port] = 0;
      if (port_queued[port] == 0) continue;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int xp = xp_index(port, row);
        bit holds = 0;
        for (int queue = 0; queue < XP_QUEUES; queue++) if (xq[xp * XP_QUEUES + queue].size() > 0) holds = 1;
        if (!holds) continue;
        if (fenced[xp]) fenced_holding[port] = 1;
        else if (fence_risk[xp]) doubt[group][output_index] = 1;
        else busy[group][output_index] = 1;
      end
    end
  endfunction

  // Left bits from the headers of slot u, then the drained bits at its
  // phase 7, with the enables applied to its headers
  function void plane_slot(int core_slot, int ring, bit [NUM_OUTPUTS-1:0] busy[NUM_GROUPS],
                           bit [NUM_OUTPUTS-1:0] doubt[NUM_GROUPS], choice_t predicted[NUM_PORTS]);
    bit recorded = arrival_slot[ring] == core_slot;
    int header_class = recorded ? arrival_class[ring] : 0;
    int phase7_cycle = recorded ? arrival_cycle[ring] + 2 : now_cycle;
    bit valids[NUM_INPUTS];
    logic [31:0] words[NUM_INPUTS];
    for (int row = 0; row < NUM_INPUTS; row++) begin
      valids[row] = recorded && arrival_valid[ring][row];
      words[row] = valids[row] ? arrival_word[ring][row] : '0;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      bit [NUM_INPUTS-1:0] enables = '0;
      for (int row = 0; row < NUM_INPUTS; row++) enables[row] = cfg.enabled_in(group, row);
      plane.take_headers(group, core_slot, header_class, valids, words, enables, phase7_cycle);
      if (in_reset || aligned_slot < 0 || aligned_slot > core_slot) continue;
      plane.evaluate(group, core_slot, enables, busy[group], doubt[group], phase7_cycle, header_class == 2);
      for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
        int port = group * NUM_OUTPUTS + output_index;
        if (!plane.known(port)) continue;
        if (plane.drained_of(port)) begin
          if (flush_on[port]) coverage.plane_event(PLANE_DRAINED_IN_FLUSH);
          if (!drains[group].idle()) coverage.plane_event(PLANE_DRAINED_IN_DRAIN);
          if ((~enables & ~plane.left[group]) != '0) coverage.plane_event(PLANE_DRAINED_DISABLED_INPUT);
          if (fenced_holding[port]) coverage.plane_event(PLANE_DRAINED_FENCED_EMPTY);
        end else if (busy[group][output_index] && plane.left_and(group, enables) == 1 && !predicted[port].valid &&
                     !flush_on[port]) begin
          plane_held(port);
        end
      end
    end
  endfunction

  // A column that is not drained while its cells wait for egress credit or
  // for its buckets
  function void plane_held(int port);
    bit credit = 0;
    bit waiting = 0;
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      bit cells = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) if (dest_count[port][dest][cls] > 0) cells = 1;
      if (!cells) continue;
      waiting = 1;
      if (area_has_credit(port, dest)) credit = 1;
    end
    if (!waiting) return;
    coverage.plane_event(credit ? PLANE_HELD_BY_SHAPER : PLANE_HELD_NO_CREDIT);
  endfunction

  // Buckets at the phase 0 sample of an output that is not flushing:
  // cover points, CNT_SHAPED and the measured slots
  function void shape_sample(int port, int core_slot, bit decided);
    bit [NUM_AREAS-1:0] backlog;
    bit measured = shape.measuring(core_slot);
    if (!shape.any_enabled(port) && !measured) return;
    backlog = backlog_mask(port);
    shape.note_sample(port, backlog, cfg.subport_mode[port]);
    if (!decided && backlog != '0 && cfg.enabled_in(port / NUM_OUTPUTS, port)) shape.note_shaped(port);
    shape.window_sample(core_slot, port, backlog, decided);
  endfunction

  // Corner cases of one arrival
  function void note_arrival(int group, fate_e fate, bit multicast, logic [NUM_OUTPUTS-1:0] fanout);
    int blocked = 0;
    if (fate == FATE_VIOLATION) coverage.corner_cg.sample(multicast ? CORNER_MC_POOL_EMPTY : CORNER_UC_AREA_FULL);
    if (fate != FATE_ACCEPT || !multicast || fanout != '1) return;
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++)
      if (!area_has_credit(group * NUM_OUTPUTS + output_index, MC_AREA_INDEX)) blocked++;
    if (blocked == 1) coverage.corner_cg.sample(CORNER_MC_ALL_ONE_BLOCKED);
  endfunction

  // A item that meets an empty output with credit is timed
  function void mark_immediate(int port, int core_slot);
    if (port_queued[port] != 1) return;
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (dest_count[port][dest][cls] == 0) continue;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          int index = queue_index(port, row, dest, cls);
          if (xq[index].size() == 1 && !xq[index][0].multicast && xq[index][0].core_slot == core_slot - 1 &&
              area_has_credit(port, dest))
            xq[index][0].immediate = 1;
        end
      end
    end
  endfunction

  function rdg_cell take_departure(int port, retrieve_cmd_t command, bit egress_valid, logic [32:0] word);
    egress_header_t header = word;
    int group = port / NUM_OUTPUTS;
    int output_index = port % NUM_OUTPUTS;
    int unsigned cell_id;
    rdg_cell item;
    if (egress_valid !== 1'b1)
      tb_error($sformatf("port %0d: retrieve command without item valid on the egress header", port));
    cell_id = slices.retrieve(group, command.row, output_index, command.addr);
    if (cell_id == 0 || !cell_by_id.exists(cell_id)) begin
      if (cell_id != 0) tb_error($sformatf("port %0d: retrieved item %0d is not queued", port, cell_id));
      return null;
    end
    item = cell_by_id[cell_id];
    if (!item.pending[port])
      tb_error($sformatf("port %0d: %s delivered twice", port, item.describe()));
    if (command.cell_type != (item.multicast ? CELL_MULTICAST : CELL_UNICAST) || header.cell_type != command.cell_type)
      tb_error($sformatf("port %0d: type of retrieve %0d or egress header %0d differs from %s",
                         port, command.cell_type, header.cell_type, item.describe()));
    if (int'(header.cls) != item.cls || int'(header.subport) != (item.multicast ? 0 : item.subport))
      tb_error($sformatf("port %0d: egress header class %0d sub-port %0d for %s", port, header.cls,
                         header.subport, item.describe()));
    if (int'(command.row) != item.input_port)
      tb_error($sformatf("port %0d: retrieve row %0d for %s", port, command.row, item.describe()));
    return item;
  endfunction

  // Congestion measures of a departing cell at the sample point of its
  // decision: the queues before the arrivals and departures of its slot
  function mark_measure_t measure_mark(int port, rdg_cell item);
    mark_measure_t measure;
    int group = port / NUM_OUTPUTS;
    int row = item.input_port;
    int dest = dest_of(item);
    int xp = xp_index(port, row);
    measure.valid = 1;
    measure.contention = 0;
    for (int other = 0; other < NUM_INPUTS; other++)
      if (!fenced[xp_index(port, other)] && xq[queue_index(port, other, dest, item.cls)].size() > 0)
        measure.contention++;
    measure.backlog = 0;
    if (item.multicast) begin
      for (int addr = 0; addr < XP_DEPTH; addr++) measure.backlog += mc_fanout[group][row][addr][port % NUM_OUTPUTS];
    end else if (cfg.subport_mode[port]) begin
      measure.backlog = uc_occ[xp][item.subport];
    end else begin
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) measure.backlog += uc_occ[xp][subport];
    end
    measure.last = xq[queue_index(port, row, dest, item.cls)].size() == 1;
    return measure;
  endfunction

  // Mark and fields of one egress header. An idle header carries zero mark,
  // type, class and sub-port. With marking off no cell is marked, whether or
  // not the model knows the cell; otherwise a cell whose measures may be off
  // (a fence in doubt) is counted as it came and not checked.
  function void check_header_mark(int port, rdg_cell item, bit cell_valid, logic [32:0] word);
    egress_header_t header = word;
    mark_measure_t measure = mark_measure[port];
    bit expected, contended, backlogged;
    if (cell_valid !== 1'b1) begin
      if (header.mark !== 1'b0 || header.cls !== '0 || header.subport !== '0)
        tb_error($sformatf("port %0d: idle egress header %h has mark %b, class %0d, sub-port %0d", port, word,
                           header.mark, header.cls, header.subport));
      plane.check_idle_header(port, word);
      return;
    end
    if (!marks.marking_on(port)) begin
      if (header.mark !== 1'b0) begin
        marks.wrong++;
        tb_error($sformatf("port %0d: egress header %h of %s is marked with marking off", port, word,
                           item != null ? item.describe() : "an unknown cell"));
      end
      if (item != null) marks.record(item.input_port, port, dest_of(item), item.cls, 0, 0, 0);
      return;
    end
    if (item == null || !measure.valid || sched_loose[port]) begin
      marks.unchecked++;
      if (header.mark === 1'b1) marks.cnt_marked[port]++;
      return;
    end
    expected = marks.predict(port, item.multicast, item.cls, measure, contended, backlogged);
    marks.checked++;
    marks.sample(port, item.multicast, item.cls, measure, expected, contended, backlogged);
    marks.record(item.input_port, port, dest_of(item), item.cls, expected, contended, backlogged);
    if (expected) marks.cnt_marked[port]++;
    if (header.mark !== expected) begin
      marks.wrong++;
      tb_error($sformatf("port %0d: egress header %h of %s has mark %b, expected %b (contention %0d, backlog %0d%s; MARK %h)",
                         port, word, item.describe(), header.mark, expected, measure.contention, measure.backlog,
                         measure.last ? ", last" : "", marks.live[port]));
    end
  endfunction

  // Queue order is flow order: the item must be the head of its queue
  function void remove_from_queue(int port, rdg_cell item);
    int dest = dest_of(item);
    int index = queue_index(port, item.input_port, dest, item.cls);
    if (xq[index].size() > 0 && xq[index][0] == item) begin
      void'(xq[index].pop_front());
    end else begin
      bit found = 0;
      for (int position = 0; position < xq[index].size(); position++) begin
        if (xq[index][position] == item) begin
          tb_error($sformatf("port %0d: %s left out of order, %0d cells of its flow were ahead",
                             port, item.describe(), position));
          xq[index].delete(position);
          found = 1;
          break;
        end
      end
      if (!found) begin
        tb_error($sformatf("port %0d: %s is not in its queue", port, item.describe()));
        return;
      end
    end
    dest_count[port][dest][item.cls]--;
    port_queued[port]--;
  endfunction

  function void deliver(int port, rdg_cell item, int core_slot);
    int latency = core_slot + 1 - item.core_slot;
    item.pending[port] = 1'b0;
    delivered++;
    delivered_port[port]++;
    if (item.pending == '0) cell_by_id.delete(item.id);
    all_latency_sum += latency;
    all_latency_count++;
    if (latency > all_latency_max) all_latency_max = latency;
    coverage.departure_cg.sample(dest_of(item), item.cls, latency, cfg.subport_mode[port]);
    // One arrival per queue and slot, and departures go first, so a cell
    // that leaves in the slot after its arrival came to an empty queue.
    if (latency == 2) coverage.corner_cg.sample(CORNER_QUEUE_ZERO_ONE_ZERO);
    if (item.immediate) begin
      latency_count++;
      latency_sum += latency;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    if (busy_start >= 0 && core_slot >= busy_start && (busy_end < 0 || core_slot < busy_end)) begin
      busy_slots[port]++;
      window_departures[port][item.input_port]++;
    end
    egress[port].receive_cell(core_slot + 1, item, dest_of(item));
  endfunction

  // Updates carried by the egress headers of slot s, state of the end of s - 1
  function void check_update(int slot, int row, logic [32:0] word);
    egress_header_t header = word;
    int domain = header.update.domain;
    int value = header.update.total;
    bit revoke = header.update.revoke;
    int limit;
    if (!egress_crc_good(word)) begin
      tb_error($sformatf("egress header of port %0d has a bad CRC (%h)", row, word));
      return;
    end
    if (domain >= NUM_DOMAINS) begin
      tb_error($sformatf("egress header of port %0d names domain %0d", row, domain));
      return;
    end
    limit = cfg.domain_limit(row, domain);


    // A frozen domain sends revokes until its grant, the first update of it
    // without revoke. A loose domain (fence, reinit releases) follows what
    // it sees.
    if (frozen[row][domain]) begin
      if (revoke) begin
        if (value != total[row][domain]) begin
          // the revoke gives a loose domain its total back, so its grant is exact
          if (loose_until[row][domain] >= slot) begin
            total[row][domain] = value;
            frozen_total[row][domain] = value;
            loose_until[row][domain] = -1;
          end else begin
            tb_error($sformatf("input %0d domain %0d: revoke carries total %0d, expected %0d", row, domain, value, total[row][domain]));
          end
        end
        if (revokes_seen[row][domain] == 0) coverage.event_cg.sample(3);
        revokes_seen[row][domain]++;
        revoke_seen_slot[row][domain] = slot;
      end else begin
        // Every grant, enable grants included, is sent by the model in its
        // slot, so a frozen domain shows only revokes
        tb_error($sformatf("input %0d domain %0d: update without revoke (total %0d) and no grant of the model, %0d revokes seen%s",
                           row, domain, value, revokes_seen[row][domain],
                           grant_earliest[row][domain] == GRANT_HOLD ? ", held by a drain" : ""));
        frozen[row][domain] = 0;
        granted[row][domain] = 1;
        grant_earliest[row][domain] = -1;
        total[row][domain] = value;
      end
    end else begin
      if (revoke) begin
        tb_error($sformatf("input %0d domain %0d revoked with no cause", row, domain));
        frozen[row][domain] = 1;
        total[row][domain] = value;
        frozen_total[row][domain] = value;
        share_wait[row][domain].delete();
      end else begin
        // the first update after a grant of the model shows it
        // the repeats of a revoke must show before a drain's grant; an
        // enable grant can come before them when DRAIN_TIME is short
        if (grant_unseen[row][domain]) begin
          if (revokes_seen[row][domain] == 0 && !enable_unseen[row][domain])
            tb_error($sformatf("input %0d domain %0d granted with no revoke on its egress header", row, domain));
          grant_unseen[row][domain] = 0;
          enable_unseen[row][domain] = 0;
          granted[row][domain] = 1;
        end
        if (value != total[row][domain]) begin
          if (loose_until[row][domain] < slot)
            tb_error($sformatf("input %0d domain %0d: update total %0d, expected %0d", row, domain, value, total[row][domain]));
          total[row][domain] = value;
        end
      end
    end
    reported[row][domain] = total[row][domain];
    dirty_since[row][domain] = -1;

    // core share of the credit loop
    while (share_wait[row][domain].size() > 0 &&
           mod256(value - share_wait[row][domain][0].total) < 128) begin
      int share = slot - share_wait[row][domain][0].core_slot;
      if (domain >= MC_DOMAIN_BASE) begin
        mc_share_count++;
        if (share < mc_share_min) mc_share_min = share;
        if (share > mc_share_max) mc_share_max = share;
      end else begin
        share_count++;
        if (share < share_min) share_min = share;
        if (share > share_max) share_max = share;
      end
      void'(share_wait[row][domain].pop_front());
    end
  endfunction

  // Credits held, in flight and occupied add up to the limit
  function void check_invariant(int slot);
    for (int row = 0; row < NUM_INPUTS; row++) begin
      rdg_ingress_model link = ingress[row];
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        int sum, limit;
        if (dirty_since[row][domain] >= 0 && !frozen[row][domain] &&
            slot - dirty_since[row][domain] > dirty_limit && loose_until[row][domain] < slot) begin
          tb_error($sformatf("input %0d domain %0d: total %0d not reported for %0d slots", row, domain,
                             total[row][domain], slot - dirty_since[row][domain]));
          dirty_since[row][domain] = slot;
        end
        if (frozen[row][domain] || loose_until[row][domain] >= slot) continue;
        if (cfg.domain_unused(domain) || !cfg.domain_live(row, domain)) continue;
        limit = domain_bound(row, domain);
        sum = link.credit_snap[domain] + link.inflight_snap[domain] + domain_occupancy(row, domain) +
              mod256(total[row][domain] - link.last_snap[domain]);
        if (domain >= MC_DOMAIN_BASE) sum += releases_pending(row, domain);
        if (sum != limit + link.excess_snap[domain])
          tb_error($sformatf("input %0d domain %0d: credits %0d + in flight %0d + occupied %0d + returning %0d != limit %0d%s",
                             row, domain, link.credit_snap[domain], link.inflight_snap[domain],
                             domain_occupancy(row, domain), mod256(total[row][domain] - link.last_snap[domain]),
                             limit, link.excess_snap[domain] != 0 ? $sformatf(" + %0d unpaid", link.excess_snap[domain]) : ""));
      end
    end
  endfunction

  // Checks after the traffic has drained
  function void final_check();
    int outstanding = 0;
    foreach (cell_by_id[id]) begin
      outstanding++;
      if (outstanding <= 5) tb_error($sformatf("%s never delivered (pending ports %h)", cell_by_id[id].describe(), cell_by_id[id].pending));
    end
    if (outstanding > 0) tb_error($sformatf("%0d accepted cells never delivered", outstanding));
    if (slices.live() != 0) tb_error($sformatf("data slices still hold %0d live locations", slices.live()));
    for (int row = 0; row < NUM_INPUTS; row++) begin
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        int limit;
        if (!cfg.domain_live(row, domain) || cfg.domain_unused(domain)) continue;
        limit = domain_bound(row, domain);
        if (!granted[row][domain]) begin
          tb_error($sformatf("input %0d domain %0d was never granted", row, domain));
          continue;
        end
        if (ingress[row].credit[domain] != limit + ingress[row].excess[domain])
          tb_error($sformatf("input %0d domain %0d holds %0d credits after the drain, limit %0d",
                             row, domain, ingress[row].credit[domain], limit));
      end
    end
    for (int row = 0; row < NUM_INPUTS; row++)
      if (!ingress[row].idle())
        tb_error($sformatf("input %0d still holds %0d queued cells, %0d on the link", row, ingress[row].queued,
                           ingress[row].header_line.size()));
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (egress[port].held() != 0) tb_error($sformatf("egress port %0d still holds %0d cells", port, egress[port].held()));
      if (port_queued[port] != 0)
        for (int area = 0; area < NUM_AREAS; area++)
          tb_info($sformatf("port %0d area %0d: sent %0d, reported %0d, limit %0d, waiting %0d; egress freed %0d, buffer %0d stalled %0d drain %0d line %0d",
                            port, area, eg_sent[port][area], eg_reported[port][area], cfg.eg_limit[port][area],
                            eg_waiting[port], egress[port].freed_total[area], egress[port].buffer[area].size(), egress[port].stalled, cfg.drain_ppm[port][area], egress[port].cell_line.size()));
    end
  endfunction

  function bit all_granted();
    for (int row = 0; row < NUM_INPUTS; row++)
      for (int domain = 0; domain < NUM_DOMAINS; domain++)
        if (cfg.domain_live(row, domain) && !cfg.domain_unused(domain) && !granted[row][domain]) return 0;
    return 1;
  endfunction

  function bit drained();
    if (cell_by_id.num() != 0 || mc_records.size() != 0 || releases_waiting() != 0) return 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (!ingress[row].idle()) return 0;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (!cfg.domain_live(row, domain) || cfg.domain_unused(domain)) continue;
        if (ingress[row].credit[domain] != domain_bound(row, domain) + ingress[row].excess[domain]) return 0;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) if (egress[port].held() != 0) return 0;
    return 1;
  endfunction

  function int queued_total();
    int count = 0;
    for (int port = 0; port < NUM_PORTS; port++) count += port_queued[port];
    return count;
  endfunction

  // Multicast releases
  // A departure's record goes on the exchange, and lands, in its own slot
  function int mc_release_land(int core_slot);
    return core_slot;
  endfunction

  function void reset_releases();
    deferred_count = 0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      mc_lanes_taken[group] = '0;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        release_from[group][row].delete();
        release_reinit_slot[group][row] = -1;
        immediate_used[group][row] = 0;
        deferred_now[group][row] = 0;
        for (int addr = 0; addr < XP_DEPTH; addr++) reinit_cleared[group][row][addr] = -1;
      end
    end
    for (int xp = 0; xp < NUM_XP; xp++) fence_risk[xp] = 0;
    fence_seen.delete();
  endfunction

  // The last copy of an address departs (or is discarded) in slot u. Its
  // record is deferred when the grant walker looks up the row in slot u,
  // or when a reinit at the end of u - 1 cleared some of its bits.
  function void mc_release(int group, int row, int addr, int core_slot, int header_slot = -1);
    bit lookup = drains[group].looks_up(row, core_slot);
    bit after_reinit = reinit_cleared[group][row][addr] == core_slot - 1;
    reinit_cleared[group][row][addr] = -1;
    if (lookup || after_reinit) begin
      release_from[group][row].push_back(core_slot + 1);
      deferred_now[group][row]++;
      deferred_count++;
      if (deferred_count <= 20)
        tb_info($sformatf("instance %0d row %0d: release of address %0d in slot %0d deferred (%s)", group, row, addr,
                          core_slot, after_reinit ? "bits cleared by the reinit before" : "grant of the row"));
      return;
    end
    mc_records.push_back('{mc_release_land(core_slot), row, MC_DOMAIN_BASE + group, 0, header_slot});
  endfunction

  // An address that a reinit at phase 7 of slot A leaves with no bit is
  // free from A + 1, and its record may go on the exchange from slot A + 2
  function void reinit_release(int group, int row, int apply_slot);
    release_from[group][row].push_back(apply_slot + 2);
    release_reinit_slot[group][row] = apply_slot;
  endfunction

  // An address that keeps bits after a reinit cleared others
  function void reinit_touch(int group, int row, int addr, int apply_slot);
    reinit_cleared[group][row][addr] = apply_slot;
  endfunction

  function int reinit_records_pending(int group, int row);
    return release_from[group][row].size();
  endfunction

  function int releases_waiting();
    int count = 0;
    for (int group = 0; group < NUM_GROUPS; group++)
      for (int row = 0; row < NUM_INPUTS; row++) count += release_from[group][row].size();
    return count;
  endfunction

  // Records of the row pending at the end of the slot: waiting, or picked
  // for the immediate record of the next slot
  function int row_records_pending(int group, int row, int core_slot);
    int count = release_from[group][row].size();
    foreach (mc_records[position])
      if (mc_records[position].row == row && mc_records[position].domain == MC_DOMAIN_BASE + group &&
          mc_records[position].land_slot > core_slot && mc_records[position].reinit) count++;
    return count;
  endfunction

  function int records_ready(int group, int row, int exchange_slot);
    int count = 0;
    foreach (release_from[group][row][position]) if (release_from[group][row][position] <= exchange_slot) count++;
    return count;
  endfunction

  function int take_release(int group, int row, int exchange_slot);
    for (int position = 0; position < release_from[group][row].size(); position++)
      if (release_from[group][row][position] <= exchange_slot) begin
        release_from[group][row].delete(position);
        return 1;
      end
    return 0;
  endfunction

  // Slot u: the free lanes go to the lowest row with records at the start
  // of the slot; then at phase 7 every row whose immediate record is free
  // picks one for slot u + 1, from the records it held before this slot's
  // deferrals
  function void releases_out(int core_slot, rdg_cell departing[NUM_PORTS]);
    for (int port = 0; port < NUM_PORTS; port++) begin
      rdg_cell item = departing[port] != null ? departing[port] : flush_pick[port];
      mc_lanes_taken[port / NUM_OUTPUTS][port % NUM_OUTPUTS] = item != null && item.multicast;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int lanes = NUM_OUTPUTS - popcount16(16'(mc_lanes_taken[group]));
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (records_ready(group, row, core_slot) == 0) continue;
        while (lanes > 0 && take_release(group, row, core_slot)) begin
          lanes--;
          push_release(group, row, core_slot, core_slot);
        end
        break;
      end
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (!immediate_used[group][row] && records_ready(group, row, core_slot + 1) > deferred_now[group][row]) begin
          void'(take_release(group, row, core_slot + 1));
          push_release(group, row, core_slot + 1, core_slot);
        end
        immediate_used[group][row] = 0;
        deferred_now[group][row] = 0;
      end
    end
  endfunction

  function void push_release(int group, int row, int exchange_slot, int core_slot);
    record_t entry = '{exchange_slot, row, MC_DOMAIN_BASE + group, 1, -1};
    mc_records.push_back(entry);
    late_records_sent++;
    if (release_from[group][row].size() == 0 && release_reinit_slot[group][row] >= 0) begin
      tb_info($sformatf("instance %0d row %0d: the last release record of the reinit in slot %0d goes out in slot %0d",
                        group, row, release_reinit_slot[group][row], exchange_slot));
      release_reinit_slot[group][row] = -1;
    end
  endfunction

  // Fenced crosspoints leave a multicast fan-out, each counted as a fence drop
  function void mc_fence_filter(int group, int row, ref logic [NUM_OUTPUTS-1:0] fanout);
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
      if (!fanout[output_index] || !fenced[xp_index(group * NUM_OUTPUTS + output_index, row)]) continue;
      fanout[output_index] = 1'b0;
      counter[group][CNT_FENCE_DROP]++;
    end
  endfunction

  // A store command that leaves out a crosspoint at risk of a fence, or is
  // missing for a unicast cell to one, shows that the fence has come
  function void infer_fence(int group, int row, rdg_cell item, store_cmd_t command, ref fate_e fate,
                            ref logic [NUM_OUTPUTS-1:0] fanout);
    logic [NUM_OUTPUTS-1:0] missing;
    if (command.valid !== 1'b1) begin
      int output_index = 0;
      int xp;
      if (item.multicast) return;
      for (int index = 0; index < NUM_OUTPUTS; index++) if (fanout[index]) output_index = index;
      xp = xp_index(group * NUM_OUTPUTS + output_index, row);
      if (!fence_risk[xp]) return;
      note_fence(xp);
      tb_info($sformatf("instance %0d row %0d: unicast cell dropped at a crosspoint just fenced", group, row));
      counter[group][CNT_ARRIVALS]--;
      counter[group][CNT_FENCE_DROP]++;
      fate = FATE_DROP;
      return;
    end
    if (!item.multicast) return;
    missing = fanout & ~command.fanout;
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
      int xp = xp_index(group * NUM_OUTPUTS + output_index, row);
      if (!missing[output_index] || !fence_risk[xp]) continue;
      note_fence(xp);
      tb_info($sformatf("instance %0d row %0d: output %0d left a multicast fan-out, its crosspoint is fenced", group,
                        row, output_index));
      fanout[output_index] = 1'b0;
      counter[group][CNT_FENCE_DROP]++;
    end
  endfunction

  // A fence that an arrival of slot u meets can come from a read at phase 1
  // of u, after the arbiter's sample at phase 0, so the decision of u may
  // still depart from the crosspoint. It counts for the arbiter from u + 1.
  function void note_fence(int xp);
    fence_risk[xp] = 0;
    fence_seen.push_back(xp);
  endfunction

  function void apply_fences_seen();
    foreach (fence_seen[position]) begin
      int xp = fence_seen[position];
      if (fenced[xp]) continue;
      fenced[xp] = 1;
      fenced_count[xp / NUM_INPUTS]++;
    end
    fence_seen.delete();
  endfunction
endclass
