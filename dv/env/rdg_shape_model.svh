// Shaping buckets of every output, their settings and their measurements

localparam int TOKEN_ONE = 1 << TOKEN_FRAC_W;
localparam logic [31:0] SHAPE_RESET = 32'h0101_0000;

typedef struct {
  bit enable;
  int rate;
  int depth;
} shape_setting_t;

// Settings as a register word: a write merges its strobes into the stored
// word, then a rate above the top is stored as the top and the reserved
// bits read 0
function automatic logic [31:0] shape_store(logic [31:0] old_word, logic [31:0] data, logic [3:0] strobe);
  logic [31:0] word = old_word;
  for (int lane = 0; lane < 4; lane++) if (strobe[lane]) word[8*lane +: 8] = data[8*lane +: 8];
  if (word[16:0] > SHAPE_RATE_MAX) word[16:0] = 17'(SHAPE_RATE_MAX);
  word[19:17] = '0;
  word[23:21] = '0;
  return word;
endfunction

function automatic logic [31:0] shape_word(bit enable, int rate, int depth);
  logic [31:0] word = '0;
  word[16:0] = 17'(rate);
  word[20] = enable;
  word[31:24] = 8'(depth);
  return word;
endfunction

function automatic shape_setting_t shape_setting(logic [31:0] word);
  shape_setting_t setting;
  setting.enable = word[20];
  setting.rate = word[16:0] == 0 ? 1 : int'(word[16:0]);
  setting.depth = word[31:24] == 0 ? 1 : int'(word[31:24]);
  return setting;
endfunction

