// Plane switch-over: left bits per input, drained bits per output and the
// PLANE_DRAINED interrupt of each instance, slot by slot, with the register
// values they give clock by clock. A bit the model cannot tell (a header in
// the clocks where INIT_DONE may still be low, an enable write on its way,
// a crosspoint that a double error may have fenced) is carried as unknown
// and left unchecked until a later slot decides it.

typedef struct {
  int cycle;
  logic [63:0] value;
  logic [63:0] unknown;
} plane_event_t;

typedef struct {
  int group;
  int offset;
  int cycle;
  logic [31:0] data;
} plane_read_t;

localparam int REG_PLANE_LEFT_LO = 'h060;
localparam int REG_PLANE_LEFT_HI = 'h064;
localparam int REG_PLANE_DRAINED = 'h068;
localparam int IRQ_PLANE_DRAINED = 10;

class rdg_plane_model;
  rdg_coverage coverage;

  // PLANE_DRAINED and IRQ_STATUS.PLANE_DRAINED change this many clocks after
  // the phase 7 clock of the slot evaluated
  int drained_offset = 1;
  int irq_offset = 1;

  // state after the last slot taken
  bit [NUM_INPUTS-1:0] left[NUM_GROUPS];
  bit [NUM_INPUTS-1:0] left_unknown[NUM_GROUPS];
  bit [NUM_OUTPUTS-1:0] drained[NUM_GROUPS];
  bit [NUM_OUTPUTS-1:0] drained_unknown[NUM_GROUPS];

  // drained bits of the slot just evaluated, for its egress headers
  bit [NUM_OUTPUTS-1:0] header_drained[NUM_GROUPS];
  bit [NUM_OUTPUTS-1:0] header_unknown[NUM_GROUPS];
  bit header_valid[NUM_GROUPS];

  // enable writes on their way: the masks before and being written, either
  // of which may apply until a slot
  bit enable_writing;
  bit [NUM_PORTS-1:0] enable_target;
  bit [NUM_PORTS-1:0] enable_old[NUM_GROUPS];
  int enable_doubt_until = -1;

  // the last slot with a waiting clock before its phase 0
  int stretch_slot = -1;

  // values by the clock from which the registers show them: left bits,
  // drained bits and the status bit
  localparam int LEFT_EVENTS = 0;
  localparam int DRAINED_EVENTS = 1;
  localparam int IRQ_EVENTS = 2;
  localparam int NO_EVENT = -(1 << 30);
  plane_event_t events[3][NUM_GROUPS][$];
  plane_read_t reads[$];
  int reset_cycle = -1;

  // tallies
  int unsigned headers_checked;
  int unsigned headers_unchecked;
  int unsigned drained_headers;
  int unsigned reads_checked;
  int unsigned bits_unchecked;
  int unsigned rises[NUM_GROUPS];
  int unsigned left_sets;
  int unsigned left_clears;
  int wrong;

  function new(rdg_coverage coverage);
    this.coverage = coverage;
    reset(-1);
  endfunction

  // Reset: left bits clear, drained bits set, status clear
  function void reset(int cycle);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (cycle >= 0 && left[group] != '0) coverage.plane_event(PLANE_RESET_WITH_LEFT);
      left[group] = '0;
      left_unknown[group] = '0;
      drained[group] = '1;
      drained_unknown[group] = '0;
      header_valid[group] = 0;
      for (int stream = 0; stream < 3; stream++) events[stream][group].delete();
      push(LEFT_EVENTS, group, cycle, 0, 0);
      push(DRAINED_EVENTS, group, cycle, 64'(drained[group]), 0);
      push(IRQ_EVENTS, group, cycle, 0, 0);
    end
    enable_writing = 0;
    enable_doubt_until = -1;
    reset_cycle = cycle;
  endfunction

  // Events in cycle order; a later entry of the same cycle wins
  function void push(int stream, int group, int cycle, logic [63:0] value, logic [63:0] unknown);
    plane_event_t entry = '{cycle, value, unknown};
    int position = events[stream][group].size();
    while (position > 0 && events[stream][group][position - 1].cycle > cycle) position--;
    events[stream][group].insert(position, entry);
    // older entries are no longer read
    while (events[stream][group].size() > 64) void'(events[stream][group].pop_front());
  endfunction

  function plane_event_t value_at(int stream, int group, int cycle);
    plane_event_t found = '{NO_EVENT, '0, '1};
    for (int position = 0; position < events[stream][group].size(); position++)
      if (events[stream][group][position].cycle <= cycle) found = events[stream][group][position];
    return found;
  endfunction

  // Header rules
  static function bit is_marker(bit valid, logic [31:0] word);
    cell_header_t header = word;
    return valid && header_crc_good(word) && header.cell_type == CELL_UNICAST && header.bitmap == '0;
  endfunction

  // Left bits after the headers of slot u. Class 0 ignores the headers,
  // class 1 takes them, and class 2 may do either.
  function void take_headers(int group, int u, int header_class, bit valids[NUM_INPUTS], logic [31:0] words[NUM_INPUTS],
                             bit [NUM_INPUTS-1:0] enables, int phase7_cycle);
    bit [NUM_INPUTS-1:0] left_before = left[group];
    bit [NUM_INPUTS-1:0] unknown_before = left_unknown[group];
    for (int row = 0; row < NUM_INPUTS; row++) begin
      cell_header_t header = words[row];
      bit valid = valids[row];
      bit marker = is_marker(valid, words[row]);
      bit crc_error = valid && !header_crc_good(words[row]);
      bit next = marker;
      if (header_class == 0) begin
        if (marker) coverage.plane_event(PLANE_LEFT_HELD_IGNORED);
        continue;
      end
      if (crc_error) begin
        if (left[group][row] && !left_unknown[group][row]) coverage.plane_event(PLANE_LEFT_HELD_CRC);
        continue;
      end
      if (header_class == 2) begin
        if (left_unknown[group][row] || left[group][row] != next) left_unknown[group][row] = 1;
        continue;
      end
      if (!left_unknown[group][row] && left[group][row] != next) begin
        if (next) begin
          left_sets++;
          coverage.plane_event(enables[row] ? PLANE_LEFT_SET_MARKER : PLANE_LEFT_SET_DISABLED);
        end else begin
          left_clears++;
          if (!valid) coverage.plane_event(PLANE_LEFT_CLEAR_IDLE);
          else if (header.cell_type == CELL_MULTICAST) coverage.plane_event(PLANE_LEFT_CLEAR_MULTICAST);
          else if (int'(header.group) != group) coverage.plane_event(PLANE_LEFT_CLEAR_OTHER_GROUP);
          else coverage.plane_event(PLANE_LEFT_CLEAR_CELL);
        end
      end
      left[group][row] = next;
      left_unknown[group][row] = 0;
    end
    if (left[group] != left_before || left_unknown[group] != unknown_before)
      push(LEFT_EVENTS, group, phase7_cycle, 64'(left[group]), 64'(left_unknown[group]));
  endfunction

  // AND of the drained bits of an instance: 1, 0, or -1 unknown
  function int and_of(int group);
    if ((drained[group] | drained_unknown[group]) != '1) return 0;
    return drained_unknown[group] != '0 ? -1 : 1;
  endfunction

  function void start_slot();
    for (int group = 0; group < NUM_GROUPS; group++) header_valid[group] = 0;
  endfunction

  // AND of the left bits of the inputs enabled in a mask: 1, 0, or -1 unknown
  function int left_and(int group, bit [NUM_INPUTS-1:0] mask);
    bit unknown = 0;
    for (int row = 0; row < NUM_INPUTS; row++) begin
      if (!mask[row]) continue;
      if (left_unknown[group][row]) unknown = 1;
      else if (!left[group][row]) return 0;
    end
    return unknown ? -1 : 1;
  endfunction

  // Enable writes
  function void enable_write_start(bit [NUM_PORTS-1:0] mask, bit [NUM_PORTS-1:0] old[NUM_GROUPS]);
    enable_writing = 1;
    enable_target = mask;
    enable_old = old;
  endfunction

  function void enable_write_end(int slot);
    enable_writing = 0;
    enable_doubt_until = slot + 2;
  endfunction

  function void note_stretch(int slot);
    stretch_slot = slot;
  endfunction

  // Drained bits at the end of phase 7 of aligned slot u. busy[o] is 1
  // when column o held a cell outside a fenced crosspoint at the sample,
  // and doubt[o] when that is not known. An enable written in the init
  // sweep applies when the sweep ends, so while it may still run the
  // enables may also be the reset ones.
  function void evaluate(int group, int u, bit [NUM_INPUTS-1:0] enables, bit [NUM_OUTPUTS-1:0] busy,
                         bit [NUM_OUTPUTS-1:0] doubt, int phase7_cycle, bit init_doubt);
    bit [NUM_OUTPUTS-1:0] was = drained[group];
    bit [NUM_OUTPUTS-1:0] was_unknown = drained_unknown[group];
    int all_before = and_of(group);
    int inputs = left_and(group, enables);
    if (enable_writing || u <= enable_doubt_until) begin
      bit [NUM_INPUTS-1:0] written = '0;
      bit [NUM_INPUTS-1:0] old = '0;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        written[row] = enable_target[row];
        old[row] = enable_old[group][row];
      end
      if (left_and(group, written) != inputs || left_and(group, old) != inputs) inputs = -1;
    end
    if (init_doubt && enables != '0 && inputs != 1) inputs = -1;
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
      if (busy[output_index] && !doubt[output_index]) begin
        drained[group][output_index] = 0;
        drained_unknown[group][output_index] = 0;
      end else if (inputs == 0) begin
        drained[group][output_index] = 0;
        drained_unknown[group][output_index] = 0;
      end else begin
        drained[group][output_index] = inputs == 1;
        drained_unknown[group][output_index] = inputs < 0 || doubt[output_index];
      end
      if (was_unknown[output_index] || drained_unknown[group][output_index]) continue;
      if (!was[output_index] && drained[group][output_index]) coverage.plane_event(PLANE_DRAINED_RISE);
      if (was[output_index] && !drained[group][output_index])
        coverage.plane_event(busy[output_index] ? PLANE_DRAINED_FALL_ARRIVAL : PLANE_DRAINED_FALL_LEFT);
    end
    header_drained[group] = drained[group];
    header_unknown[group] = drained_unknown[group];
    header_valid[group] = 1;
    if (drained[group] != was || drained_unknown[group] != was_unknown)
      push(DRAINED_EVENTS, group, phase7_cycle + drained_offset, 64'(drained[group]), 64'(drained_unknown[group]));

    // the interrupt at a rise of the AND of every drained bit
    begin
      int all_now = and_of(group);
      if (all_before == 0 && all_now == 1) begin
        rises[group]++;
        coverage.plane_event(PLANE_IRQ_RISE);
        push(IRQ_EVENTS, group, phase7_cycle + irq_offset, 1, 0);
      end else if (all_before != 1 && all_now != 0 && (all_before < 0 || all_now < 0)) begin
        push(IRQ_EVENTS, group, phase7_cycle + irq_offset, 0, 1);
      end
    end
    if (drained[group] != '0 && u == stretch_slot) coverage.plane_event(PLANE_DRAINED_AFTER_STRETCH);
  endfunction

  // Writes to IRQ_STATUS clear bit 10 at the end of their access phase, and
  // writes to IRQ_TEST set it there
  function void note_write(int group, int offset, logic [31:0] data, int setup_cycle);
    if (data[IRQ_PLANE_DRAINED] !== 1'b1) return;
    if (offset == REG_IRQ_STATUS) begin
      push(IRQ_EVENTS, group, setup_cycle + 2, 0, 0);
    end else if (offset == REG_IRQ_TEST) begin
      push(IRQ_EVENTS, group, setup_cycle + 2, 1, 0);
    end
  endfunction

  // Register reads, checked once the model has passed their clock
  function void note_read(int group, int offset, int setup_cycle, logic [31:0] data);
    plane_read_t entry = '{group, offset, setup_cycle, data};
    if (!(offset inside {REG_PLANE_LEFT_LO, REG_PLANE_LEFT_HI, REG_PLANE_DRAINED, REG_IRQ_STATUS})) return;
    reads.push_back(entry);
  endfunction

  function void expected_read(plane_read_t entry, output logic [31:0] value, output logic [31:0] unknown);
    plane_event_t state;
    value = '0;
    unknown = '0;
    case (entry.offset)
      REG_PLANE_LEFT_LO, REG_PLANE_LEFT_HI: begin
        int shift = entry.offset == REG_PLANE_LEFT_HI ? 32 : 0;
        state = value_at(LEFT_EVENTS, entry.group, entry.cycle);
        value = 32'(state.value >> shift);
        unknown = 32'(state.unknown >> shift);
      end
      REG_PLANE_DRAINED: begin
        state = value_at(DRAINED_EVENTS, entry.group, entry.cycle);
        value = 32'(state.value);
        unknown = 32'(state.unknown);
      end
      default: begin
        state = value_at(IRQ_EVENTS, entry.group, entry.cycle);
        value[IRQ_PLANE_DRAINED] = state.value[0];
        unknown[IRQ_PLANE_DRAINED] = state.unknown[0];
        // only bit 10 is checked here
        unknown |= ~(32'h1 << IRQ_PLANE_DRAINED);
      end
    endcase
    if (state.cycle == NO_EVENT) unknown = '1;
  endfunction

  function void check_reads(int known_cycle);
    while (reads.size() > 0 && reads[0].cycle <= known_cycle) begin
      plane_read_t entry = reads.pop_front();
      logic [31:0] value, unknown;
      string name = entry.offset == REG_PLANE_LEFT_LO ? "PLANE_LEFT_LO" : entry.offset == REG_PLANE_LEFT_HI ? "PLANE_LEFT_HI" :
                    entry.offset == REG_PLANE_DRAINED ? "PLANE_DRAINED" : "IRQ_STATUS[10]";
      expected_read(entry, value, unknown);
      reads_checked++;
      if (unknown != '0 && entry.offset != REG_IRQ_STATUS) bits_unchecked++;
      if (((entry.data ^ value) & ~unknown) != '0) begin
        wrong++;
        tb_error($sformatf("instance %0d %s read with its setup in clock %0d gives %h, expected %h%s", entry.group, name,
                           entry.cycle, entry.offset == REG_IRQ_STATUS ? entry.data[IRQ_PLANE_DRAINED] : entry.data,
                           entry.offset == REG_IRQ_STATUS ? value[IRQ_PLANE_DRAINED] : value,
                           unknown != '0 && entry.offset != REG_IRQ_STATUS ? $sformatf(" (bits %h not known)", unknown) : ""));
      end else begin
        coverage.plane_event(PLANE_READ_CHECKED);
        if (entry.offset == REG_IRQ_STATUS && entry.data[IRQ_PLANE_DRAINED] === 1'b1 && unknown[IRQ_PLANE_DRAINED] == 1'b0)
          coverage.irq_cg.sample(IRQ_PLANE_DRAINED);
      end
    end
  endfunction

  function int pending_reads();
    return reads.size();
  endfunction

  // Bit 31 of an idle egress header of slot u + 1 against drained(o, u)
  function void check_idle_header(int port, logic [32:0] word);
    int group = port / NUM_OUTPUTS;
    int output_index = port % NUM_OUTPUTS;
    egress_header_t header = word;
    if (!header_valid[group] || header_unknown[group][output_index]) begin
      headers_unchecked++;
      return;
    end
    headers_checked++;
    if (header_drained[group][output_index]) drained_headers++;
    if (header.cell_type !== cell_type_e'(header_drained[group][output_index])) begin
      wrong++;
      tb_error($sformatf("port %0d: idle egress header %h has bit 31 %b, expected the drained bit %b", port, word,
                         word[31], header_drained[group][output_index]));
    end
  endfunction

  function bit left_of(int group, int row);
    return left[group][row];
  endfunction

  function bit drained_of(int port);
    return drained[port / NUM_OUTPUTS][port % NUM_OUTPUTS];
  endfunction

  function bit known(int port);
    return !drained_unknown[port / NUM_OUTPUTS][port % NUM_OUTPUTS];
  endfunction

  function string summary();
    return $sformatf("plane: %0d idle headers checked (%0d drained), %0d not decidable, %0d register reads checked, %0d left sets, %0d clears, rises %0d %0d %0d %0d",
                     headers_checked, drained_headers, headers_unchecked, reads_checked, left_sets, left_clears,
                     rises[0], rises[1], rises[2], rises[3]);
  endfunction
endclass
