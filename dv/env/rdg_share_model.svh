// Dynamic sharing of crosspoint locations: allocations, flags, counters and the recall looks

typedef struct {
  bit valid;
  int port;
  int row;
  int subport;
} recall_offer_t;

// An enable that reaches the grant walker of an instance: its slot and
// phase, the clock of its arrival, and the PORT_EN bits that its write sets
typedef struct {
  int slot;
  int phase;
  int cycle;
  bit [NUM_PORTS-1:0] ports;
} enable_arrival_t;

class rdg_share_model;
  rdg_cfg cfg;
  rdg_coverage coverage;

  // per crosspoint (port * NUM_INPUTS + row) and sub-port
  int alloc[NUM_XP][NUM_SUBPORTS];
  bit granted[NUM_XP][NUM_SUBPORTS];
  bit arrived[NUM_XP][NUM_SUBPORTS];
  bit mark[NUM_XP][NUM_SUBPORTS];
  bit mark_end1[NUM_XP][NUM_SUBPORTS];
  bit mark_end2[NUM_XP][NUM_SUBPORTS];
  int now;
  // the mark history is copied while any mark stands
  bit marks_seen;

  int cnt_loan[NUM_PORTS];
  int cnt_take[NUM_PORTS];
  int cnt_recall[NUM_PORTS];
  int look_count[NUM_GROUPS];
  int recall_pointer[NUM_GROUPS];
  // a RECALL_IDLE write in slot w takes the old value through the end of
  // w - 1 and restarts the look counter in slot w
  int idle_write_slot[NUM_GROUPS][$];
  int idle_write_value[NUM_GROUPS][$];

  // PORT_EN writes, as they reach the grant walkers
  enable_arrival_t enable_arrivals[NUM_GROUPS][$];

  int loans;
  int takes;
  int looks;
  int errors;

  function new(rdg_cfg cfg, rdg_coverage coverage);
    this.cfg = cfg;
    this.coverage = coverage;
    reset();
  endfunction

  function void reset();
    marks_seen = 0;
    for (int xp = 0; xp < NUM_XP; xp++) begin
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        alloc[xp][subport] = 1;
        granted[xp][subport] = 0;
        arrived[xp][subport] = 0;
        mark[xp][subport] = 0;
        mark_end1[xp][subport] = 0;
        mark_end2[xp][subport] = 0;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      cnt_loan[port] = 0;
      cnt_take[port] = 0;
      cnt_recall[port] = 0;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      look_count[group] = 0;
      recall_pointer[group] = 0;
      idle_write_slot[group].delete();
      idle_write_value[group].delete();
      enable_arrivals[group].delete();
    end
  endfunction

  // A PORT_EN write reaches the grant walker two clocks after its access
  // phase, waiting clocks not counted. A waiting clock counts as the phase 7
  // before it.
  function void note_enable_write(int group, bit high, logic [31:0] data, logic [3:0] strobe, int slot, int phase);
    bit [NUM_PORTS-1:0] ports = '0;
    int arrival = (phase < 0 ? SLOT_CYCLES - 1 : phase) + 2;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int bit_index = high ? port - 32 : port;
      if (bit_index >= 0 && bit_index < 32 && strobe[bit_index / 8] && data[bit_index] === 1'b1) ports[port] = 1'b1;
    end
    if (ports == '0) return;
    enable_arrivals[group].push_back('{slot + arrival / SLOT_CYCLES, arrival % SLOT_CYCLES, current_cycle + 2, ports});
  endfunction

  // A register write seen on the APB: SHARE and RECALL_IDLE, and the
  // settings of a disabled port, which reset the allocations it touches
  function void note_write(int group, int offset, logic [31:0] data, logic [3:0] strobe, int slot, int phase);
    logic [31:0] merged;
    if (offset >= REG_SHARE && offset < REG_SHARE + 4 * NUM_OUTPUTS && offset % 4 == 0) begin
      int port = group * NUM_OUTPUTS + (offset - REG_SHARE) / 4;
      int stored;
      merged = cfg.share_word(cfg.share_enable[port], cfg.share_g[port], cfg.share_k[port]);
      for (int lane = 0; lane < 4; lane++) if (strobe[lane]) merged[8*lane +: 8] = data[8*lane +: 8];
      stored = merged[13:8];
      if (stored == 0) stored = 1;
      if (stored > XP_DEPTH / 4) stored = XP_DEPTH / 4;
      cfg.share_enable[port] = merged[0];
      cfg.share_g[port] = stored;
      cfg.share_k[port] = merged[17:16];
      if (!cfg.enabled_in(group, port)) begin
        cfg.share_to_live(port);
        apply_reset_column(port);
      end
    end else if (offset == REG_RECALL_IDLE) begin
      merged = 32'(cfg.recall_idle[group]);
      if (idle_write_value[group].size() > 0) merged = 32'(idle_write_value[group][$]);
      for (int lane = 0; lane < 2; lane++) if (strobe[lane]) merged[8*lane +: 8] = data[8*lane +: 8];
      // a write in phase 7 or in a waiting clock lands at the slot boundary
      note_idle_write(group, phase >= 0 && phase < SLOT_CYCLES - 1 ? slot : slot + 1, merged[15:0]);
    end else if (offset == REG_PORT_EN_LO || offset == REG_PORT_EN_HI) begin
      note_enable_write(group, offset == REG_PORT_EN_HI, data, strobe, slot, phase);
    end else if (offset == REG_SUBPORT_MODE) begin
      for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
        int port = group * NUM_OUTPUTS + output_index;
        if (!cfg.enabled_in(group, port) && strobe[output_index / 8]) apply_reset_column(port);
      end
    end else if (offset >= REG_UC_LIMIT && offset < REG_UC_LIMIT + 4 * NUM_OUTPUTS && strobe[0]) begin
      int port = group * NUM_OUTPUTS + (offset - REG_UC_LIMIT) / 4;
      if (!cfg.enabled_in(group, port)) apply_reset_column(port);
    end else if (offset >= REG_MC_AREA && offset < REG_MC_AREA + 4 * NUM_INPUTS && strobe[0]) begin
      int row = (offset - REG_MC_AREA) / 4;
      if (!cfg.enabled_in(group, row)) apply_reset_row(group, row);
    end
  endfunction

  function void note_idle_write(int group, int slot, int value);
    idle_write_slot[group].push_back(slot);
    idle_write_value[group].push_back(value & 'hFFFF);
  endfunction

  // Terms of a crosspoint
  function int port_of(int xp);
    return xp / NUM_INPUTS;
  endfunction

  function int row_of(int xp);
    return xp % NUM_INPUTS;
  endfunction

  function bit xp_shares(int xp);
    return cfg.shares(port_of(xp));
  endfunction

  function bit domain_shares(int domain);
    return domain < MC_DOMAIN_BASE && cfg.shares(domain / NUM_SUBPORTS);
  endfunction

  function int guarantee(int xp);
    return cfg.guarantee(port_of(xp), row_of(xp));
  endfunction

  function int free_pool(int xp);
    int sum = 0;
    for (int subport = 0; subport < NUM_SUBPORTS; subport++) sum += alloc[xp][subport];
    return cfg.unicast_range(port_of(xp), row_of(xp)) - sum;
  endfunction

  function int threshold(int xp);
    return guarantee(xp) + free_pool(xp) * (1 << cfg.live_k[port_of(xp)]);
  endfunction

  function bit lend_flag(int xp, int subport);
    int value = alloc[xp][subport];
    return value < threshold(xp) && value < cfg.uc_limit[port_of(xp)] && free_pool(xp) >= 1;
  endfunction

  function bit take_flag(int xp, int subport);
    int value = alloc[xp][subport];
    return value > threshold(xp) && value > guarantee(xp);
  endfunction

  function bit loans_out(int xp);
    for (int subport = 0; subport < NUM_SUBPORTS; subport++)
      if (alloc[xp][subport] > guarantee(xp)) return 1;
    return 0;
  endfunction

  // A unicast departure or flush discard in slot u, by the flags of the end
  // of u - 1: the count of its record (2 a loan, 0 a take-back, 1 neither)
  function int depart(int xp, int subport, int slot);
    int port = port_of(xp);
    if (!xp_shares(xp)) return 1;
    if (lend_flag(xp, subport)) begin
      alloc[xp][subport]++;
      cnt_loan[port]++;
      loans++;
      coverage.share_cg.sample(SHARE_LEND);
      return 2;
    end
    if (take_flag(xp, subport)) begin
      alloc[xp][subport]--;
      cnt_take[port]++;
      takes++;
      coverage.share_cg.sample(SHARE_TAKE);
      return 0;
    end
    coverage.share_cg.sample(SHARE_NEITHER);
    return 1;
  endfunction

  // A grant sets A = max(G, n) from the occupancy after the slot's departures
  function void grant(int xp, int subport, int occupancy);
    int value = guarantee(xp);
    if (alloc[xp][subport] > value) coverage.share_cg.sample(SHARE_GRANT_WITH_LOANS);
    if (occupancy > value) value = occupancy;
    alloc[xp][subport] = value;
    granted[xp][subport] = 1;
    if (mark[xp][subport]) coverage.share_cg.sample(SHARE_MARK_GRANT);
    mark[xp][subport] = 0;
  endfunction

  function void revoke(int xp, int subport);
    granted[xp][subport] = 0;
    if (mark[xp][subport]) coverage.share_cg.sample(SHARE_MARK_REVOKE);
    mark[xp][subport] = 0;
  endfunction

  // Reinit or settings change: every allocation to G under the new settings
  function void apply_reset(int xp);
    if (xp_shares(xp) && loans_out(xp)) coverage.share_cg.sample(SHARE_APPLY_WITH_LOANS);
    for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
      alloc[xp][subport] = guarantee(xp);
      if (mark[xp][subport]) coverage.share_cg.sample(SHARE_MARK_APPLY);
      mark[xp][subport] = 0;
    end
  endfunction

  function void apply_reset_column(int port);
    for (int row = 0; row < NUM_INPUTS; row++) apply_reset(port * NUM_INPUTS + row);
  endfunction

  function void apply_reset_row(int group, int row);
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++)
      apply_reset((group * NUM_OUTPUTS + output_index) * NUM_INPUTS + row);
  endfunction

  function void arrival(int xp, int subport);
    if (!xp_shares(xp)) return;
    arrived[xp][subport] = 1;
    if (mark[xp][subport]) coverage.share_cg.sample(SHARE_MARK_ARRIVAL);
    mark[xp][subport] = 0;
  endfunction

  // Looks and the mark history, at the end of slot u; occupancy comes from
  // the reference model's area counts
  function void slot_end(int u, bit aligned, ref int uc_occ[NUM_XP][NUM_SUBPORTS]);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      while (idle_write_slot[group].size() > 0 && idle_write_slot[group][0] <= u) begin
        cfg.recall_idle[group] = idle_write_value[group].pop_front();
        void'(idle_write_slot[group].pop_front());
        look_count[group] = 0;
      end
      if (!aligned) continue;
      look_count[group]++;
      if (cfg.recall_idle[group] == 0 || look_count[group] < cfg.recall_idle[group]) continue;
      look_count[group] = 0;
      look(group, uc_occ);
    end
    if (marks_seen) begin
      mark_end2 = mark_end1;
      mark_end1 = mark;
      marks_seen = any_mark(mark_end1) || any_mark(mark_end2);
    end
  endfunction

  function bit any_mark(ref bit marks[NUM_XP][NUM_SUBPORTS]);
    foreach (marks[xp, subport]) if (marks[xp][subport]) return 1;
    return 0;
  endfunction

  function void look(int group, ref int uc_occ[NUM_XP][NUM_SUBPORTS]);
    looks++;
    for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
      for (int row = 0; row < NUM_INPUTS; row++) begin
        int xp = port * NUM_INPUTS + row;
        for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
          if (xp_shares(xp) && granted[xp][subport] && alloc[xp][subport] > guarantee(xp) &&
              uc_occ[xp][subport] == 0 && !arrived[xp][subport] && !mark[xp][subport]) begin
            mark[xp][subport] = 1;
            marks_seen = 1;
            coverage.share_cg.sample(SHARE_LOOK_MARKS);
            tb_info($sformatf("look marks input %0d port %0d sub-port %0d (allocation %0d)", row, port, subport,
                              alloc[xp][subport]));
          end
          arrived[xp][subport] = 0;
        end
      end
  endfunction

  // The first marked domain of the instance from the recall pointer, by
  // the marks at the end of slot S0 - 2
  function recall_offer_t offer(int group);
    recall_offer_t result;
    int total = NUM_OUTPUTS * NUM_INPUTS * NUM_SUBPORTS;
    result.valid = 0;
    for (int step = 0; step < total; step++) begin
      int index = (recall_pointer[group] + step) % total;
      int output_index = index / (NUM_INPUTS * NUM_SUBPORTS);
      int row = (index / NUM_SUBPORTS) % NUM_INPUTS;
      int subport = index % NUM_SUBPORTS;
      int port = group * NUM_OUTPUTS + output_index;
      if (mark_end2[port * NUM_INPUTS + row][subport]) begin
        result = '{1, port, row, subport};
        return result;
      end
    end
    return result;
  endfunction

  function void take_offer(int group, recall_offer_t item);
    int index = ((item.port % NUM_OUTPUTS) * NUM_INPUTS + item.row) * NUM_SUBPORTS + item.subport;
    recall_pointer[group] = (index + 1) % (NUM_OUTPUTS * NUM_INPUTS * NUM_SUBPORTS);
  endfunction

  function bit mark_holds(recall_offer_t item);
    return mark_end1[item.port * NUM_INPUTS + item.row][item.subport];
  endfunction

  // Allocation rules of every sharing crosspoint with a live domain, at a
  // slot boundary
  function bit any_shares();
    for (int port = 0; port < NUM_PORTS; port++) if (cfg.shares(port)) return 1;
    return 0;
  endfunction

  function void check_bounds(int slot, ref int uc_occ[NUM_XP][NUM_SUBPORTS]);
    if (!any_shares()) return;
    for (int xp = 0; xp < NUM_XP; xp++) begin
      int sum = 0;
      int port = port_of(xp);
      int low, high;
      if (!xp_shares(xp) || !cfg.domain_live(row_of(xp), port * NUM_SUBPORTS)) continue;
      low = guarantee(xp);
      high = cfg.uc_limit[port];
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        sum += alloc[xp][subport];
        if (!granted[xp][subport]) continue;
        if (alloc[xp][subport] < low || alloc[xp][subport] > high) begin
          errors++;
          tb_error($sformatf("input %0d port %0d sub-port %0d: allocation %0d outside G %0d to UC_LIMIT %0d", row_of(xp),
                             port, subport, alloc[xp][subport], low, high));
        end
        if (uc_occ[xp][subport] > alloc[xp][subport]) begin
          errors++;
          tb_error($sformatf("input %0d port %0d sub-port %0d: occupancy %0d above allocation %0d", row_of(xp), port,
                             subport, uc_occ[xp][subport], alloc[xp][subport]));
        end
      end
      if (sum > cfg.unicast_range(port, row_of(xp))) begin
        errors++;
        tb_error($sformatf("input %0d port %0d: allocations add up to %0d, above the unicast range %0d", row_of(xp), port,
                           sum, cfg.unicast_range(port, row_of(xp))));
      end
    end
  endfunction
endclass
