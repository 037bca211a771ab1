// Chip-level tests of dynamic sharing of crosspoint locations, chosen by +test=NAME

package rdg_share_test_pkg;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  localparam int SHARE_BASE = 'h740;
  localparam int SHARE_LIVE_BASE = 'h780;
  localparam int RECALL_IDLE_OFFSET = 'h058;
  localparam int CNT_LOAN_BASE = 'hB00;
  localparam int CNT_TAKE_BASE = 'hB40;
  localparam int CNT_RECALL_BASE = 'hB80;
  localparam logic [31:0] SHARE_RESET = 32'h100;

  // A backlogged flow that the feeder keeps topped up
  typedef struct {
    int row;
    int port;
    int subport;
    int cls;
    bit on;
  } flow_t;

  // Departure outcomes of one domain by the rules of Dynamic sharing
  typedef enum int {
    OUTCOME_PLAIN,
    OUTCOME_LOAN,
    OUTCOME_TAKE
  } share_outcome_e;

  function automatic int share_field_g(int g);
    if (g == 0) return 1;
    if (g > GUARANTEE_MAX) return GUARANTEE_MAX;
    return g;
  endfunction

  function automatic logic [31:0] share_word(bit enable, int g, int k);
    logic [31:0] word = '0;
    word[0] = enable;
    word[13:8] = 6'(share_field_g(g));
    word[17:16] = 2'(k);
    return word;
  endfunction

  // G of a crosspoint: the field, clamped to floor(U / 4) and UC_LIMIT
  function automatic int guarantee_of(int g, int range, int limit);
    int value = share_field_g(g);
    if (range / 4 < value) value = range / 4;
    if (limit < value) value = limit;
    return value;
  endfunction

  // Flags and outcome of a departure of domain s, from the allocations at
  // the end of the slot before
  function automatic share_outcome_e outcome_of(int alloc[NUM_SUBPORTS], int subport, int range, int guarantee,
                                                int limit, int shift);
    int free_pool = range;
    int threshold;
    for (int other = 0; other < NUM_SUBPORTS; other++) free_pool -= alloc[other];
    threshold = guarantee + free_pool * (1 << shift);
    if (alloc[subport] < threshold && alloc[subport] < limit && free_pool >= 1) return OUTCOME_LOAN;
    if (alloc[subport] > threshold && alloc[subport] > guarantee) return OUTCOME_TAKE;
    return OUTCOME_PLAIN;
  endfunction

  // Where backlogged domains settle: the rule run over many departures in
  // turn, from every allocation at G, and the range of the last turns
  function automatic void settle_range(int range, int guarantee, int limit, int shift, bit active[NUM_SUBPORTS],
                                       output int low[NUM_SUBPORTS], output int high[NUM_SUBPORTS]);
    int alloc[NUM_SUBPORTS];
    for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
      alloc[subport] = guarantee;
      low[subport] = 1 << 30;
      high[subport] = 0;
    end
    for (int step = 0; step < 4000; step++)
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        share_outcome_e outcome;
        if (!active[subport]) continue;
        outcome = outcome_of(alloc, subport, range, guarantee, limit, shift);
        if (outcome == OUTCOME_LOAN) alloc[subport]++;
        if (outcome == OUTCOME_TAKE) alloc[subport]--;
        if (step >= 3900) begin
          if (alloc[subport] < low[subport]) low[subport] = alloc[subport];
          if (alloc[subport] > high[subport]) high[subport] = alloc[subport];
        end
      end
    for (int subport = 0; subport < NUM_SUBPORTS; subport++)
      if (!active[subport]) begin
        low[subport] = guarantee;
        high[subport] = guarantee;
      end
  endfunction

  function automatic int ceil_log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  class rdg_share_test extends rdg_chip_test_pkg::rdg_chip_test;
    string figures[$];
    flow_t flows[$];
    int feed_depth = 4;

    // SHARE and SHARE_LIVE as the test has set them, per global port
    logic [31:0] share_shadow[NUM_PORTS];
    logic [31:0] share_live[NUM_PORTS];
    int recall_idle = 0;

    // Allocations that follow from the departures seen at the pins, for
    // crosspoints between their grant and the next revoke
    bit tracked[NUM_PORTS][NUM_INPUTS];
    int alloc[NUM_PORTS][NUM_INPUTS][NUM_SUBPORTS];
    int loans[NUM_PORTS];
    int takes[NUM_PORTS];
    int lowest_seen = 1 << 30;
    int guarantee_breaks;

    // Departures at the pins, by decision slot
    int window_start = -1;
    int window_end = -1;
    int busy_in_window[NUM_PORTS];
    int served_in_window[NUM_PORTS][NUM_INPUTS][NUM_SUBPORTS];
    int last_departure[NUM_PORTS][NUM_INPUTS][NUM_SUBPORTS];
    int departures[NUM_PORTS][NUM_INPUTS][NUM_SUBPORTS];
    bit busy_at[NUM_PORTS][int];

    function new(virtual rdg_chip_if vif, longint unsigned seed);
      super.new(vif, seed);
      rng = new(seed * 31 + 7);
      for (int port = 0; port < NUM_PORTS; port++) begin
        share_shadow[port] = SHARE_RESET;
        share_live[port] = SHARE_RESET;
      end
      clear_pins();
    endfunction

    function void figure(string text);
      figures.push_back(text);
    endfunction

    function void measure();
      super.measure();
      foreach (figures[index]) $display("FIGURE %s: %s", name, figures[index]);
    endfunction

    function void clear_pins();
      for (int port = 0; port < NUM_PORTS; port++) begin
        loans[port] = 0;
        takes[port] = 0;
        busy_in_window[port] = 0;
        busy_at[port].delete();
        for (int row = 0; row < NUM_INPUTS; row++) begin
          tracked[port][row] = 0;
          for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
            served_in_window[port][row][subport] = 0;
            last_departure[port][row][subport] = -1;
            departures[port][row][subport] = 0;
          end
        end
      end
    endfunction

    // Settings of a crosspoint
    function int range_of(int port, int row);
      return XP_DEPTH - env.cfg.mc_area[port / NUM_OUTPUTS][row];
    endfunction

    function bit live_shares(int port);
      return env.cfg.subport_mode[port] && share_live[port][0];
    endfunction

    function int live_guarantee(int port, int row);
      return guarantee_of(share_live[port][13:8], range_of(port, row), env.cfg.uc_limit[port]);
    endfunction

    function int live_shift(int port);
      return share_live[port][17:16];
    endfunction

    function int domain(int port, int subport);
      return env.cfg.uc_domain_of(port, subport);
    endfunction

    function int credits(int row, int port, int subport);
      return env.ingress[row].credit[domain(port, subport)];
    endfunction

    // Follow a crosspoint from a slot in which every allocation is G and
    // no cell of it is queued or on its way
    function void track(int port, int row);
      tracked[port][row] = 1;
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) alloc[port][row][subport] = live_guarantee(port, row);
    endfunction

    function void untrack(int port, int row);
      tracked[port][row] = 0;
    endfunction

    // Random traffic, recalls and drains leave the follower behind
    function void untrack_all();
      for (int port = 0; port < NUM_PORTS; port++) for (int row = 0; row < NUM_INPUTS; row++) untrack(port, row);
    endfunction

    // An apply sets every allocation of the output's crosspoints to G, so
    // the followed crosspoints start again from there
    function void track_again(int port);
      for (int row = 0; row < NUM_INPUTS; row++) if (tracked[port][row]) track(port, row);
    endfunction

    function void tracked_departure(int port, int row, int subport, int slot);
      int range = range_of(port, row);
      int guarantee = live_guarantee(port, row);
      int limit = env.cfg.uc_limit[port];
      int sum = 0;
      share_outcome_e outcome = outcome_of(alloc[port][row], subport, range, guarantee, limit, live_shift(port));
      if (outcome == OUTCOME_LOAN) begin
        alloc[port][row][subport]++;
        loans[port]++;
      end
      if (outcome == OUTCOME_TAKE) begin
        alloc[port][row][subport]--;
        takes[port]++;
      end
      if (alloc[port][row][subport] < lowest_seen) lowest_seen = alloc[port][row][subport];
      for (int other = 0; other < NUM_SUBPORTS; other++) sum += alloc[port][row][other];
      if (alloc[port][row][subport] < guarantee || alloc[port][row][subport] > limit || sum > range)
        tb_error($sformatf("crosspoint (row %0d, port %0d): allocation %0d of sub-port %0d after slot %0d, G %0d, limit %0d, sum %0d of %0d",
                           row, port, alloc[port][row][subport], subport, slot, guarantee, limit, sum, range));
    endfunction

    // Pins
    // At the rising edge that ends phase 3 the egress headers and retrieve
    // commands of the slot are still on the pins. They carry the decisions
    // of the slot before.
    task watch_pins();
      forever begin
        @(posedge env.vif.clk);
        if (env.phase == SLOT_CYCLES - 1 && !env.model.in_reset && !env.allocations_hold_guarantee()) guarantee_breaks++;
        if (env.phase != PH_EGRESS || !env.model.aligned_before(env.slot)) continue;
        for (int port = 0; port < NUM_PORTS; port++) begin
          egress_header_t header;
          int row, subport;
          int decided = env.slot - 1;
          if (env.vif.egress_valid[port] !== 1'b1) continue;
          header = env.vif.egress_hdr[port];
          busy_at[port][decided] = 1;
          if (decided >= window_start && window_start >= 0 && (window_end < 0 || decided < window_end))
            busy_in_window[port]++;
          if (header.cell_type != CELL_UNICAST) continue;
          row = env.vif.retrieve_cmd[port].row;
          subport = header.subport;
          departures[port][row][subport]++;
          last_departure[port][row][subport] = decided;
          if (decided >= window_start && window_start >= 0 && (window_end < 0 || decided < window_end))
            served_in_window[port][row][subport]++;
          if (tracked[port][row]) tracked_departure(port, row, subport, decided);
        end
      end
    endtask

    function void open_window(int first, int slots);
      window_start = first;
      window_end = first + slots;
      for (int port = 0; port < NUM_PORTS; port++) begin
        busy_in_window[port] = 0;
        for (int row = 0; row < NUM_INPUTS; row++)
          for (int subport = 0; subport < NUM_SUBPORTS; subport++) served_in_window[port][row][subport] = 0;
      end
    endfunction

    task run_window(int warm, int slots);
      env.wait_slots(warm);
      open_window(env.slot, slots);
      env.wait_slots(slots + 3);
    endtask

    // Flows
    function void add_flow(int row, int port, int subport, int cls = 0);
      flow_t flow = '{row, port, subport, cls, 1};
      flows.push_back(flow);
    endfunction

    task feed();
      forever begin
        @(posedge env.vif.clk);
        if (env.phase != 0) continue;
        foreach (flows[index]) begin
          rdg_ingress_model link = env.ingress[flows[index].row];
          int queue_number;
          if (!flows[index].on) continue;
          queue_number = domain(flows[index].port, flows[index].subport) * NUM_CLASSES + flows[index].cls;
          while (link.voq[queue_number].size() < feed_depth)
            link.enqueue_unicast(flows[index].port, flows[index].subport, flows[index].cls);
        end
      end
    endtask

    // Stop every flow and drop the cells that its interface still holds,
    // so that no cell is sent after the next grant
    function void stop_flows();
      foreach (flows[index]) begin
        rdg_ingress_model link = env.ingress[flows[index].row];
        int domain_number = domain(flows[index].port, flows[index].subport);
        flows[index].on = 0;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          int queue_number = domain_number * NUM_CLASSES + cls;
          int count = link.voq[queue_number].size();
          if (count == 0) continue;
          link.voq[queue_number].delete();
          link.queued -= count;
          link.purged += count;
          for (int position = link.active[cls].size() - 1; position >= 0; position--)
            if (link.active[cls][position] == domain_number) link.active[cls].delete(position);
        end
      end
    endfunction

    function void start_flows();
      foreach (flows[index]) flows[index].on = 1;
    endfunction

    // No cell queued or on a link, and the credits of the last departures back
    task wait_quiet(int timeout_slots);
      int start = env.slot;
      int longest = 2;
      for (int row = 0; row < NUM_INPUTS; row++) if (env.cfg.round_trip(row) > longest) longest = env.cfg.round_trip(row);
      while (env.slot - start < timeout_slots) begin
        bit busy = env.model.queued_total() != 0;
        for (int row = 0; row < NUM_INPUTS; row++) if (!env.ingress[row].idle()) busy = 1;
        for (int port = 0; port < NUM_PORTS; port++) if (env.egress[port].held() != 0) busy = 1;
        if (!busy) break;
        env.wait_slots(1);
      end
      if (env.slot - start >= timeout_slots) tb_error($sformatf("cells still queued after %0d slots", timeout_slots));
      env.wait_slots(longest + 8);
    endtask

    // At rest every credit of a domain is at its interface, so the credits
    // are its allocation: G to UC_LIMIT, at most U per crosspoint
    function void check_rest(string when);
      for (int port = 0; port < NUM_PORTS; port++) begin
        int group = port / NUM_OUTPUTS;
        if (!live_shares(port) || !env.cfg.enabled_in(group, port)) continue;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          int sum = 0;
          int range = range_of(port, row);
          int guarantee = live_guarantee(port, row);
          if (!env.cfg.enabled_in(group, row)) continue;
          for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
            int held = credits(row, port, subport);
            sum += held;
            if (held < guarantee || held > env.cfg.uc_limit[port])
              tb_error($sformatf("input %0d holds %0d credits of port %0d sub-port %0d %s, G %0d, UC_LIMIT %0d", row, held,
                                 port, subport, when, guarantee, env.cfg.uc_limit[port]));
            if (held != env.get_alloc(row, port, subport))
              tb_error($sformatf("input %0d holds %0d credits of port %0d sub-port %0d %s, the reference model's allocation is %0d",
                                 row, held, port, subport, when, env.get_alloc(row, port, subport)));
            if (tracked[port][row] && held != alloc[port][row][subport])
              tb_error($sformatf("input %0d holds %0d credits of port %0d sub-port %0d %s, the departures give an allocation of %0d",
                                 row, held, port, subport, when, alloc[port][row][subport]));
          end
          if (sum > range)
            tb_error($sformatf("input %0d holds %0d credits of crosspoint (%0d, %0d) %s, U is %0d", row, sum, row, port, when, range));
        end
      end
    endfunction

    // Every domain of crosspoint (row, port) holding exactly the given credits
    function void expect_crosspoint(int row, int port, int each, string when);
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) expect_credits(row, port, subport, each, each, when);
    endfunction

    function void expect_credits(int row, int port, int subport, int low, int high, string when);
      int held = credits(row, port, subport);
      if (held < low || held > high)
        tb_error($sformatf("input %0d holds %0d credits of port %0d sub-port %0d %s, expected %0d to %0d", row, held, port,
                           subport, when, low, high));
      else
        figure($sformatf("input %0d holds %0d credits of port %0d sub-port %0d %s (expected %0d to %0d)", row, held, port,
                         subport, when, low, high));
    endfunction

    // Registers
    task write_share(int port, bit enable, int g, int k);
      logic [31:0] data;
      int group = port / NUM_OUTPUTS;
      int offset = SHARE_BASE + 4 * (port % NUM_OUTPUTS);
      logic [31:0] word = share_word(enable, g, k);
      env.set_share(port, enable, g, k);
      env.apb.read(group, offset, data);
      if (data !== word) tb_error($sformatf("instance %0d SHARE[%0d] reads %h after a write of G %0d, expected %h", group,
                                            port % NUM_OUTPUTS, data, g, word));
      share_shadow[port] = word;
      if (!env.cfg.enabled_in(group, port)) share_live[port] = word;
    endtask

    task check_share_live(int port, string when);
      logic [31:0] data;
      int group = port / NUM_OUTPUTS;
      env.apb.read(group, SHARE_LIVE_BASE + 4 * (port % NUM_OUTPUTS), data);
      if (data !== share_live[port])
        tb_error($sformatf("instance %0d SHARE_LIVE[%0d] reads %h %s, expected %h", group, port % NUM_OUTPUTS, data, when,
                           share_live[port]));
    endtask

    task write_recall_idle(int slots);
      logic [31:0] data;
      env.set_recall_idle(slots);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.read(group, RECALL_IDLE_OFFSET, data);
        if (data !== 32'(slots & 16'hFFFF))
          tb_error($sformatf("instance %0d RECALL_IDLE reads %h after a write of %0d", group, data, slots));
      end
      recall_idle = slots;
    endtask

    task read_counter(int port, int base, output int value);
      logic [31:0] data;
      env.apb.read(port / NUM_OUTPUTS, base + 4 * (port % NUM_OUTPUTS), data);
      value = data;
    endtask

    task read_share_counts(int port, output int loan, output int take, output int recall);
      read_counter(port, CNT_LOAN_BASE, loan);
      read_counter(port, CNT_TAKE_BASE, take);
      read_counter(port, CNT_RECALL_BASE, recall);
    endtask

    // CNT_LOAN, CNT_TAKE and CNT_RECALL of one output against their range
    task check_share_counts(int port, int loan_low, int loan_high, int take_low, int take_high, int recall_low,
                            int recall_high, string when);
      int loan, take, recall;
      read_share_counts(port, loan, take, recall);
      if (loan < loan_low || loan > loan_high)
        tb_error($sformatf("port %0d CNT_LOAN reads %0d %s, expected %0d to %0d", port, loan, when, loan_low, loan_high));
      if (take < take_low || take > take_high)
        tb_error($sformatf("port %0d CNT_TAKE reads %0d %s, expected %0d to %0d", port, take, when, take_low, take_high));
      if (recall < recall_low || recall > recall_high)
        tb_error($sformatf("port %0d CNT_RECALL reads %0d %s, expected %0d to %0d", port, recall, when, recall_low,
                           recall_high));
      figure($sformatf("port %0d %s: CNT_LOAN %0d, CNT_TAKE %0d, CNT_RECALL %0d", port, when, loan, take, recall));
    endtask

    // Loans less take-backs, which is the growth of the allocations that no
    // grant or apply has taken back, and the recalls
    task check_net_counts(int port, int net_low, int net_high, int recalls, string when);
      int loan, take, recall;
      read_share_counts(port, loan, take, recall);
      if (loan - take < net_low || loan - take > net_high)
        tb_error($sformatf("port %0d CNT_LOAN %0d less CNT_TAKE %0d is %0d %s, expected %0d to %0d", port, loan, take,
                           loan - take, when, net_low, net_high));
      if (recall != recalls)
        tb_error($sformatf("port %0d CNT_RECALL reads %0d %s, expected %0d", port, recall, when, recalls));
      figure($sformatf("port %0d %s: CNT_LOAN %0d, CNT_TAKE %0d, CNT_RECALL %0d", port, when, loan, take, recall));
    endtask

    task check_recalls(int port, int recalls, string when);
      int loan, take, recall;
      read_share_counts(port, loan, take, recall);
      if (recall != recalls)
        tb_error($sformatf("port %0d CNT_RECALL reads %0d %s, expected %0d", port, recall, when, recalls));
    endtask

    // Counts that follow from the departures seen, on every output
    task check_tracked_counts(string when);
      for (int port = 0; port < NUM_PORTS; port++)
        check_share_counts(port, loans[port], loans[port], takes[port], takes[port], 0, 0, when);
    endtask

    // Flow
    function void base_plan(int round_trip);
      set_modes("subport");
      for (int row = 0; row < NUM_INPUTS; row++) set_round_trip(row, round_trip);
      for (int port = 0; port < NUM_PORTS; port++) begin
        plan.uc_limit[port] = XP_DEPTH;
        for (int area = 0; area < NUM_AREAS; area++) plan.eg_limit[port][area] = 128;
      end
    endfunction

    function void set_round_trip(int row, int round_trip);
      env.cfg.header_delay[row] = (round_trip - 2) / 2;
      env.cfg.credit_delay[row] = round_trip - 2 - env.cfg.header_delay[row];
    endfunction

    task bring_up_shared(bit [NUM_PORTS-1:0] sharing, int g, int k, int idle_slots = 0);
      env.reset_chip();
      for (int port = 0; port < NUM_PORTS; port++) begin
        share_shadow[port] = SHARE_RESET;
        share_live[port] = SHARE_RESET;
      end
      recall_idle = 0;
      enable_shared(sharing, g, k, idle_slots);
    endtask

    // After a reset: the plan, SHARE of the listed ports while they are
    // disabled, then the enables and their grants, which leave every
    // allocation at G
    task enable_shared(bit [NUM_PORTS-1:0] sharing, int g, int k, int idle_slots);
      env.regs.wait_init_done();
      env.regs.program_plan(plan);
      for (int port = 0; port < NUM_PORTS; port++) if (sharing[port]) write_share(port, 1, g, k);
      if (idle_slots != 0) write_recall_idle(idle_slots);
      env.regs.set_port_enable(enables);
      env.wait_granted(plan.drain_time[0] + grant_slots);
      for (int port = 0; port < NUM_PORTS; port++) if (sharing[port]) check_share_live(port, "after the enable");
      clear_pins();
      for (int port = 0; port < NUM_PORTS; port++)
        if (live_shares(port)) for (int row = 0; row < NUM_INPUTS; row++) track(port, row);
    endtask

    // A drain time shorter than the plan's, after the grants of the bring-up
    // have gone out under the longer one that a reset needs
    task set_drain_time(int slots);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        env.apb.write(group, REG_DRAIN_TIME, 32'(slots));
        env.cfg.drain_time[group] = slots;
      end
    endtask

    task request_all(int op, int port, int value);
      if (op == DRAIN_MODE) env.drain_request(port / NUM_OUTPUTS, op, port, value);
      else for (int group = 0; group < NUM_GROUPS; group++) env.drain_request(group, op, port, value);
    endtask

    task settle_drains();
      env.wait_drains_idle(4000);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].requeue_dead();
    endtask

    // Recall goes off first and the recalls under way finish, because a
    // domain between its recall's revoke and grant holds no credit
    task end_test();
      if (recall_idle != 0) begin
        write_recall_idle(0);
        env.wait_drains_idle(8000);
      end
      wait_quiet(3000);
      check_rest("at the end");
      env.check_share_counters();
      if (guarantee_breaks > 0)
        tb_error($sformatf("the reference model had an allocation below G at %0d slot ends", guarantee_breaks));
      finish();
    endtask

    // Busy slots of a window against a prediction
    function void expect_busy(int port, int window, real expected, real tolerance, string what);
      real seen = real'(busy_in_window[port]) / window;
      if (seen < expected - tolerance || seen > expected + tolerance)
        tb_error($sformatf("port %0d busy in %0d of %0d slots (%.4f) %s, predicted %.4f within %.4f", port,
                           busy_in_window[port], window, seen, what, expected, tolerance));
      figure($sformatf("port %0d busy in %0d of %0d slots (%.4f) %s, predicted %.4f", port, busy_in_window[port], window,
                       seen, what, expected));
    endfunction

    // A settled domain moves between two allocations, and its credits go
    // round the loop at their mean
    function real settled_share(int low, int high, int round_trip);
      real mean = (low + high) / 2.0;
      return mean >= round_trip ? 1.0 : mean / round_trip;
    endfunction

    // Slots with departures in a row from the given one
    function int busy_run(int port, int first);
      int count = 0;
      while (busy_at[port].exists(first + count)) count++;
      return count;
    endfunction

    task run(string name);
      this.name = name;
      tb_info($sformatf("test %s", name));
      env.drive_idle();
      fork
        env.run();
        watch_pins();
        feed();
      join_none
      case (name)
        "chip_share_lone_flow": test_lone_flow($test$plusargs("sharing_off_only"));
        "chip_share_four_subports": test_four_subports();
        "chip_share_two_inputs": test_two_inputs();
        "chip_share_regrowth": test_regrowth();
        "chip_share_resize_mode_loans": test_resize_mode_loans();
        "chip_share_resync_loans": test_resync_loans();
        "chip_share_recall_drains": test_recall_drains();
        "chip_share_limit_max": test_limit_max();
        "chip_share_case1": test_case1();
        "chip_share_case2": test_case2();
        "chip_share_case3": test_case3();
        "chip_share_case4": test_case4();
        "chip_share_case5": test_case5();
        "chip_share_limit1_rtt64": test_limit1_rtt64();
        "chip_share_mc_shape_mark": test_mc_shape_mark();
        "chip_share_fence_reinit": test_fence_reinit();
        "chip_share_reset_mid": test_reset_mid();
        "chip_share_mode_only": test_mode_only();
        "chip_share_recall_sparse": test_recall_sparse();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    // Lone flow
    // One backlogged flow to one sub-port, round trip 24. Without sharing
    // its area of 8 credits keeps the output busy in 8 of 24 slots. With
    // G = 1 and k = 3 it lends until A = T, near 25, which covers the round
    // trip, so the output is busy in every slot once A has grown.
    task test_lone_flow(bit off_only);
      int row = 9;
      int port = 6;
      int subport = 2;
      int round_trip = 24;
      int window = 1500;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{0, 0, 1, 0};
      int warm;
      base_plan(4);
      set_round_trip(row, round_trip);

      bring_up_shared('0, 1, 0);
      add_flow(row, port, subport);
      run_window(3 * round_trip, window);
      expect_busy(port, window, real'(XP_DEPTH / NUM_SUBPORTS) / round_trip, 0.01, "with sharing off");
      stop_flows();
      wait_quiet(2000);
      expect_credits(row, port, subport, XP_DEPTH / NUM_SUBPORTS, XP_DEPTH / NUM_SUBPORTS, "with sharing off");
      env.model.final_check();
      env.check_counters();
      check_share_counts(port, 0, 0, 0, 0, 0, 0, "with sharing off");
      if (off_only) begin
        finish();
        return;
      end

      flows.delete();
      bring_up_shared(16'(1) << port, 1, 3);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      figure($sformatf("lone domain at U %0d, G 1, k 3 settles at A = %0d to %0d", XP_DEPTH, low[subport], high[subport]));
      // A doubles every round trip from G
      warm = round_trip * (ceil_log2((round_trip + 0) / 1) + 2) + 50;
      add_flow(row, port, subport);
      run_window(warm, window);
      expect_busy(port, window, settled_share(low[subport], high[subport], round_trip), 0.01, "with sharing on");
      stop_flows();
      wait_quiet(2000);
      expect_credits(row, port, subport, low[subport], high[subport], "with sharing on");
      check_tracked_counts("with sharing on");
      end_test();
    endtask

    // Four sub-ports of one input behind one output: every sub-port keeps at
    // least G and gets a quarter of the SP turns
    task test_four_subports();
      int row = 3;
      int port = 10;
      int round_trip = 16;
      int window = 2400;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 1, 1, 1};
      base_plan(4);
      set_round_trip(row, round_trip);
      bring_up_shared(16'(1) << port, 1, 3);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) add_flow(row, port, subport);
      run_window(400, window);
      expect_busy(port, window, 1.0, 0.01, "with four sub-ports sharing");
      for (int subport = 0; subport < NUM_SUBPORTS; subport++) begin
        int served = served_in_window[port][row][subport];
        int share = busy_in_window[port] / NUM_SUBPORTS;
        if (served < share - 2 || served > share + 2)
          tb_error($sformatf("sub-port %0d served %0d of %0d decisions, the SP turns give %0d", subport, served,
                             busy_in_window[port], share));
        figure($sformatf("sub-port %0d served %0d of %0d decisions", subport, served, busy_in_window[port]));
      end
      if (lowest_seen < 1) tb_error($sformatf("an allocation fell to %0d, below G", lowest_seen));
      stop_flows();
      wait_quiet(2000);
      for (int subport = 0; subport < NUM_SUBPORTS; subport++)
        expect_credits(row, port, subport, low[subport] - 1, high[subport] + 1, "after four sub-ports");
      check_tracked_counts("after four sub-ports");
      end_test();
    endtask

    // Two inputs to one sub-port of one output, each crosspoint sharing on
    // its own: each settles alone, so the output is busy and split in halves.
    // Without sharing, 8 credits each at round trip 24 would give 2/3.
    task test_two_inputs();
      int rows[2] = '{4, 13};
      int port = 1;
      int subport = 0;
      int round_trip = 24;
      int window = 2400;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 0, 0, 0};
      base_plan(4);
      foreach (rows[index]) set_round_trip(rows[index], round_trip);
      bring_up_shared(16'(1) << port, 1, 3);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      foreach (rows[index]) add_flow(rows[index], port, subport);
      run_window(400, window);
      expect_busy(port, window, 1.0, 0.01, "with two sharing crosspoints");
      foreach (rows[index]) begin
        int served = served_in_window[port][rows[index]][subport];
        if (served < busy_in_window[port] / 2 - 2 || served > busy_in_window[port] / 2 + 2)
          tb_error($sformatf("input %0d served %0d of %0d decisions, expected half", rows[index], served,
                             busy_in_window[port]));
        figure($sformatf("input %0d served %0d of %0d decisions", rows[index], served, busy_in_window[port]));
      end
      stop_flows();
      wait_quiet(2000);
      foreach (rows[index]) expect_credits(rows[index], port, subport, low[subport], high[subport], "after two inputs");
      check_tracked_counts("after two inputs");
      end_test();
    endtask

    // Traffic moves from sub-port 0 to sub-port 1. The recall of sub-port 0
    // returns its loans and sub-port 1 is at full rate within B.
    task test_regrowth();
      int row = 7;
      int port = 12;
      int round_trip = 24;
      int idle_slots = 64;
      int drain_time = 220;
      int bound = 2 * idle_slots + drain_time + 4 + round_trip * (ceil_log2(round_trip) + 2);
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 0, 0, 0};
      int stopped, full_from = -1;
      base_plan(4);
      set_round_trip(row, round_trip);
      bring_up_shared(16'(1) << port, 1, 3, idle_slots);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      add_flow(row, port, 0);
      env.wait_slots(600);
      stop_flows();
      flows.delete();
      add_flow(row, port, 1);
      untrack(port, row);
      env.wait_slots(2 * round_trip + 10);
      stopped = last_departure[port][row][0];
      for (int waited = 0; waited < bound + 200 && full_from < 0; waited++) begin
        env.wait_slots(1);
        for (int first = stopped + 1; first + round_trip <= env.slot - 2; first++)
          if (busy_run(port, first) >= round_trip) begin
            full_from = first;
            break;
          end
      end
      if (full_from < 0 || full_from - stopped > bound)
        tb_error($sformatf("sub-port 1 not at full rate within %0d slots of the last departure of sub-port 0 (slot %0d), full from %0d",
                           bound, stopped, full_from));
      figure($sformatf("sub-port 1 at full rate %0d slots after the last departure of sub-port 0, bound B = %0d",
                       full_from - stopped, bound));
      // recall off before sub-port 1 stops, so that it keeps its loans
      env.wait_slots(300);
      write_recall_idle(0);
      stop_flows();
      wait_quiet(2000);
      expect_credits(row, port, 0, 1, 1, "after its recall");
      expect_credits(row, port, 1, low[0], high[0], "after regrowth");
      check_net_counts(port, 2 * (low[0] - 1), 2 * (high[0] - 1), 1, "after regrowth");
      end_test();
    endtask

    // Review row 45: a resize and mode changes that move G with loans out.
    // Every apply sets the allocations to G under the new settings, so
    // with no cell sent after the grants every domain holds G.
    task test_resize_mode_loans();
      int row = 5;
      int port = 9;
      int group = port / NUM_OUTPUTS;
      int guarantees[3];
      base_plan(4);
      bring_up_shared(16'(1) << port, 2, 3);
      add_flow(row, port, 0);
      add_flow(row, port, 1);

      // resize of the row in the instance of the output: U from 32 to 16
      env.wait_slots(300);
      untrack(port, row);
      env.drain_request(group, DRAIN_RESIZE, row, 16);
      stop_flows();
      settle_drains();
      wait_quiet(1000);
      guarantees[0] = guarantee_of(2, 16, XP_DEPTH);
      expect_crosspoint(row, port, guarantees[0], "after the resize with loans out");

      // G up from 2 to 4 (the quarter of U = 16) by a mode change of SHARE alone
      start_flows();
      env.wait_slots(300);
      write_share(port, 1, 4, 3);
      check_share_live(port, "before the mode change");
      env.drain_request(group, DRAIN_MODE, port, 1);
      stop_flows();
      settle_drains();
      share_live[port] = share_shadow[port];
      track_again(port);
      check_share_live(port, "after the mode change that raised G");
      wait_quiet(1000);
      guarantees[1] = guarantee_of(4, 16, XP_DEPTH);
      expect_crosspoint(row, port, guarantees[1], "after G went up");

      // G = 4 leaves no free pool at U = 16, so G goes to 3 for loans, and
      // then down to 1 with the loans out
      write_share(port, 1, 3, 1);
      env.drain_request(group, DRAIN_MODE, port, 1);
      settle_drains();
      share_live[port] = share_shadow[port];
      track_again(port);
      start_flows();
      env.wait_slots(300);
      write_share(port, 1, 1, 0);
      env.drain_request(group, DRAIN_MODE, port, 1);
      stop_flows();
      settle_drains();
      share_live[port] = share_shadow[port];
      track_again(port);
      check_share_live(port, "after the mode change that lowered G");
      wait_quiet(1000);
      guarantees[2] = guarantee_of(1, 16, XP_DEPTH);
      expect_crosspoint(row, port, guarantees[2], "after G went down with loans out");
      end_test();
    endtask

    // Review row 46: a resync of a row whose domain holds loans, with
    // departures in its grant slot and the slot after. The egress of the
    // sub-port is held, so that the crosspoint fills to its allocation, and
    // let go just before slot A, so that the domain departs in every slot
    // of the row's grants, A + 1 to A + 16, and the slot after them.
    task test_resync_loans();
      int row = 2;
      int port = 14;
      int group = port / NUM_OUTPUTS;
      int subport = 1;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{0, 1, 0, 0};
      int drain_time = 60;
      int started_before;
      int first_slot, apply_slot;
      int grants = NUM_OUTPUTS * NUM_SUBPORTS;
      base_plan(4);
      plan.eg_limit[port][subport] = 8;
      bring_up_shared(16'(1) << port, 1, 3);
      set_drain_time(drain_time);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      add_flow(row, port, subport);
      env.wait_slots(400);
      untrack(port, row);
      env.cfg.drain_ppm[port][subport] = 0;
      env.wait_slots(200);
      started_before = env.model.drains[group].started;
      env.ingress[row].inject("bad_crc", port, subport);
      for (int waited = 0; waited < 20 && env.model.drains[group].started == started_before; waited++) env.wait_slots(1);
      if (env.model.drains[group].started == started_before) begin
        tb_error("the resync after the header CRC error did not start");
        end_test();
        return;
      end
      first_slot = env.model.drains[group].busy_from[env.model.drains[group].busy_from.size() - 1];
      apply_slot = first_slot + drain_time;
      while (env.slot < apply_slot - 4) env.wait_slots(1);
      env.cfg.drain_ppm[port][subport] = 1000000;
      while (env.slot < apply_slot + grants + 6) env.wait_slots(1);
      for (int slot = apply_slot + 1; slot <= apply_slot + grants + 1; slot++)
        if (!busy_at[port].exists(slot))
          tb_error($sformatf("no departure of the resynced domain in slot %0d, within the grants of slots %0d to %0d",
                             slot, apply_slot + 1, apply_slot + grants));
      figure($sformatf("resync from slot %0d, apply in slot %0d, departures in every slot from %0d to %0d", first_slot,
                       apply_slot, apply_slot + 1, apply_slot + grants + 1));
      settle_drains();
      env.wait_slots(600);
      stop_flows();
      wait_quiet(2000);
      expect_credits(row, port, subport, low[subport], high[subport], "after the resync with loans out");
      end_test();
    endtask

    // Review row 47: disable, enable and mode change of an output with
    // recall on and RECALL_IDLE below DRAIN_TIME. No recall starts in any
    // of them and no disabled domain is granted.
    task test_recall_drains();
      int row = 11;
      int port = 2;
      int idle_slots = 16;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 0, 0, 0};
      base_plan(4);
      bring_up_shared(16'(1) << port, 1, 3, idle_slots);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      add_flow(row, port, 0);
      add_flow(row, port, 1);

      // disable while backlogged
      env.wait_slots(300);
      untrack(port, row);
      request_all(DRAIN_ENABLE, port, 0);
      stop_flows();
      settle_drains();
      env.wait_slots(4 * idle_slots + plan.drain_time[0]);
      expect_crosspoint(row, port, 0, "with its output disabled");
      check_recalls(port, 0, "after the disable");

      // enable: every domain at G, and none marked
      request_all(DRAIN_ENABLE, port, 1);
      settle_drains();
      env.wait_granted(plan.drain_time[0] + grant_slots);
      env.wait_slots(4 * idle_slots);
      expect_crosspoint(row, port, 1, "after the enable");

      // to port mode while backlogged, then back with nothing queued
      start_flows();
      env.wait_slots(300);
      env.drain_request(port / NUM_OUTPUTS, DRAIN_MODE, port, 0);
      stop_flows();
      settle_drains();
      wait_quiet(1000);
      env.wait_slots(4 * idle_slots);
      expect_credits(row, port, 0, XP_DEPTH, XP_DEPTH, "in port mode");
      env.drain_request(port / NUM_OUTPUTS, DRAIN_MODE, port, 1);
      settle_drains();
      env.wait_granted(plan.drain_time[0] + grant_slots);
      env.wait_slots(4 * idle_slots);
      check_recalls(port, 0, "after the mode changes");

      // a flow that stops is recalled once
      flows.delete();
      add_flow(row, port, 0);
      env.wait_slots(400);
      stop_flows();
      env.wait_slots(3 * idle_slots + plan.drain_time[0] + 40);
      wait_quiet(1000);
      expect_credits(row, port, 0, 1, 1, "after the recall");
      check_recalls(port, 1, "after the recall");
      end_test();
    endtask

    // Review row 48: port mode at the largest limit the area allows. At
    // the chip-test size the area is 32, so UC_LIMIT 128 gives a limit of
    // 32. A sub-port output beside it shares with UC_LIMIT 128.
    task test_limit_max();
      int row_port = 6;
      int row_share = 8;
      int port_mode = 3;
      int port_share = 13;
      int round_trip = 32;
      int window = 2000;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 0, 0, 0};
      logic [31:0] data;
      base_plan(4);
      plan.subport_mode[port_mode] = 0;
      plan.uc_limit[port_mode] = 128;
      plan.uc_limit[port_share] = 128;
      set_round_trip(row_port, round_trip);
      set_round_trip(row_share, round_trip);
      bring_up_shared((16'(1) << port_mode) | (16'(1) << port_share), 2, 3);
      env.apb.read(port_mode / NUM_OUTPUTS, REG_UC_LIMIT + 4 * (port_mode % NUM_OUTPUTS), data);
      if (data !== 32'd128) tb_error($sformatf("UC_LIMIT of port %0d reads %0d, expected 128", port_mode, data));
      settle_range(XP_DEPTH, guarantee_of(2, XP_DEPTH, 128), 128, 3, active, low, high);
      add_flow(row_port, port_mode, 0);
      add_flow(row_share, port_share, 0);
      run_window(400, window);
      expect_busy(port_mode, window, 1.0, 0.01, "in port mode at UC_LIMIT 128");
      expect_busy(port_share, window, settled_share(low[0], high[0], round_trip), 0.01, "sharing at UC_LIMIT 128");
      stop_flows();
      wait_quiet(2000);
      expect_credits(row_port, port_mode, 0, XP_DEPTH, XP_DEPTH, "in port mode at UC_LIMIT 128");
      expect_credits(row_share, port_share, 0, low[0], high[0], "sharing at UC_LIMIT 128");
      check_tracked_counts("at UC_LIMIT 128");
      end_test();
    endtask

    // Model case share_1: a resize applies while domains hold loans and
    // cells of one depart in the drain's wait
    task test_case1();
      int row = 1;
      int port = 5;
      int group = port / NUM_OUTPUTS;
      base_plan(4);
      bring_up_shared(16'(1) << port, 1, 1);
      add_flow(row, port, 0);
      add_flow(row, port, 1);
      env.wait_slots(200);
      untrack(port, row);
      env.drain_request(group, DRAIN_RESIZE, row, 8);
      env.wait_slots(2);
      stop_flows();
      settle_drains();
      wait_quiet(1000);
      expect_crosspoint(row, port, 1, "after the resize apply");
      track(port, row);
      start_flows();
      env.wait_slots(300);
      stop_flows();
      end_test();
    endtask

    // Model case share_2: a disabled port keeps no loans through a direct
    // resize of its input, and its enable grants G
    task test_case2();
      int port = 7;
      int row = port;
      int group = port / NUM_OUTPUTS;
      base_plan(4);
      bring_up_shared(16'(1) << port, 2, 3);
      add_flow(row, port, 0);
      add_flow(row, port, 1);
      env.wait_slots(200);
      untrack(port, row);
      request_all(DRAIN_ENABLE, port, 0);
      stop_flows();
      settle_drains();
      env.apb.write(group, REG_MC_AREA + 4 * row, 32'd12);
      env.cfg.mc_area[group][row] = 12;
      request_all(DRAIN_ENABLE, port, 1);
      settle_drains();
      env.wait_granted(plan.drain_time[0] + grant_slots);
      wait_quiet(1000);
      expect_crosspoint(row, port, guarantee_of(2, XP_DEPTH - 12, XP_DEPTH), "after the direct resize and the enable");
      track(port, row);
      start_flows();
      env.wait_slots(300);
      stop_flows();
      end_test();
    endtask

    // Model case share_3: a resync grant while the domain's last departure
    // left its take-back flag, with a cell still queued
    task test_case3();
      int row = 0;
      int port = 11;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 0, 0, 0};
      int drain_time = 60;
      base_plan(4);
      plan.eg_limit[port][0] = 8;
      bring_up_shared(16'(1) << port, 1, 3);
      set_drain_time(drain_time);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      add_flow(row, port, 0);
      env.wait_slots(300);
      untrack(port, row);
      env.cfg.drain_ppm[port][0] = 0;
      env.wait_slots(150);
      env.ingress[row].inject("bad_crc", port, 1);
      // a few cells leave in the wait, the rest stay queued through the grant
      env.cfg.drain_ppm[port][0] = 20000;
      env.wait_slots(drain_time + 30);
      env.cfg.drain_ppm[port][0] = 1000000;
      settle_drains();
      env.wait_slots(500);
      stop_flows();
      wait_quiet(2000);
      expect_credits(row, port, 0, low[0], high[0], "after the resync grant");
      end_test();
    endtask

    // Model case share_4: the take-back flag after a resize apply. The row
    // starts with a multicast area written while disabled, then a resize
    // back to 0 applies while the domain's last departure lent.
    task test_case4();
      int row = 10;
      int port = 4;
      int group = port / NUM_OUTPUTS;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 0, 0, 0};
      base_plan(4);
      plan.mc_area[group][row] = 16;
      bring_up_shared(16'(1) << port, 1, 3);
      add_flow(row, port, 0);
      env.wait_slots(300);
      untrack(port, row);
      env.drain_request(group, DRAIN_RESIZE, row, 0);
      stop_flows();
      settle_drains();
      wait_quiet(1000);
      expect_crosspoint(row, port, 1, "after the resize back to 0");
      track(port, row);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      start_flows();
      env.wait_slots(400);
      stop_flows();
      wait_quiet(2000);
      expect_credits(row, port, 0, low[0], high[0], "after sending again");
      check_recalls(port, 0, "after the resize");
      end_test();
    endtask

    // Model case share_5: a recall look meets a disable. One cell on each
    // of two sub-ports is sent just before the disable's revoke and lends.
    task test_case5();
      int row = 12;
      int port = 8;
      int idle_slots = 8;
      base_plan(4);
      bring_up_shared(16'(1) << port, 1, 1, idle_slots);
      env.drain_request(port / NUM_OUTPUTS, DRAIN_ENABLE, port, 0);
      env.ingress[row].enqueue_unicast(port, 0, 0);
      env.ingress[row].enqueue_unicast(port, 1, 0);
      for (int group = 0; group < NUM_GROUPS; group++)
        if (group != port / NUM_OUTPUTS) env.drain_request(group, DRAIN_ENABLE, port, 0);
      env.wait_slots(20);
      if (departures[port][row][0] != 1 || departures[port][row][1] != 1)
        tb_error($sformatf("the two cells departed %0d and %0d times in the drain's wait", departures[port][row][0],
                           departures[port][row][1]));
      settle_drains();
      env.wait_slots(4 * idle_slots + plan.drain_time[0] + 20);
      expect_crosspoint(row, port, 0, "with the output disabled");
      check_share_counts(port, 2, 2, 0, 0, 0, 0, "after the disable");
      end_test();
    endtask

    // Credit limit 1, round trip 64, sharing on: G and A are both 1, so no
    // departure lends or takes, and a domain with cells waits at most the
    // round trip, one refresh turn and one turn of the input's changed
    // domains for its credit
    task test_limit1_rtt64();
      int round_trip = 64;
      int bound = round_trip + 2;
      int waiting[NUM_INPUTS];
      int longest = 0;
      int sent_before[NUM_INPUTS];
      base_plan(round_trip);
      set_permutation();
      for (int port = 0; port < NUM_PORTS; port++) plan.uc_limit[port] = 1;
      bring_up_shared('1, 8, 3);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        add_flow(row, env.ingress[row].dest_port, env.ingress[row].dest_subport);
        waiting[row] = 0;
        sent_before[row] = env.ingress[row].sent;
      end
      for (int slot = 0; slot < 2500; slot++) begin
        env.wait_phase(SLOT_CYCLES - 1);
        for (int row = 0; row < NUM_INPUTS; row++) begin
          if (env.ingress[row].sent != sent_before[row] || env.ingress[row].queued == 0) waiting[row] = 0;
          else waiting[row]++;
          sent_before[row] = env.ingress[row].sent;
          if (waiting[row] > longest) longest = waiting[row];
          if (waiting[row] == bound + 1)
            tb_error($sformatf("input %0d waited %0d slots for a credit with cells queued", row, waiting[row]));
        end
      end
      figure($sformatf("longest wait for a credit %0d slots, bound %0d", longest, bound));
      stop_flows();
      for (int port = 0; port < NUM_PORTS; port++)
        if (env.model.delivered_port[port] < 2500 / round_trip - 2)
          tb_error($sformatf("port %0d delivered %0d cells in 2,500 slots", port, env.model.delivered_port[port]));
      wait_quiet(2000);
      check_tracked_counts("at limit 1");
      end_test();
    endtask

    // Sharing beside multicast, shaping and marking, with random traffic
    task test_mc_shape_mark();
      base_plan(4);
      set_delays(2, 24);
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int row = 0; row < NUM_INPUTS; row++) begin
          plan.mc_area[group][row] = 8;
          plan.mc_limit[group][row] = 8;
        end
      bring_up_shared('1, 2, 2);
      for (int port = 0; port < NUM_PORTS; port += 3) env.shape_regs.set(port, PORT_BUCKET, 1, 49152, 4);
      for (int port = 1; port < NUM_PORTS; port += 4) env.shape_regs.set(port, 1 + port % NUM_SUBPORTS, 1, 16384, 2);
      for (int port = 0; port < NUM_PORTS; port++)
        env.mark_regs.write(port, {8'd4, 8'd4, 8'd2, 8'hFF});
      env.shape_regs.commit();
      set_sources(SOURCE_UNIFORM, 700000, 0, 3);
      for (int row = 0; row < NUM_INPUTS; row++) env.ingress[row].multicast_ppm = 200000;
      untrack_all();
      traffic(2500);
      wait_quiet(3000);
      for (int port = 0; port < NUM_PORTS; port++) check_recalls(port, 0, "after mixed traffic with recall off");
      end_test();
    endtask

    // A double error fences a sharing crosspoint with loans out, and a
    // resync of its output reinitializes it through the drain
    task test_fence_reinit();
      int port = 6;
      int row = 9;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{1, 0, 0, 0};
      rdg_bank_fence fence;
      int lost;
      base_plan(4);
      plan.eg_limit[port][0] = 2;
      bring_up_shared(16'(1) << port, 1, 3);
      settle_range(XP_DEPTH, 1, XP_DEPTH, 3, active, low, high);
      add_flow(row, port, 0);
      env.wait_slots(300);
      untrack(port, row);
      stop_flows();
      env.cfg.drain_ppm[port][0] = 0;
      env.wait_slots(60);

      fence = new(env, port, row);
      fence.inject(0, 1);
      fence.recover(4000, lost);
      figure($sformatf("%0d cells lost with the fenced crosspoints", lost));
      wait_quiet(1000);
      expect_crosspoint(row, port, 1, "after the reinit");

      track(port, row);
      start_flows();
      env.wait_slots(400);
      stop_flows();
      wait_quiet(2000);
      expect_credits(row, port, 0, low[0], high[0], "after the reinit and new traffic");
      end_test();
    endtask

    // Recalls under sparse traffic on every sharing domain. Departures lend,
    // the domains go idle between their cells and the looks mark them, so
    // the sequencers recall one domain after another. Now and then a cell of
    // the offered domain arrives in the slot before its recall would start,
    // and that recall is dropped by its check. Every recall, drop and count
    // is the reference model's.
    task test_recall_sparse();
      base_plan(4);
      bring_up_shared('1, 1, 3, 6);
      set_drain_time(16);
      untrack_all();
      set_sources(SOURCE_UNIFORM, 500000, 0, 1);
      env.sources_on = 1;
      env.wait_slots(5000);
      env.sources_on = 0;
      if (env.recalls_granted() == 0) tb_error("no recall granted under sparse traffic");
      if (env.recalls_dropped() == 0) tb_error("no recall dropped by its check under sparse traffic");
      figure($sformatf("%0d recalls granted and %0d dropped by their check", env.recalls_granted(),
                       env.recalls_dropped()));
      end_test();
    endtask

    // Reset in mid-traffic with loans out, and APB in the first clock after it
    task test_reset_mid();
      logic [31:0] data;
      bit error;
      base_plan(4);
      set_delays(2, 24);
      bring_up_shared('1, 1, 3, 32);
      untrack_all();
      set_sources(SOURCE_UNIFORM, 800000, 0, 1);
      env.sources_on = 1;
      env.wait_slots(500);

      @(posedge env.vif.clk);
      env.reset_assert_cycle = env.cycle + 1 + rng.below(SLOT_CYCLES);
      env.reset_release_cycle = env.reset_assert_cycle + rng.range(1, 20);
      env.sources_on = 0;
      do @(posedge env.vif.clk); while (env.cycle != env.reset_release_cycle - 1);
      env.apb.access(0, 1, SHARE_LIVE_BASE + 4, 0, 0, data, error);
      if (data !== SHARE_RESET || error)
        tb_error($sformatf("SHARE_LIVE read in the first clock after reset gave %h, error %0d", data, error));
      env.apb.access(1, 2, SHARE_BASE + 8, {14'd0, 2'd2, 2'd0, 6'd3, 7'd0, 1'b1}, 4'hF, data, error);
      if (error) tb_error("SHARE write just after reset gave pslverr");
      env.apb.read(2, SHARE_BASE + 8, data);
      if (data !== share_word(1, 3, 2)) tb_error($sformatf("SHARE written just after reset reads %h", data));
      env.apb.read(2, RECALL_IDLE_OFFSET, data);
      if (data !== 0) tb_error($sformatf("RECALL_IDLE reads %h after reset", data));
      for (int port = 0; port < NUM_PORTS; port++) begin
        int loan, take, recall;
        read_counter(port, CNT_LOAN_BASE, loan);
        read_counter(port, CNT_TAKE_BASE, take);
        read_counter(port, CNT_RECALL_BASE, recall);
        if (loan != 0 || take != 0 || recall != 0)
          tb_error($sformatf("port %0d sharing counters %0d, %0d, %0d after reset", port, loan, take, recall));
      end
      // the reset left every allocation at 1, SHARE_LIVE at its reset value
      // and recall off
      for (int port = 0; port < NUM_PORTS; port++) begin
        share_shadow[port] = SHARE_RESET;
        share_live[port] = SHARE_RESET;
      end
      recall_idle = 0;
      share_shadow[8 + 2] = share_word(1, 3, 2);
      share_live[8 + 2] = share_word(1, 3, 2);
      check_share_live(10, "after a write while disabled just after reset");

      enable_shared('1, 1, 3, 32);
      untrack_all();
      traffic(1000);
      wait_quiet(3000);
      end_test();
    endtask

    // A mode change that changes only SHARE runs a full drain of the column
    // and grants G. One that changes nothing completes with no revoke, so
    // the domain keeps its allocation.
    task test_mode_only();
      int row = 14;
      int port = 0;
      int group = port / NUM_OUTPUTS;
      int low[NUM_SUBPORTS], high[NUM_SUBPORTS];
      bit active[NUM_SUBPORTS] = '{0, 0, 0, 1};
      int held;
      base_plan(4);
      bring_up_shared('0, 1, 0);
      add_flow(row, port, 3);
      env.wait_slots(200);
      stop_flows();
      wait_quiet(1000);
      expect_credits(row, port, 3, XP_DEPTH / NUM_SUBPORTS, XP_DEPTH / NUM_SUBPORTS, "with sharing off");

      write_share(port, 1, 2, 3);
      check_share_live(port, "after SHARE was written on an enabled output");
      env.drain_request(group, DRAIN_MODE, port, 1);
      settle_drains();
      share_live[port] = share_shadow[port];
      check_share_live(port, "after the mode change of SHARE alone");
      wait_quiet(1000);
      expect_crosspoint(row, port, 2, "after the mode change of SHARE alone");

      track(port, row);
      settle_range(XP_DEPTH, 2, XP_DEPTH, 3, active, low, high);
      start_flows();
      env.wait_slots(400);
      stop_flows();
      wait_quiet(1000);
      expect_credits(row, port, 3, low[3], high[3], "sharing after the mode change");
      held = credits(row, port, 3);

      env.drain_request(group, DRAIN_MODE, port, 1);
      settle_drains();
      env.wait_slots(40);
      expect_credits(row, port, 3, held, held, "after a mode change that changes nothing");
      check_share_live(port, "after a mode change that changes nothing");
      check_tracked_counts("after the mode changes");
      end_test();
    endtask
  endclass

  function automatic bit owns(string name);
    return name.len() > 11 && name.substr(0, 10) == "chip_share_";
  endfunction

  task automatic run_test(virtual rdg_chip_if vif, longint unsigned seed, string name);
    rdg_share_test test = new(vif, seed);
    test.run(name);
  endtask
endpackage
