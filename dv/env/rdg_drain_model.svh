// Drain sequencer of one instance, followed slot by slot

typedef enum int {
  STEP_WAIT,
  STEP_EMPTY,
  STEP_APPLY,
  STEP_HOLD,
  STEP_GRANT,
  STEP_RECALL
} drain_step_e;

// Kinds that take turns at the sequencer
typedef enum int {
  KIND_QUEUED,
  KIND_HARDWARE,
  KIND_RECALL
} drain_kind_e;

localparam int DRAIN_RECALL = 5;

typedef struct {
  int op;
  int port;
  int value;
  int slot;
  bit hardware;
} drain_job_t;

typedef struct {
  int slot;
  logic [31:0] data;
  bit drain_status;
} status_read_t;

// One grant of a set: its slot, input row and domain
typedef struct {
  int slot;
  int row;
  int domain;
} grant_turn_t;

class rdg_drain_model;
  int group;
  rdg_ref_model model;
  rdg_cfg cfg;

  // requests
  drain_job_t queue[$];
  bit hardware_pending[NUM_INPUTS];
  int hardware_slot[NUM_INPUTS];
  int hardware_next;
  drain_kind_e last_kind;
  logic [31:0] last_request;

  // the running request
  bit running;
  drain_step_e step;
  drain_job_t job;
  bit owner;
  int output_index;
  int start_slot;
  int row_revoke_slot;
  int output_revoke_slot;
  int check_start;
  int timeout_slots;
  int apply_slot;
  int done_slot;
  int grant_base;
  bit hold;
  int hold_until;
  int hold_base;
  int hold_records;
  bit aborted;
  bit direct;
  int affected[$];
  grant_turn_t turns[$];
  int now;

  // the running recall
  recall_offer_t recall_item;
  int recall_revoke_slot;
  int recall_grant_slot;
  int recalls_dropped;
  int recalls_granted;

  // grant walker: the PORT_EN bits it sees, the enable wait at the end of
  // the slot, the enable grant chosen for the next slot and the domains
  // granted since they became live
  bit [NUM_PORTS-1:0] walk_enabled;
  int walk_wait;
  enable_arrival_t arrivals[$];
  bit choice_valid;
  int choice_slot;
  int choice_row;
  int choice_domain;
  bit issue_now;
  bit walk_granted[NUM_INPUTS][NUM_DOMAINS];
  int enable_grants;
  int enable_grants_withheld;
  int finishes_held;
  grant_turn_t enable_log[$];
  // Choices that stand when an enable arrives in phase 6 or 7 of their
  // slot, by the phase, and those of them that went out although a domain
  // of their row that the enable of phase 6 made live comes first
  bit choice_late;
  int late_enable_choices[SLOT_CYCLES];
  int late_enable_grants;
  // the slot being run, clock by clock: the wait during each phase, an
  // enable arriving in it, and the enables seen from it on
  bit walk_aligned;
  int wait_at[SLOT_CYCLES];
  bit arrival_at[SLOT_CYCLES];
  bit [NUM_PORTS-1:0] enabled_at[SLOT_CYCLES];

  // history, for the status reads
  int busy_from[$];
  int busy_to[$];
  int finish_slot[$];
  bit finish_aborted[$];
  status_read_t reads[$];
  int started;
  int aborts;

  function new(int group, rdg_ref_model model);
    this.group = group;
    this.model = model;
    cfg = model.cfg;
    reset();
  endfunction

  function void reset();
    queue.delete();
    for (int row = 0; row < NUM_INPUTS; row++) hardware_pending[row] = 0;
    hardware_next = 0;
    last_kind = KIND_QUEUED;
    running = 0;
    turns.delete();
    recall_revoke_slot = -1;
    recall_grant_slot = -1;
    last_request = '0;
    busy_from.delete();
    busy_to.delete();
    finish_slot.delete();
    finish_aborted.delete();
    reads.delete();
    walk_enabled = '0;
    walk_wait = 0;
    arrivals.delete();
    choice_valid = 0;
    choice_late = 0;
    issue_now = 0;
    enable_log.delete();
    for (int row = 0; row < NUM_INPUTS; row++)
      for (int domain = 0; domain < NUM_DOMAINS; domain++) walk_granted[row][domain] = 0;
    for (int phase = 0; phase < SLOT_CYCLES; phase++) begin
      wait_at[phase] = 0;
      arrival_at[phase] = 0;
      enabled_at[phase] = '0;
    end
  endfunction

  function int port_of(int output_number);
    return group * NUM_OUTPUTS + output_number;
  endfunction

  // Requests
  function bit refuses(int op, int port, int value);
    if (op < DRAIN_MODE || op > DRAIN_RESYNC || port >= NUM_PORTS) return 1;
    if (op == DRAIN_RESIZE && value > MC_AREA_MAX) return 1;
    return queue.size() >= DRAIN_QUEUE_DEPTH;
  endfunction

  function void enqueue(int op, int port, int value, int slot);
    drain_job_t entry = '{op, port, value, slot, 0};
    queue.push_back(entry);
    last_request = {8'h00, 8'(value), 2'b00, 6'(port), 5'b00000, 3'(op)};
  endfunction

  // A header CRC error of slot now
  function void hardware_resync(int row);
    if (hardware_pending[row]) return;
    if (running && job.hardware && job.port == row) return;
    hardware_pending[row] = 1;
    hardware_slot[row] = now;
  endfunction

  function bit idle();
    if (running || queue.size() > 0) return 0;
    foreach (hardware_pending[row]) if (hardware_pending[row]) return 0;
    return 1;
  endfunction

  // Phase 0 of slot u: start, check, abort and apply
  function void slot_start(int u);
    now = u;
    if (!running) try_start(u);
    if (running) drain_step(u);
    walk_start(u);
  endfunction

  function void drain_step(int u);
    case (step)
      STEP_WAIT: begin
        if (u == check_start) begin
          if (job.op == DRAIN_RESYNC) begin
            apply_slot = u;
            step = STEP_APPLY;
            decide_hold(u, 1);
          end else begin
            step = STEP_EMPTY;
            if (job.op == DRAIN_ENABLE && owner) model.flush_on[job.port] = 1;
            check(u);
          end
        end
      end
      STEP_EMPTY: check(u);
      STEP_APPLY: if (u == apply_slot) apply_setting(u);
      default: ;
    endcase
  endfunction

  // Phase 7 of slot u, after the credit records of the slot
  function void slot_end(int u);
    if (running && step == STEP_RECALL) begin
      if (u == recall_revoke_slot) freeze(recall_item.row, recall_item.port * NUM_SUBPORTS + recall_item.subport);
      if (u == recall_grant_slot) grant_recall(u);
    end else if (running) begin
      if (u == row_revoke_slot) freeze_row();
      if (u == output_revoke_slot) freeze_output();
      if (step == STEP_APPLY && u == apply_slot) begin
        reinit_covered(u);
        if (hold) step = STEP_HOLD;
        else start_grants(u);
      end
      // the row's grant set waits until no release record of the row is
      // pending, at most N + 2 slots after A for N records at the end of A + 1
      if (step == STEP_HOLD && u == hold_base + 1) hold_records = model.row_records_pending(group, job.port, u);
      if (step == STEP_HOLD && u + 1 >= hold_until && model.row_records_pending(group, job.port, u) == 0) begin
        tb_info($sformatf("instance %0d drain of port %0d: the row's grant set held from slot %0d to %0d", group, job.port,
                          hold_base, u + 1));
        if (u + 1 > hold_base + hold_records + 2)
          tb_error($sformatf("instance %0d: the model holds the grants of row %0d to slot %0d, beyond A + N + 2 (A %0d, N %0d)",
                             group, job.port, u + 1, hold_base, hold_records));
        start_grants(u + 1);
      end
      if (step == STEP_GRANT) send_grants(u);
    end
    walk_end(u);
    // a request that sent a revoke ends only when no grant of the instance
    // waits, enable grants included
    if (running && step == STEP_GRANT && u >= done_slot && (direct || !walk_busy())) finish(u);
    if (running && step == STEP_RECALL && recall_grant_slot >= 0 && u >= recall_grant_slot && !walk_busy())
      end_recall(u);
    check_reads(u);
  endfunction

  // Queued requests, hardware resyncs and recalls take turns, starting
  // after the kind served last. Pending resyncs take turns from the input
  // after the one served last. A recall whose domain lost its mark is
  // dropped, and the next kind in turn may start in the same slot.
  function void try_start(int u);
    drain_kind_e first = last_kind;
    for (int offset = 1; offset <= 3 && !running; offset++) begin
      drain_kind_e kind = drain_kind_e'((int'(first) + offset) % 3);
      case (kind)
        KIND_QUEUED: begin
          if (queue.size() == 0 || queue[0].slot >= u) continue;
          job = queue.pop_front();
          last_kind = kind;
          start(u);
        end
        KIND_HARDWARE: begin
          int row = -1;
          for (int step_index = 0; step_index < NUM_INPUTS; step_index++) begin
            int index = (hardware_next + step_index) % NUM_INPUTS;
            if (hardware_pending[index] && hardware_slot[index] < u) begin
              row = index;
              break;
            end
          end
          if (row < 0) continue;
          hardware_pending[row] = 0;
          hardware_next = (row + 1) % NUM_INPUTS;
          job = '{DRAIN_RESYNC, row, 0, u, 1};
          last_kind = kind;
          start(u);
        end
        default: begin
          recall_offer_t item = model.share.offer(group);
          // RECALL_IDLE 0 starts no recall, by its value at the boundary before
          if (!item.valid || cfg.recall_idle[group] == 0) continue;
          // A dropped recall is never offered, so it neither moves the recall
          // pointer nor takes the turn
          if (model.share.mark_holds(item)) begin
            model.share.take_offer(group, item);
            last_kind = kind;
            start_recall(u, item);
          end else begin
            recalls_dropped++;
            model.coverage.share_cg.sample(SHARE_RECALL_DROPPED);
            tb_info($sformatf("instance %0d drops the recall of input %0d port %0d sub-port %0d in slot %0d, its mark is gone",
                              group, item.row, item.port, item.subport, u));
          end
        end
      endcase
    end
  endfunction

  // A recall revokes one domain in slot S0 and grants it in S0 + DRAIN_TIME + 1
  function void start_recall(int u, recall_offer_t item);
    int drain_time = cfg.drain_time[group] == 0 ? 1 : cfg.drain_time[group];
    running = 1;
    aborted = 0;
    direct = 0;
    start_slot = u;
    started++;
    busy_from.push_back(u);
    busy_to.push_back(-1);
    recall_item = item;
    job = '{DRAIN_RECALL, item.row, item.subport, u, 0};
    owner = 1;
    output_index = item.port % NUM_OUTPUTS;
    affected.delete();
    affected.push_back(item.row * NUM_DOMAINS + item.port * NUM_SUBPORTS + item.subport);
    hold = 0;
    row_revoke_slot = -1;
    output_revoke_slot = -1;
    recall_revoke_slot = u;
    recall_grant_slot = u + drain_time + 1;
    step = STEP_RECALL;
    model.share.cnt_recall[item.port]++;
    model.coverage.share_cg.sample(SHARE_RECALL_START);
    tb_info($sformatf("instance %0d recalls input %0d port %0d sub-port %0d from slot %0d, grant in slot %0d", group,
                      item.row, item.port, item.subport, u, recall_grant_slot));
  endfunction

  function void grant_recall(int u);
    int domain = recall_item.port * NUM_SUBPORTS + recall_item.subport;
    if (cfg.domain_live(recall_item.row, domain)) model.grant_sent(recall_item.row, domain, u);
    else model.grant_earliest[recall_item.row][domain] = -1;
    recalls_granted++;
    model.coverage.share_cg.sample(SHARE_RECALL_GRANT);
  endfunction

  function void end_recall(int u);
    if (u > recall_grant_slot)
      tb_info($sformatf("instance %0d: the recall granted in slot %0d ends in slot %0d, after the enable grants", group,
                        recall_grant_slot, u));
    running = 0;
    busy_to[busy_to.size() - 1] = u;
    recall_revoke_slot = -1;
    recall_grant_slot = -1;
  endfunction

  function void start(int u);
    int port = job.port;
    running = 1;
    aborted = 0;
    direct = 0;
    start_slot = u;
    started++;
    busy_from.push_back(u);
    busy_to.push_back(-1);
    owner = port / NUM_OUTPUTS == group;
    output_index = port % NUM_OUTPUTS;
    affected.delete();
    hold = 0;
    row_revoke_slot = -1;
    output_revoke_slot = -1;
    tb_info($sformatf("instance %0d starts drain request %0d (port %0d, value %0d)%s", group, job.op, port,
                      job.value, job.hardware ? " from a header CRC error" : ""));
    case (job.op)
      DRAIN_MODE: begin
        if (!owner || (job.value[0] == cfg.subport_mode[port] && !cfg.share_pending(port))) begin
          complete_now(u);
          return;
        end
        if (!cfg.enabled_in(group, port)) begin
          cfg.subport_mode[port] = job.value[0];
          cfg.share_to_live(port);
          model.share.apply_reset_column(port);
          requeue();
          complete_now(u);
          return;
        end
        output_revoke_slot = u;
      end
      DRAIN_RESIZE: begin
        if (job.value == cfg.mc_area[group][port]) begin
          complete_now(u);
          return;
        end
        if (!cfg.enabled_in(group, port)) begin
          cfg.mc_area[group][port] = job.value;
          for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
            model.fresh[model.xp_index(port_of(output_number), port)] = -1;
          model.share.apply_reset_row(group, port);
          requeue();
          complete_now(u);
          return;
        end
        row_revoke_slot = u;
      end
      DRAIN_ENABLE: begin
        if (job.value[0]) begin
          if (!cfg.enabled_in(group, port)) enable_now();
          complete_now(u);
          return;
        end
        if (!cfg.enabled_in(group, port)) begin
          complete_now(u);
          return;
        end
        row_revoke_slot = u;
        if (owner) output_revoke_slot = u + 1;
      end
      default: begin
        // a hardware resync covers its row alone
        row_revoke_slot = u;
        if (owner && !job.hardware) output_revoke_slot = u + 1;
      end
    endcase
    if (row_revoke_slot >= 0) begin
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        for (int subport = 0; subport < NUM_SUBPORTS; subport++)
          affected.push_back(port * NUM_DOMAINS + port_of(output_number) * NUM_SUBPORTS + subport);
      affected.push_back(port * NUM_DOMAINS + MC_DOMAIN_BASE + group);
    end
    if (output_revoke_slot >= 0)
      for (int row = 0; row < NUM_INPUTS; row++)
        for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
          int code = row * NUM_DOMAINS + port * NUM_SUBPORTS + subport;
          if (row != port || row_revoke_slot < 0) affected.push_back(code);
        end
    check_start = u + cfg.drain_time[group];
    timeout_slots = cfg.drain_timeout[group];
    step = STEP_WAIT;
  endfunction

  // A request that changes nothing, or applies at once
  function void complete_now(int u);
    direct = 1;
    turns.delete();
    step = STEP_GRANT;
    apply_slot = u;
    grant_base = u;
    done_slot = u;
    output_revoke_slot = -1;
    row_revoke_slot = -1;
  endfunction

  function void enable_now();
    int port = job.port;
    cfg.set_enable_in(group, port, 1);
    // the apply at phase 0 reaches the grant walker at phase 2
    arrivals.push_back('{now, 2, -1, NUM_PORTS'(1) << port});
    model.share.apply_reset_row(group, port);
    if (owner) model.share.apply_reset_column(port);
    if (owner) begin
      model.eg_waiting[port] = 1;
      model.eg_reload[port] = 0;
      model.eg_empty_seen[port] = '0;
    end
    for (int row = 0; row < NUM_INPUTS; row++)
      for (int domain = 0; domain < NUM_DOMAINS; domain++)
        if (domain_of_port(row, domain, port)) model.grant_earliest[row][domain] = -1;
  endfunction

  // Domains of this instance that a change of port touches
  function bit domain_of_port(int row, int domain, int port);
    if (domain >= MC_DOMAIN_BASE) return row == port && domain == MC_DOMAIN_BASE + group;
    if ((domain / NUM_SUBPORTS) / NUM_OUTPUTS != group) return 0;
    return row == port || domain / NUM_SUBPORTS == port;
  endfunction

  function void requeue();
    for (int row = 0; row < NUM_INPUTS; row++) model.ingress[row].requeue_dead();
  endfunction

  // Revokes: the control record of the slot lands after its credit records
  function void freeze(int row, int domain);
    if (!model.frozen[row][domain]) begin
      model.frozen[row][domain] = 1;
      model.frozen_total[row][domain] = model.total[row][domain];
      model.revokes_seen[row][domain] = 0;
    end else if (model.grant_earliest[row][domain] != GRANT_HOLD) begin
      model.revokes_seen[row][domain] = 0;
    end
    model.grant_earliest[row][domain] = GRANT_HOLD;
    model.dirty_since[row][domain] = -1;
    if (domain < MC_DOMAIN_BASE) model.share.revoke(model.xp_index(domain / NUM_SUBPORTS, row), domain % NUM_SUBPORTS);
    model.share_wait[row][domain].delete();
  endfunction

  function void freeze_row();
    int port = job.port;
    for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
      for (int subport = 0; subport < NUM_SUBPORTS; subport++)
        freeze(port, port_of(output_number) * NUM_SUBPORTS + subport);
    freeze(port, MC_DOMAIN_BASE + group);
  endfunction

  function void freeze_output();
    for (int row = 0; row < NUM_INPUTS; row++)
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) freeze(row, job.port * NUM_SUBPORTS + subport);
  endfunction

  // Step 3: covered queues empty or fenced, and for a mode change every
  // unicast egress area back at its limit
  function bit queues_empty(int port, int row, bit unicast_only);
    int xp = model.xp_index(port, row);
    if (model.fenced[xp]) return 1;
    for (int queue_number = 0; queue_number < (unicast_only ? UC_QUEUES : XP_QUEUES); queue_number++)
      if (model.xq[xp * XP_QUEUES + queue_number].size() > 0) return 0;
    return 1;
  endfunction

  function bit covered_empty();
    int port = job.port;
    if (row_revoke_slot >= 0)
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        if (!queues_empty(port_of(output_number), port, 0)) return 0;
    if (output_revoke_slot >= 0)
      for (int row = 0; row < NUM_INPUTS; row++)
        if (!queues_empty(port, row, job.op == DRAIN_MODE)) return 0;
    if (job.op == DRAIN_MODE) begin
      if (model.eg_waiting[port] || model.eg_reload[port]) return 0;
      for (int area = 0; area < NUM_SUBPORTS; area++)
        if (model.eg_sent[port][area] != model.eg_reported[port][area]) return 0;
    end
    return 1;
  endfunction

  // Checks run in slots S1 to S1 + DRAIN_TIMEOUT - 1; the slot after them
  // aborts without a check of its own.
  function void check(int u);
    if (u >= check_start + timeout_slots) begin
      abort(u);
    end else if (covered_empty()) begin
      apply_slot = u + 2;
      step = STEP_APPLY;
      tb_info($sformatf("instance %0d drain of port %0d: covered queues empty in slot %0d, apply in %0d", group,
                        job.port, u, apply_slot));
    end
  endfunction

  function void abort(int u);
    tb_info($sformatf("instance %0d drain of port %0d aborted by the time-out in slot %0d", group, job.port, u));
    if (owner) model.flush_on[job.port] = 0;
    aborted = 1;
    aborts++;
    model.counter[group][CNT_DRAIN_ABORT]++;
    model.irq[group][IRQ_DRAIN_ABORT] = 1'b1;
    decide_hold(u, 0);
    if (hold) step = STEP_HOLD;
    else start_grants(u);
  endfunction

  // The row's grant set is held while a release record of a reinit of the
  // row is pending, or when the request applies over a fenced crosspoint
  // of the row
  function void decide_hold(int u, bit applies);
    bit fenced_row = 0;
    hold = 0;
    hold_base = u;
    hold_records = 0;
    if (row_revoke_slot < 0) return;
    for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
      if (model.fenced[model.xp_index(port_of(output_number), job.port)]) fenced_row = 1;
    if (applies && job.op != DRAIN_ENABLE && fenced_row) begin
      hold = 1;
      hold_until = u + 2;
    end else if (model.row_records_pending(group, job.port, u - 1) > 0) begin
      hold = 1;
      hold_until = u + 1;
    end
  endfunction

  // A grant of the row in slot u, which looks up the row's occupancy
  function bit looks_up(int row, int u);
    if (choice_valid && choice_slot == u && choice_row == row) return 1;
    if (running && step == STEP_RECALL)
      return u == recall_grant_slot && row == recall_item.row &&
             cfg.domain_live(row, recall_item.port * NUM_SUBPORTS + recall_item.subport);
    foreach (turns[position]) if (turns[position].slot == u && turns[position].row == row) return 1;
    return 0;
  endfunction

  // Step 4 at phase 0 of slot A
  function void apply_setting(int u);
    int port = job.port;
    decide_hold(u, 1);
    case (job.op)
      DRAIN_MODE: begin
        cfg.subport_mode[port] = job.value[0];
        cfg.share_to_live(port);
        model.eg_reload[port] = 1;
        for (int area = 0; area < NUM_SUBPORTS; area++) model.eg_empty_seen[port][area] = 1'b0;
      end
      DRAIN_RESIZE: cfg.mc_area[group][port] = job.value;
      DRAIN_ENABLE: begin
        if (owner) model.flush_on[port] = 0;
        cfg.set_enable_in(group, port, 0);
        walk_enabled[port] = 1'b0;
        if (owner) cfg.share_to_live(port);
      end
      default: ;
    endcase
    foreach (affected[position]) begin
      int row = affected[position] / NUM_DOMAINS;
      int domain = affected[position] % NUM_DOMAINS;
      if (!cfg.domain_live(row, domain)) model.granted[row][domain] = 0;
    end
    if (job.op != DRAIN_RESYNC) requeue();
  endfunction

  // Step 4 at phase 7 of slot A
  function void reinit_covered(int u);
    bit every = job.op == DRAIN_RESIZE || job.op == DRAIN_ENABLE;
    int port = job.port;
    // the settings of the covered crosspoints changed, except in a resync
    if (job.op != DRAIN_RESYNC) begin
      if (row_revoke_slot >= 0) model.share.apply_reset_row(group, port);
      if (output_revoke_slot >= 0) model.share.apply_reset_column(port);
    end
    if (row_revoke_slot >= 0)
      for (int output_number = 0; output_number < NUM_OUTPUTS; output_number++)
        if (every || model.fenced[model.xp_index(port_of(output_number), port)]) reinit(output_number, port, u);
    if (output_revoke_slot >= 0)
      for (int row = 0; row < NUM_INPUTS; row++) begin
        if (row == port && row_revoke_slot >= 0) continue;
        if (every || model.fenced[model.xp_index(port, row)]) reinit(output_index, row, u);
      end
  endfunction

  function void reinit(int output_number, int row, int u);
    int port = port_of(output_number);
    int xp = model.xp_index(port, row);
    int lost_here = 0;
    int live;
    for (int queue_number = 0; queue_number < XP_QUEUES; queue_number++) begin
      int index = xp * XP_QUEUES + queue_number;
      while (model.xq[index].size() > 0) begin
        rdg_cell item = model.xq[index].pop_front();
        model.dest_count[port][model.dest_of(item)][item.cls]--;
        model.port_queued[port]--;
        item.pending[port] = 1'b0;
        item.lost_copies[port] = 1'b1;
        model.lost++;
        lost_here++;
        if (item.pending == '0) model.cell_by_id.delete(item.id);
      end
    end
    live = model.slices.live_in(group, row, output_number);
    if (model.fenced[xp]) begin
      model.coverage.corner_cg.sample(CORNER_FENCE_RECOVERED);
      model.counter[group][CNT_CELLS_LOST] += lost_here;
      model.fenced[xp] = 0;
      model.fenced_count[port]--;
      tb_info($sformatf("instance %0d crosspoint (row %0d, output %0d) reinitialized with %0d cells lost", group, row,
                        output_number, lost_here));
    end else begin
      if (lost_here > 0)
        tb_error($sformatf("instance %0d reinitializes crosspoint (row %0d, output %0d) with %0d queued cells", group,
                           row, output_number, lost_here));
      if (live > 0)
        tb_error($sformatf("instance %0d crosspoint (row %0d, output %0d): %0d locations never retrieved before its reinit",
                           group, row, output_number, live));
    end
    model.slices.clear_crosspoint(group, row, output_number);
    for (int subport = 0; subport < NUM_SUBPORTS; subport++) model.uc_occ[xp][subport] = 0;
    model.share.apply_reset(xp);
    model.fresh[xp] = -1;
    for (int addr = 0; addr < XP_DEPTH; addr++) model.addr_free[xp][addr] = 0;
    for (int addr = 0; addr < XP_DEPTH; addr++) begin
      if (!model.mc_fanout[group][row][addr][output_number]) continue;
      model.mc_fanout[group][row][addr][output_number] = 1'b0;
      if (model.mc_fanout[group][row][addr] == '0) begin
        model.mc_live[group][row]--;
        model.reinit_release(group, row, u);
      end else begin
        model.reinit_touch(group, row, addr, u);
      end
    end
  endfunction

  // Position of a domain in the grant order: rows ascending, then the
  // unicast domains by local output and sub-port, then multicast
  function int grant_rank(int row, int domain);
    int local_index = NUM_OUTPUTS * NUM_SUBPORTS;
    if (domain < MC_DOMAIN_BASE)
      local_index = ((domain / NUM_SUBPORTS) % NUM_OUTPUTS) * NUM_SUBPORTS + domain % NUM_SUBPORTS;
    return row * (NUM_OUTPUTS * NUM_SUBPORTS + 1) + local_index;
  endfunction

  // Step 5: the row's set is handed over in slot base and the output's in
  // base, or in base + 1 after a row's. Each slot grants the first waiting
  // domain of the sets handed over by the slot before.
  function void start_grants(int base);
    int row_set[$];
    int output_set[$];
    int waiting[$];
    int output_slot = row_revoke_slot >= 0 ? base + 1 : base;
    int slot = base;
    turns.delete();
    foreach (affected[position]) begin
      int row = affected[position] / NUM_DOMAINS;
      int domain = affected[position] % NUM_DOMAINS;
      if (!cfg.domain_live(row, domain)) begin
        model.grant_earliest[row][domain] = -1;
      end else if (row_revoke_slot >= 0 && row == job.port) begin
        row_set.push_back(affected[position]);
      end else begin
        output_set.push_back(affected[position]);
      end
    end
    waiting = row_set;
    while (waiting.size() > 0 || output_set.size() > 0) begin
      int first = -1;
      if (slot >= output_slot) begin
        foreach (output_set[position]) waiting.push_back(output_set[position]);
        output_set.delete();
      end
      foreach (waiting[position]) begin
        int code = waiting[position];
        if (first < 0 || grant_rank(code / NUM_DOMAINS, code % NUM_DOMAINS) <
                             grant_rank(waiting[first] / NUM_DOMAINS, waiting[first] % NUM_DOMAINS))
          first = position;
      end
      if (first >= 0) begin
        turns.push_back('{slot + 1, waiting[first] / NUM_DOMAINS, waiting[first] % NUM_DOMAINS});
        waiting.delete(first);
      end
      slot++;
    end
    step = STEP_GRANT;
    apply_slot = base;
    grant_base = base;
    done_slot = turns.size() > 0 ? turns[$].slot : base;
    // the output's set goes to the ingress credit manager one slot after
    // the row's, so a request with both ends no earlier than the next slot,
    // unless an applied disable left nothing to grant
    if (row_revoke_slot >= 0 && output_revoke_slot >= 0 && done_slot == base && (aborted || job.op != DRAIN_ENABLE))
      done_slot = base + 1;
  endfunction

  // Grants of slot u, after the slot's departures and credit records
  function void send_grants(int u);
    while (turns.size() > 0 && turns[0].slot <= u) begin
      grant_turn_t turn = turns.pop_front();
      if (turn.slot < u) tb_error($sformatf("instance %0d: the model missed its grant of slot %0d", group, turn.slot));
      model.grant_sent(turn.row, turn.domain, u);
    end
  endfunction

  function void finish(int u);
    if (u > done_slot) begin
      finishes_held++;
      tb_info($sformatf("instance %0d drain of port %0d: last set grant in slot %0d, done in slot %0d after the enable grants",
                        group, job.port, done_slot, u));
    end
    running = 0;
    busy_to[busy_to.size() - 1] = u;
    finish_slot.push_back(u);
    finish_aborted.push_back(aborted);
    model.irq[group][IRQ_DRAIN_DONE] = 1'b1;
    model.coverage.drain_outcome(job.op, job.value, job.hardware,
                                 aborted ? OUTCOME_ABORTED : direct ? OUTCOME_DIRECT : OUTCOME_DONE);
    if (u != start_slot)
      tb_info($sformatf("instance %0d drain of port %0d done in slot %0d (started %0d)", group, job.port, u, start_slot));
  endfunction

  // Flush: one cell a slot from the eligible queues, credit ignored, and no
  // retrieve command
  function void flush_decision(int port, retrieve_cmd_t retrieve, bit egress_valid);
    choice_t choice = model.decide(port);
    if (retrieve.valid === 1'b1 || egress_valid === 1'b1)
      tb_error($sformatf("port %0d gave a retrieve command or a cell while it flushes", port));
    if (!choice.valid) return;
    model.flush_pick[port] = model.xq[model.queue_index(port, choice.row, choice.dest, choice.cls)][0];
  endfunction

  function void apply_discard(int port, rdg_cell item, int core_slot);
    int output_number = port % NUM_OUTPUTS;
    model.advance_arbiter(port, model.dest_of(item), item.cls, item.input_port);
    model.remove_from_queue(port, item);
    if (item.multicast) begin
      model.mc_fanout[group][item.input_port][item.addr][output_number] = 1'b0;
      if (model.mc_fanout[group][item.input_port][item.addr] == '0) begin
        model.mc_live[group][item.input_port]--;
        model.mc_release(group, item.input_port, item.addr, core_slot);
      end
    end else begin
      void'(model.unicast_departure(port, item, core_slot));
    end
    tb_info($sformatf("port %0d flushes %s", port, item.describe()));
    model.slices.discard(group, item.input_port, output_number, item.addr);
    item.pending[port] = 1'b0;
    item.flushed = 1;
    model.discarded++;
    if (item.pending == '0) model.cell_by_id.delete(item.id);
  endfunction

  // Grant walker
  // Every enable grant is predicted here from the PORT_EN writes, the enable
  // requests and the drains of the instance.
  function bit walk_live(bit [NUM_PORTS-1:0] enables, int row, int domain);
    if (!enables[row]) return 0;
    if (domain >= MC_DOMAIN_BASE) return cfg.mc_area[group][row] != 0;
    return enables[domain / NUM_SUBPORTS] && !cfg.domain_unused(domain);
  endfunction

  function bit walk_fresh(bit [NUM_PORTS-1:0] enables, int row, int domain);
    return walk_live(enables, row, domain) && !walk_granted[row][domain] && model.grant_earliest[row][domain] != GRANT_HOLD;
  endfunction

  function int row_domain(int row, int index);
    if (index == NUM_OUTPUTS * NUM_SUBPORTS) return MC_DOMAIN_BASE + group;
    return (group * NUM_OUTPUTS + index / NUM_SUBPORTS) * NUM_SUBPORTS + index % NUM_SUBPORTS;
  endfunction

  // The first waiting domain of one row
  function int first_fresh_in_row(bit [NUM_PORTS-1:0] enables, int row);
    for (int index = 0; index <= NUM_OUTPUTS * NUM_SUBPORTS; index++)
      if (walk_fresh(enables, row, row_domain(row, index))) return row_domain(row, index);
    return -1;
  endfunction

  // The first domain in domain order that waits for its enable grant
  function bit first_fresh(bit [NUM_PORTS-1:0] enables, output int row, output int domain);
    for (row = 0; row < NUM_INPUTS; row++) begin
      domain = first_fresh_in_row(enables, row);
      if (domain >= 0) return 1;
    end
    row = -1;
    return 0;
  endfunction

  function bit revoke_in(int u);
    if (!running) return 0;
    if (step == STEP_RECALL) return u == recall_revoke_slot;
    return u == row_revoke_slot || u == output_revoke_slot;
  endfunction

  function bit walk_open(int phase);
    return walk_aligned && wait_at[phase] == 0 && !arrival_at[phase];
  endfunction

  // Phase 0 of slot u, after the drain's step: the enables that arrive in
  // each clock, the enable wait, which an arrival sets to DRAIN_TIME and the
  // phase 0 clock counts down, and whether the choice of u - 1 goes out
  function void walk_start(int u);
    int wait_left = walk_wait;
    bit [NUM_PORTS-1:0] enables = walk_enabled;
    // slot u is aligned, and the tick of its phase 0 needs an aligned u - 1
    bit tick = model.aligned_before(u);
    walk_aligned = model.aligned_before(u + 1);
    while (model.share.enable_arrivals[group].size() > 0) arrivals.push_back(model.share.enable_arrivals[group].pop_front());
    // An enable written during the init sweep arrives in the clock after
    // the sweep. We run slot u in the clock of phase 3 of u + 1, so slot u
    // began eleven clocks ago when it had no waiting clocks.
    foreach (arrivals[position]) begin
      int sweep_end = model.release_cycle + XP_DEPTH + 8;
      int slot_base = model.now_cycle - PH_EGRESS - SLOT_CYCLES;
      if (arrivals[position].cycle < 0 || arrivals[position].cycle > sweep_end) continue;
      if (sweep_end + 1 >= slot_base + SLOT_CYCLES) begin
        arrivals[position].slot = u + 1 + (sweep_end + 1 - slot_base - SLOT_CYCLES) / SLOT_CYCLES;
        continue;
      end
      arrivals[position].slot = u;
      arrivals[position].phase = sweep_end + 1 < slot_base ? 0 : sweep_end + 1 - slot_base;
      arrivals[position].cycle = -1;
    end
    for (int phase = 0; phase < SLOT_CYCLES; phase++) begin
      bit [NUM_PORTS-1:0] rising = '0;
      foreach (arrivals[position]) begin
        if (arrivals[position].slot < u)
          tb_error($sformatf("instance %0d: an enable of slot %0d phase %0d reached the model in slot %0d", group,
                             arrivals[position].slot, arrivals[position].phase, u));
        if (arrivals[position].slot < u || (arrivals[position].slot == u && arrivals[position].phase == phase))
          rising |= arrivals[position].ports & ~enables;
      end
      for (int position = arrivals.size() - 1; position >= 0; position--)
        if (arrivals[position].slot < u || (arrivals[position].slot == u && arrivals[position].phase == phase))
          arrivals.delete(position);
      arrival_at[phase] = rising != '0;
      enables |= rising;
      enabled_at[phase] = enables;
      wait_at[phase] = wait_left;
      if (arrival_at[phase]) wait_left = cfg.drain_time[group];
      else if (phase == 0 && tick && wait_left > 0) wait_left--;
    end
    walk_wait = wait_left;
    walk_enabled = enables;
    issue_now = choice_valid && choice_slot == u && !revoke_in(u) && walk_open(3);
    if (choice_valid && choice_slot == u && !issue_now) begin
      enable_grants_withheld++;
      tb_info($sformatf("instance %0d: the enable grant of input %0d domain %0d chosen for slot %0d is withheld (%s)", group,
                        choice_row, choice_domain, u, revoke_in(u) ? "revoke" : "walk closed"));
    end
  endfunction

  // A set domain waits for its grant at the end of slot u
  function bit set_waits(int u);
    if (!running) return 0;
    if (step == STEP_RECALL)
      return recall_grant_slot == u + 1 && cfg.domain_live(recall_item.row, recall_item.port * NUM_SUBPORTS + recall_item.subport);
    return step == STEP_GRANT && turns.size() > 0 && turns[0].slot == u + 1;
  endfunction

  // Phase 7 of slot u, after the set grants: the enable grant of u, the
  // grants that lapse with their domain, and the choice for u + 1
  function void walk_end(int u);
    int row;
    int domain;
    if (issue_now) begin
      grant_turn_t turn = '{u, choice_row, choice_domain};
      enable_grants++;
      enable_log.push_back(turn);
      if (choice_late) late_enable_grants++;
      model.grant_sent(choice_row, choice_domain, u, 1);
    end
    issue_now = 0;
    for (row = 0; row < NUM_INPUTS; row++)
      for (int index = 0; index <= NUM_OUTPUTS * NUM_SUBPORTS; index++) begin
        domain = row_domain(row, index);
        if (!walk_live(walk_enabled, row, domain)) walk_granted[row][domain] = 0;
      end
    choice_valid = 0;
    choice_late = 0;
    if (set_waits(u) || !walk_open(5)) return;
    if (!first_fresh(enabled_at[5], row, domain)) return;
    choice_valid = 1;
    choice_slot = u + 1;
    choice_row = row;
    choice_domain = domain;

    // enables that arrive after the choice
    for (int phase = 6; phase < SLOT_CYCLES; phase++)
      if (arrival_at[phase]) begin
        late_enable_choices[phase]++;
        model.coverage.walk_cg.sample(phase);
        if (phase == 6 && first_fresh_in_row(enabled_at[6], row) != domain) choice_late = 1;
      end
  endfunction

  // Grants outstanding at the slot boundary, as the walker shows them in
  // phase 6: the enable wait, a domain waiting for its enable grant, or a
  // set domain
  function bit walk_busy();
    int row;
    int domain;
    if (wait_at[6] != 0 || turns.size() > 0) return 1;
    return first_fresh(enabled_at[6], row, domain);
  endfunction

  // Status reads are checked once the model has passed their slot
  function void note_read(int slot, logic [31:0] data, bit drain_status);
    status_read_t entry = '{slot, data, drain_status};
    reads.push_back(entry);
  endfunction

  // 1 busy, 0 idle, -1 at an edge where either is right
  function int busy_at(int slot);
    foreach (busy_from[index]) begin
      int last = busy_to[index] < 0 ? (1 << 30) : busy_to[index];
      if (slot == busy_from[index] || slot == busy_from[index] - 1 || slot == last || slot == last + 1) return -1;
      if (slot > busy_from[index] && slot < last) return 1;
    end
    return 0;
  endfunction

  function int aborted_at(int slot);
    int value = 0;
    foreach (finish_slot[index]) begin
      if (slot == finish_slot[index] || slot == finish_slot[index] + 1) return -1;
      if (finish_slot[index] < slot) value = finish_aborted[index];
    end
    return value;
  endfunction

  function void check_reads(int u);
    while (reads.size() > 0 && reads[0].slot <= u - 1) begin
      status_read_t entry = reads.pop_front();
      int busy = busy_at(entry.slot);
      int bit_index = entry.drain_status ? 0 : 2;
      if (busy >= 0 && entry.data[bit_index] !== busy[0])
        tb_error($sformatf("instance %0d %s read in slot %0d shows busy %b, expected %0d", group,
                           entry.drain_status ? "DRAIN_STATUS" : "STATUS", entry.slot, entry.data[bit_index], busy));
      if (entry.drain_status) begin
        int was_aborted = aborted_at(entry.slot);
        if (was_aborted >= 0 && entry.data[1] !== was_aborted[0])
          tb_error($sformatf("instance %0d DRAIN_STATUS read in slot %0d shows aborted %b, expected %0d", group,
                             entry.slot, entry.data[1], was_aborted));
      end
    end
  endfunction
endclass
