// Egress fabric interface of one output port

typedef struct {
  int due;
  rdg_cell item;
  int area;
} egress_entry_t;

typedef struct {
  int due;
  logic [15:0] word;
} field_entry_t;

class rdg_egress_model;
  int port;
  rdg_cfg cfg;
  rdg_rand rng;

  int buffer[NUM_AREAS][$];
  int freed_total[NUM_AREAS];
  int reported_total[NUM_AREAS];
  int next_area;
  int refresh_offset;
  bit stalled;

  egress_entry_t cell_line[$];
  field_entry_t field_line[$];
  logic [15:0] last_field;

  // deliberate faults on the next fields
  int bad_check_pending;
  int bad_area_pending;
  int overflow_pending;

  int unsigned received;
  int unsigned headers_dropped;
  int unsigned marks_received;

  function new(int port, rdg_cfg cfg, longint unsigned seed);
    egress_field_t idle;
    idle.area = '0;
    idle.total = '0;
    idle.empty = 1'b1;
    idle.check = '0;
    last_field = seal_field(idle);
    this.port = port;
    this.cfg = cfg;
    rng = new(seed);
    refresh_offset = rng.below(1024);
  endfunction

  // A departing item travels on the egress header link, which is the credit
  // path of the input with the same number
  function void receive_cell(int slot, rdg_cell item, int area);
    egress_entry_t entry;
    entry.due = slot + cfg.credit_delay[port];
    entry.item = item;
    entry.area = area;
    cell_line.push_back(entry);
  endfunction

  // The line card drops an egress header whose CRC over bits 32:8 is wrong,
  // and the core never sends one, so each drop is an error of the run
  function bit take_header(int slot, logic [32:0] word, bit cell_valid);
    egress_header_t header = word;
    if (!egress_crc_good(word)) begin
      headers_dropped++;
      tb_error($sformatf("egress port %0d dropped header %h with a bad CRC (%h expected)", port, word,
                         egress_crc_of(word[32:8])));
      return 0;
    end
    if (cell_valid && header.mark) marks_received++;
    return 1;
  endfunction

  function void step(int slot);
    while (cell_line.size() > 0 && cell_line[0].due <= slot) begin
      egress_entry_t entry = cell_line.pop_front();
      buffer[entry.area].push_back(entry.item.id);
      received++;
      if (buffer[entry.area].size() > cfg.eg_limit[port][entry.area])
        tb_error($sformatf("egress port %0d area %0d holds %0d cells over its limit %0d",
                           port, entry.area, buffer[entry.area].size(), cfg.eg_limit[port][entry.area]));
    end
    if (stalled) return;
    for (int area = 0; area < NUM_AREAS; area++) begin
      if (buffer[area].size() > 0 && rng.chance(cfg.drain_ppm[port][area])) begin
        void'(buffer[area].pop_front());
        freed_total[area] = mod256(freed_total[area] + 1);
      end
    end
  endfunction

  // Report of this slot: changed areas first, in round robin, and a refresh
  // turn once in 1,024 slots
  function void make_field(int slot);
    egress_field_t field;
    field_entry_t entry;
    int area = -1;
    bit refresh_turn = (slot % 1024) == refresh_offset;
    if (!refresh_turn) begin
      for (int step_index = 0; step_index < NUM_AREAS; step_index++) begin
        int candidate = (next_area + step_index) % NUM_AREAS;
        if (freed_total[candidate] != reported_total[candidate]) begin
          area = candidate;
          break;
        end
      end
    end
    if (area < 0) area = next_area;
    next_area = (area + 1) % NUM_AREAS;
    reported_total[area] = freed_total[area];
    field.area = AREA_W'(area);
    field.total = TOTAL_W'(freed_total[area]);
    field.empty = buffer[area].size() == 0 && !area_inbound(area);
    field.check = '0;
    field = seal_field(field);
    // A spoiled field loses its report, so the area is marked to go again
    if (bad_area_pending > 0) begin
      bad_area_pending--;
      field.area = AREA_W'(5 + rng.below(3));
      field = seal_field(field);
      reported_total[area] = -1;
    end else if (bad_check_pending > 0) begin
      bad_check_pending--;
      field.check ^= 4'h1 << rng.below(4);
      reported_total[area] = -1;
    end else if (overflow_pending > 0 && field.empty) begin
      // One more freed cell than were sent, reported only while the area is
      // empty, so that the next true report is back at the sent count
      overflow_pending--;
      field.total = TOTAL_W'(freed_total[area] + 1);
      field = seal_field(field);
      reported_total[area] = -1;
    end
    entry.due = slot + cfg.header_delay[port];
    entry.word = field;
    field_line.push_back(entry);
  endfunction

  // A faulty interface that reports more freed locations than it was sent
  function void over_report(int area, int extra);
    freed_total[area] = mod256(freed_total[area] + extra);
  endfunction

  // An area counts as empty only when no item is on its way to it either
  function bit area_inbound(int area);
    foreach (cell_line[position]) if (cell_line[position].area == area) return 1;
    return 0;
  endfunction

  // The field on the header channel in this slot. Where none is due (at the
  // start, or after a slot cut short) the last one goes again, which moves no
  // total.
  function logic [15:0] field_at(int slot);
    while (field_line.size() > 0 && field_line[0].due < slot) void'(field_line.pop_front());
    if (field_line.size() > 0 && field_line[0].due == slot) last_field = field_line.pop_front().word;
    return last_field;
  endfunction

  function int held();
    int count = cell_line.size();
    for (int area = 0; area < NUM_AREAS; area++) count += buffer[area].size();
    return count;
  endfunction
endclass
