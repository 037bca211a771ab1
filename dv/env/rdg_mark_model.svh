// Congestion marking: MARK settings as the model sees them, and the mark of each departure

localparam int MARK_ANY = -1;

// Measures of one departure at the sample point of its decision
typedef struct {
  int contention;
  int backlog;
  bit last;
  bit valid;
} mark_measure_t;

class rdg_mark_model;
  rdg_coverage coverage;

  // register words: shadow as written, live from the commit on
  mark_cfg_t shadow[NUM_PORTS];
  mark_cfg_t live[NUM_PORTS];
  int commit_slot[NUM_GROUPS];

  // CNT_MARKED as the chip must count it, cleared by a reset
  int cnt_marked[NUM_PORTS];

  // departures per flow (input, output, destination, class), kept across
  // resets; a marked departure also counts under each condition it met
  int marked[NUM_INPUTS][NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int unmarked[NUM_INPUTS][NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int by_contention[NUM_INPUTS][NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int by_backlog[NUM_INPUTS][NUM_PORTS][NUM_AREAS][NUM_CLASSES];
  int checked;
  int unchecked;
  int wrong;
  int commits_seen;
  int kind_hits[MARK_CLEAR + 1];

  function new(rdg_coverage coverage);
    this.coverage = coverage;
    reset();
    clear_counts();
  endfunction

  function void reset();
    for (int port = 0; port < NUM_PORTS; port++) begin
      shadow[port] = '0;
      live[port] = '0;
      cnt_marked[port] = 0;
    end
    for (int group = 0; group < NUM_GROUPS; group++) commit_slot[group] = -1;
  endfunction

  function void clear_counts();
    foreach (marked[row, port, dest, cls]) begin
      marked[row][port][dest][cls] = 0;
      unmarked[row][port][dest][cls] = 0;
      by_contention[row][port][dest][cls] = 0;
      by_backlog[row][port][dest][cls] = 0;
    end
    checked = 0;
    unchecked = 0;
    wrong = 0;
  endfunction

  // A register write, byte by byte as the strobes allow
  function void write(int port, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] word = shadow[port];
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) word[8*lane +: 8] = data[8*lane +: 8];
    shadow[port] = word;
  endfunction

  // One COMMIT moves every shadow of its instance, so a commit of the class
  // or shaping settings moves MARK too
  function void start_slot(int slot, int class_commit_slot[NUM_GROUPS], int shape_commit_slot[NUM_GROUPS]);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      bit due = (commit_slot[group] >= 0 && slot >= commit_slot[group]) ||
                (class_commit_slot[group] >= 0 && slot >= class_commit_slot[group]) ||
                (shape_commit_slot[group] >= 0 && slot >= shape_commit_slot[group]);
      bit changed = 0;
      if (!due) continue;
      for (int port = group * NUM_OUTPUTS; port < (group + 1) * NUM_OUTPUTS; port++) begin
        if (live[port] != shadow[port]) changed = 1;
        live[port] = shadow[port];
      end
      if (changed) begin
        commits_seen++;
        hit(MARK_COMMIT);
      end
      commit_slot[group] = -1;
    end
  endfunction

  function bit marking_on(int port);
    return live[port].class_mask != '0 &&
           (live[port].contention != '0 || live[port].uc_backlog != '0 || live[port].mc_backlog != '0);
  endfunction

  // The mark of a departure under the live settings of its output
  function bit predict(int port, bit multicast, int cls, mark_measure_t measure, output bit contended,
                       output bit backlogged);
    mark_cfg_t setting = live[port];
    int threshold = multicast ? int'(setting.mc_backlog) : int'(setting.uc_backlog);
    contended = setting.contention != '0 && measure.contention >= int'(setting.contention);
    backlogged = !measure.last && threshold != 0 && measure.backlog >= threshold;
    return setting.class_mask[cls] && (contended || backlogged);
  endfunction

  function void hit(mark_event_e kind);
    kind_hits[kind]++;
    coverage.mark_cg.sample(kind);
  endfunction

  function string kinds_missing();
    string text = "";
    for (int kind = 0; kind <= MARK_CLEAR; kind++) begin
      mark_event_e value = mark_event_e'(kind);
      if (kind_hits[kind] == 0) text = {text, " ", value.name()};
    end
    return text == "" ? " none" : text;
  endfunction

  // Cover points of one checked departure with marking on
  function void sample(int port, bit multicast, int cls, mark_measure_t measure, bit mark, bit contended,
                       bit backlogged);
    mark_cfg_t setting = live[port];
    int threshold = multicast ? int'(setting.mc_backlog) : int'(setting.uc_backlog);
    bit masked_in = setting.class_mask[cls];
    if (mark && !multicast && contended && !backlogged) hit(MARK_UC_CONTENTION);
    if (mark && !multicast && !contended && backlogged) hit(MARK_UC_BACKLOG);
    if (mark && !multicast && contended && backlogged) hit(MARK_UC_BOTH);
    if (mark && multicast && backlogged) hit(MARK_MC_BACKLOG);
    if (mark && multicast && contended) hit(MARK_MC_CONTENTION);
    if (!masked_in && (contended || backlogged)) hit(MARK_CLASS_MASKED);
    if (masked_in && measure.last && threshold != 0 && measure.backlog >= threshold)
      hit(MARK_LAST_BLOCKS);
    if (masked_in && ((setting.contention != '0 && measure.contention == int'(setting.contention)) ||
                      (!measure.last && threshold != 0 && measure.backlog == threshold)))
      hit(MARK_THRESHOLD_EQUAL);
    if (!mark) hit(MARK_CLEAR);
  endfunction

  function void record(int row, int port, int dest, int cls, bit mark, bit contended, bit backlogged);
    if (mark) begin
      marked[row][port][dest][cls]++;
      if (contended) by_contention[row][port][dest][cls]++;
      if (backlogged) by_backlog[row][port][dest][cls]++;
    end else begin
      unmarked[row][port][dest][cls]++;
    end
  endfunction

  // Counts for the tests, MARK_ANY in a field for every value of it
  function int sum(int table_kind, int row, int port, int dest, int cls);
    int total = 0;
    foreach (marked[row_index, port_index, dest_index, cls_index]) begin
      if (row != MARK_ANY && row != row_index) continue;
      if (port != MARK_ANY && port != port_index) continue;
      if (dest != MARK_ANY && dest != dest_index) continue;
      if (cls != MARK_ANY && cls != cls_index) continue;
      case (table_kind)
        0: total += marked[row_index][port_index][dest_index][cls_index];
        1: total += unmarked[row_index][port_index][dest_index][cls_index];
        2: total += by_contention[row_index][port_index][dest_index][cls_index];
        default: total += by_backlog[row_index][port_index][dest_index][cls_index];
      endcase
    end
    return total;
  endfunction

  function int flow_marked(int row, int port, int dest = MARK_ANY, int cls = MARK_ANY);
    return sum(0, row, port, dest, cls);
  endfunction

  function int flow_unmarked(int row, int port, int dest = MARK_ANY, int cls = MARK_ANY);
    return sum(1, row, port, dest, cls);
  endfunction

  function int flow_contention(int row, int port, int dest = MARK_ANY, int cls = MARK_ANY);
    return sum(2, row, port, dest, cls);
  endfunction

  function int flow_backlog(int row, int port, int dest = MARK_ANY, int cls = MARK_ANY);
    return sum(3, row, port, dest, cls);
  endfunction

  function int output_marked(int port);
    return sum(0, MARK_ANY, port, MARK_ANY, MARK_ANY);
  endfunction

  function int output_unmarked(int port);
    return sum(1, MARK_ANY, port, MARK_ANY, MARK_ANY);
  endfunction

  function string describe_flow(int row, int port, int dest = MARK_ANY, int cls = MARK_ANY);
    int mark_count = flow_marked(row, port, dest, cls);
    int total = mark_count + flow_unmarked(row, port, dest, cls);
    return $sformatf("input %0d to port %0d%s%s: %0d of %0d cells marked (%.1f%%), %0d for contention, %0d for backlog",
                     row, port, dest == MARK_ANY ? "" : $sformatf(" destination %0d", dest),
                     cls == MARK_ANY ? "" : $sformatf(" class %0d", cls), mark_count, total,
                     total > 0 ? 100.0 * mark_count / total : 0.0, flow_contention(row, port, dest, cls),
                     flow_backlog(row, port, dest, cls));
  endfunction
endclass