class rdg_shape_model;
  rdg_coverage coverage;

  // register words: shadow as written, live from the commit on
  logic [31:0] shadow[NUM_PORTS][NUM_BUCKETS];
  logic [31:0] live[NUM_PORTS][NUM_BUCKETS];
  int commit_slot[NUM_GROUPS];

  // token count in 1/65,536 cell, and whether the bucket was enabled at
  // its last update
  int tokens[NUM_PORTS][NUM_BUCKETS];
  bit was_enabled[NUM_PORTS][NUM_BUCKETS];

  // CNT_SHAPED of each output
  int shaped[NUM_PORTS];

  // charges over the whole run and over the measured slots, the counts at
  // the first sample of those slots, and the slots in which a backlogged
  // destination was held back
  int charged[NUM_PORTS][NUM_BUCKETS];
  int measure_start = -1;
  int measure_end = -1;
  int window_charged[NUM_PORTS][NUM_BUCKETS];
  int window_first[NUM_PORTS][NUM_BUCKETS];
  bit window_enabled[NUM_PORTS][NUM_BUCKETS];
  int window_decisions[NUM_PORTS];
  int window_predicted[NUM_PORTS];
  int window_dest[NUM_PORTS][NUM_AREAS];
  int window_starved[NUM_PORTS][NUM_AREAS];
  int window_order_errors[NUM_PORTS];
  int window_last_position[NUM_PORTS];
  int idle_open[NUM_PORTS];
  int nonconform_departures;
  int cover_hits[SHAPE_RESET_ENABLED + 1];

  function new(rdg_coverage coverage);
    this.coverage = coverage;
    reset();
  endfunction

  function void hit(shape_event_e kind);
    cover_hits[kind]++;
    coverage.shape_cg.sample(kind);
  endfunction

  // Cover points of the run that have no hit yet
  function string cover_missing();
    string line = "";
    for (int kind = 0; kind <= SHAPE_RESET_ENABLED; kind++) begin
      shape_event_e value = shape_event_e'(kind);
      if (cover_hits[kind] == 0) line = {line, " ", value.name()};
    end
    return line == "" ? " none" : line;
  endfunction

  // Reset disables every bucket and clears its flag
  function void reset();
    for (int port = 0; port < NUM_PORTS; port++) begin
      shaped[port] = 0;
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        if (live[port][bucket][20] === 1'b1) hit(SHAPE_RESET_ENABLED);
        shadow[port][bucket] = SHAPE_RESET;
        live[port][bucket] = SHAPE_RESET;
        tokens[port][bucket] = 0;
        was_enabled[port][bucket] = 0;
      end
    end
    for (int group = 0; group < NUM_GROUPS; group++) commit_slot[group] = -1;
  endfunction

  function shape_setting_t setting(int port, int bucket);
    return shape_setting(live[port][bucket]);
  endfunction

  // T': the count of a bucket whose flag is clear is its depth
  function int held(int port, int bucket);
    if (!was_enabled[port][bucket]) return setting(port, bucket).depth * TOKEN_ONE;
    return tokens[port][bucket];
  endfunction

  function bit conforms(int port, int bucket);
    return !setting(port, bucket).enable || held(port, bucket) >= TOKEN_ONE;
  endfunction

  function bit any_enabled(int port);
    for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) if (setting(port, bucket).enable) return 1;
    return 0;
  endfunction

  // A destination is open, as far as the buckets go
  function bit open(int port, int dest, bit subport_mode);
    if (!conforms(port, PORT_BUCKET)) return 0;
    if (dest == MC_AREA_INDEX || !subport_mode) return 1;
    return conforms(port, 1 + dest);
  endfunction

  // Buckets whose charge a cell of the destination takes
  function bit charged_to(int bucket, int dest, bit subport_mode);
    if (bucket == PORT_BUCKET) return 1;
    return subport_mode && dest != MC_AREA_INDEX && bucket == 1 + dest;
  endfunction

  // A register write, as stored
  function void write(int port, int bucket, logic [31:0] data, logic [3:0] strobe);
    shadow[port][bucket] = shape_store(shadow[port][bucket], data, strobe);
  endfunction

  // A COMMIT of the instance moves every shadow to its live copy. The class
  // settings' commit slot is taken too, because one COMMIT moves both.
  function void start_slot(int slot, int class_commit_slot[NUM_GROUPS]);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      bit due = (commit_slot[group] >= 0 && slot >= commit_slot[group]) ||
                (class_commit_slot[group] >= 0 && slot >= class_commit_slot[group]);
      if (!due) continue;
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++)
        for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
          shape_setting_t earlier = setting(port, bucket);
          shape_setting_t later = shape_setting(shadow[port][bucket]);
          if (!earlier.enable && later.enable) hit(SHAPE_ENABLE_COMMIT);
          if (earlier.enable && !later.enable) hit(SHAPE_DISABLE_COMMIT);
          if (earlier.enable && later.enable && (earlier.rate != later.rate || earlier.depth != later.depth))
            hit(SHAPE_SETTING_COMMIT);
          live[port][bucket] = shadow[port][bucket];
        end
      commit_slot[group] = -1;
    end
  endfunction

  // What the buckets did to the sample of an output that had cells. held
  // is a mask of the destinations eligible by every rule but the buckets.
  function void note_sample(int port, bit [NUM_AREAS-1:0] ready, bit subport_mode);
    for (int dest = 0; dest < NUM_AREAS; dest++) begin
      if (!ready[dest]) continue;
      if (!conforms(port, PORT_BUCKET)) begin
        hit(SHAPE_HELD_WITH_CELLS);
        if (dest == MC_AREA_INDEX) hit(SHAPE_MC_HELD);
      end else if (subport_mode && dest != MC_AREA_INDEX && !conforms(port, 1 + dest)) begin
        hit(SHAPE_HELD_WITH_CELLS);
        hit(SHAPE_SUBPORT_BLOCKS);
      end
    end
  endfunction

  // A slot in which the output decided nothing while a destination had an
  // eligible queue by every rule but the buckets
  function void note_shaped(int port);
    shaped[port]++;
    hit(SHAPE_SHAPED_SLOT);
  endfunction

  function void note_flush(int port);
    for (int bucket = 0; bucket < NUM_BUCKETS; bucket++)
      if (!conforms(port, bucket)) begin
        hit(SHAPE_FLUSH_HELD);
        return;
      end
  endfunction

  // Update at the end of phase 4 of an aligned slot. dest is the
  // destination of a charged cell (a decision without discard), or -1.
  function void update(int slot, int port, int dest, bit subport_mode);
    for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      shape_setting_t now = setting(port, bucket);
      bit charge = dest >= 0 && charged_to(bucket, dest, subport_mode);
      int count;
      if (charge) begin
        charged[port][bucket]++;
        if (slot >= measure_start && slot < measure_end) window_charged[port][bucket]++;
      end
      if (!now.enable) begin
        was_enabled[port][bucket] = 0;
        continue;
      end
      if (live[port][bucket][16:0] == 0) hit(SHAPE_RATE_ZERO);
      if (now.rate == SHAPE_RATE_MAX) hit(SHAPE_RATE_TOP);
      if (live[port][bucket][31:24] == 0) hit(SHAPE_DEPTH_ZERO);
      count = held(port, bucket);
      if (charge && count >= now.depth * TOKEN_ONE) hit(SHAPE_CHARGE_AT_DEPTH);
      count -= charge ? TOKEN_ONE : 0;
      if (count < 0) begin
        tb_error($sformatf("port %0d bucket %0d charged with %0d tokens", port, bucket, count + TOKEN_ONE));
        count = 0;
      end
      if (count > now.depth * TOKEN_ONE) begin
        hit(SHAPE_CLAMP_CUT);
        count = now.depth * TOKEN_ONE;
      end
      tokens[port][bucket] = count + now.rate;
      was_enabled[port][bucket] = 1;
    end
  endfunction

  // Measured slots: the counts at the first sample and the charges after it
  function void measure(int start, int stop);
    measure_start = start;
    measure_end = stop;
    foreach (window_charged[port, bucket]) begin
      window_charged[port][bucket] = 0;
      window_first[port][bucket] = -1;
    end
    foreach (window_dest[port, dest]) begin
      window_dest[port][dest] = 0;
      window_starved[port][dest] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      window_decisions[port] = 0;
      window_predicted[port] = 0;
      window_order_errors[port] = 0;
      window_last_position[port] = -1;
    end
  endfunction

  function bit measuring(int slot);
    return slot >= measure_start && slot < measure_end;
  endfunction

  // At every sample of the measured slots
  function void window_sample(int slot, int port, bit [NUM_AREAS-1:0] backlog, bit predicted);
    if (!measuring(slot)) return;
    if (slot == measure_start)
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        window_first[port][bucket] = held(port, bucket);
        window_enabled[port][bucket] = setting(port, bucket).enable;
      end
    for (int dest = 0; dest < NUM_AREAS; dest++) if (!backlog[dest]) window_starved[port][dest]++;
    if (predicted) window_predicted[port]++;
  endfunction

  // A departure of the measured slots and its place in the turn order
  function void window_departure(int slot, int port, int dest, int position);
    if (!measuring(slot)) return;
    window_decisions[port]++;
    window_dest[port][dest]++;
    if (window_last_position[port] >= 0 && position != (window_last_position[port] + 1) % (2 * NUM_SUBPORTS))
      window_order_errors[port]++;
    window_last_position[port] = position;
  endfunction

  // Most cells a bucket may be charged over the measured slots
  function longint bound(int port, int bucket);
    longint length = measure_end - measure_start;
    return (longint'(window_first[port][bucket]) + length * setting(port, bucket).rate) / TOKEN_ONE;
  endfunction
endclass
