// Roding-CICQ shared parameters, formats and inter-unit records
package rdg_pkg;

  // Build sizes
  // The split build has half the outputs of an instance and a group of both halves'
  // outputs. The unsplit build has one group of its own outputs and owns every row.
`ifdef RDG_SPLIT
`ifdef RDG_SIZE_CHIPTEST
  localparam int unsigned NUM_INPUTS = 16;
  localparam int unsigned NUM_OUTPUTS = 2;
  localparam int unsigned GROUP_OUTPUTS = 4;
  localparam int unsigned OWNED_ROWS = 8;
  localparam int unsigned XP_DEPTH = 32;
`elsif RDG_SIZE_LAYOUT
  localparam int unsigned NUM_INPUTS = 16;
  localparam int unsigned NUM_OUTPUTS = 8;
  localparam int unsigned GROUP_OUTPUTS = 16;
  localparam int unsigned OWNED_ROWS = 8;
  localparam int unsigned XP_DEPTH = 32;
`else
  localparam int unsigned NUM_INPUTS = 64;
  localparam int unsigned NUM_OUTPUTS = 8;
  localparam int unsigned GROUP_OUTPUTS = 16;
  localparam int unsigned OWNED_ROWS = 32;
  localparam int unsigned XP_DEPTH = 128;
`endif
  localparam int unsigned BANK_ROWS = 2;
`else
`ifdef RDG_SIZE_CHIPTEST
  localparam int unsigned NUM_INPUTS = 16;
  localparam int unsigned NUM_OUTPUTS = 4;
  localparam int unsigned XP_DEPTH = 32;
`elsif RDG_SIZE_LAYOUT
  localparam int unsigned NUM_INPUTS = 16;
  localparam int unsigned NUM_OUTPUTS = 16;
  localparam int unsigned XP_DEPTH = 32;
`elsif RDG_SIZE_FORMAL
  localparam int unsigned NUM_INPUTS = 4;
  localparam int unsigned NUM_OUTPUTS = 2;
  localparam int unsigned XP_DEPTH = 4;
`else
  localparam int unsigned NUM_INPUTS = 64;
  localparam int unsigned NUM_OUTPUTS = 16;
  localparam int unsigned XP_DEPTH = 128;
`endif
  localparam int unsigned GROUP_OUTPUTS = NUM_OUTPUTS;
  localparam int unsigned OWNED_ROWS = NUM_INPUTS;
  localparam int unsigned BANK_ROWS = 4;
`endif

  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned NUM_PORTS = NUM_GROUPS * GROUP_OUTPUTS;
  localparam int unsigned MC_AREA_MAX = XP_DEPTH / 2;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned NUM_SUBPORTS = 4;
  localparam int unsigned SLOT_CYCLES = 8;
  localparam int unsigned NUM_BANK_GROUPS = NUM_INPUTS / BANK_ROWS;

  // Queues of one crosspoint: 32 unicast (sub-port, class), then 8 multicast (class)
  localparam int unsigned UC_QUEUES = NUM_SUBPORTS * NUM_CLASSES;
  localparam int unsigned MC_QUEUES = NUM_CLASSES;
  localparam int unsigned XP_QUEUES = UC_QUEUES + MC_QUEUES;

  // Egress areas of an output: four sub-ports and multicast
  localparam int unsigned NUM_AREAS = NUM_SUBPORTS + 1;
  localparam int unsigned MC_AREA_INDEX = NUM_SUBPORTS;

  // Ingress flow-control domains of one input
  localparam int unsigned NUM_DOMAINS = NUM_PORTS * NUM_SUBPORTS + NUM_GROUPS;
  localparam int unsigned MC_DOMAIN_BASE = NUM_PORTS * NUM_SUBPORTS;

  // Widths
  localparam int unsigned INPUT_W = $clog2(NUM_INPUTS);
  localparam int unsigned OUTPUT_W = (NUM_OUTPUTS > 1) ? $clog2(NUM_OUTPUTS) : 1;
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned ADDR_W = $clog2(XP_DEPTH);
  localparam int unsigned COUNT_W = $clog2(XP_DEPTH + 1);
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned SUBPORT_W = 2;
  localparam int unsigned AREA_W = 3;
  localparam int unsigned QUEUE_W = $clog2(XP_QUEUES);
  localparam int unsigned PHASE_W = $clog2(SLOT_CYCLES);
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned TOTAL_W = 8;
  localparam int unsigned LIMIT_W = 8;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned DOMAIN_FIELD_W = 9;
  localparam int unsigned DOMAIN_W = $clog2(NUM_DOMAINS);
  localparam int unsigned BITMAP_W = 16;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_CHIP_ADDR_W = APB_ADDR_W + GROUP_W;

  // Slot phases: fixed offsets of every port group inside the slot
  localparam int unsigned PH_STORE = 1;
  localparam int unsigned PH_DECIDE_START = 0;
  localparam int unsigned PH_DECISION = 4;
  localparam int unsigned PH_EGRESS = 3;
  localparam int unsigned PH_XCH_OUT = 5;
  localparam int unsigned PH_XCH_IN = 6;
  localparam int unsigned PH_HEADER = 5;
  localparam int unsigned PH_ARRIVAL = 7;
  localparam int unsigned PH_DEQUEUE = 7;
  localparam int unsigned PH_CREDIT_UPDATE = 2;
  localparam int unsigned PH_RECORD = 7;

  // Cell header on the header channels (32 bits)
  typedef enum logic {
    CELL_UNICAST   = 1'b0,
    CELL_MULTICAST = 1'b1
  } cell_type_e;

  typedef struct packed {
    cell_type_e            cell_type;
    logic [GROUP_W-1:0]    group;
    logic [BITMAP_W-1:0]   bitmap;
    logic [CLASS_W-1:0]    cls;
    logic [SUBPORT_W-1:0]  subport;
    logic [7:0]            crc;
  } cell_header_t;

  // Egress credit field on the header channels (16 bits)
  typedef struct packed {
    logic [AREA_W-1:0]     area;
    logic [TOTAL_W-1:0]    total;
    logic                  empty;
    logic [3:0]            check;
  } egress_field_t;

  // Ingress credit update carried in the egress header (18 bits)
  typedef struct packed {
    logic                       revoke;
    logic [DOMAIN_FIELD_W-1:0]  domain;
    logic [TOTAL_W-1:0]         total;
  } credit_update_t;

  // Egress header (33 bits); bit 32 is the congestion mark
  typedef struct packed {
    logic                  mark;
    cell_type_e            cell_type;
    credit_update_t        update;
    logic [CLASS_W-1:0]    cls;
    logic [SUBPORT_W-1:0]  subport;
    logic [7:0]            crc;
  } egress_header_t;

  localparam logic [7:0] CRC8_POLY = 8'h07;
  localparam logic [7:0] CRC8_INIT = 8'hFF;
  // Over the egress header's bits 32 to 8. A leading zero bit steps it to CRC8_INIT, so an
  // unmarked header keeps the CRC of the 24 bits below.
  localparam logic [7:0] CRC8_EGRESS_INIT = 8'hFC;
  localparam logic [3:0] CRC4_POLY = 4'h3;
  localparam logic [3:0] CRC4_INIT = 4'hF;

  // Store command (one per input row, phase PH_STORE of slot t+1)
  typedef struct packed {
    logic                    valid;
    cell_type_e              cell_type;
    logic [NUM_OUTPUTS-1:0]  fanout;
    logic [ADDR_W-1:0]       addr;
  } store_cmd_t;

  // Retrieve command (one per output, phase PH_EGRESS of slot t+2)
  typedef struct packed {
    logic                  valid;
    cell_type_e            cell_type;
    logic [INPUT_W-1:0]    row;
    logic [ADDR_W-1:0]     addr;
  } retrieve_cmd_t;

  // Header receiver to queue manager, per input row, valid during PH_ARRIVAL
  typedef struct packed {
    logic                    valid;
    cell_type_e              cell_type;
    logic [NUM_OUTPUTS-1:0]  fanout;
    logic [CLASS_W-1:0]      cls;
    logic [SUBPORT_W-1:0]    subport;
  } arrival_t;

  // Multicast address manager to queue manager, per input row, valid during PH_ARRIVAL
  typedef struct packed {
    logic               valid;
    logic [ADDR_W-1:0]  addr;
  } mc_alloc_t;

  // Egress credit report of one output, valid during PH_ARRIVAL
  typedef struct packed {
    logic                valid;
    logic [AREA_W-1:0]   area;
    logic [TOTAL_W-1:0]  total;
    logic                empty;
  } egress_report_t;

  // Arbiter decision, per output, valid during PH_DECISION
  // A discarded decision comes from a flush: the cell is dequeued and freed, but it gets no
  // retrieve command, no egress header and uses no egress credit.
  typedef struct packed {
    logic                  valid;
    logic                  discard;
    cell_type_e            cell_type;
    logic [INPUT_W-1:0]    row;
    logic [SUBPORT_W-1:0]  subport;
    logic [CLASS_W-1:0]    cls;
    logic                  contended;
    logic                  lend;
    logic                  take;
  } decision_t;

  // Destination and class of the coming decision, per output, valid during phase 1 of the
  // decision slot. Lookups that the decided row will select from start from it.
  typedef struct packed {
    logic                  valid;
    cell_type_e            cell_type;
    logic [SUBPORT_W-1:0]  subport;
    logic [CLASS_W-1:0]    cls;
  } pick_t;

  // Head of the multicast queue of the picked class of one crosspoint, valid from phase 2 of
  // the decision slot until the next phase 1, and low when the queue is empty or fenced
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
  } mc_head_t;

  // Dequeue result, per output, valid during PH_DEQUEUE of the decision slot
  typedef struct packed {
    logic                  valid;
    logic                  discard;
    cell_type_e            cell_type;
    logic [INPUT_W-1:0]    row;
    logic [SUBPORT_W-1:0]  subport;
    logic [CLASS_W-1:0]    cls;
    logic [ADDR_W-1:0]     addr;
    logic                  contended;
    logic                  last;
    logic                  uc_backlog;
  } dequeue_t;

  // Credit records
  // A unicast record counts one credit, or two when loan is set (Dynamic sharing)
  typedef struct packed {
    logic                  valid;
    logic                  loan;
    logic [INPUT_W-1:0]    row;
    logic [SUBPORT_W-1:0]  subport;
  } uc_record_t;

  typedef struct packed {
    logic                valid;
    logic [INPUT_W-1:0]  row;
  } mc_record_t;

  typedef enum logic [1:0] {
    CTRL_NONE   = 2'd0,
    CTRL_REVOKE = 2'd1,
    CTRL_GRANT  = 2'd2
  } ctrl_kind_e;

  typedef enum logic [1:0] {
    SCOPE_DOMAIN = 2'd0,
    SCOPE_OUTPUT = 2'd1,
    SCOPE_INPUT  = 2'd2
  } ctrl_scope_e;

  typedef struct packed {
    ctrl_kind_e            kind;
    ctrl_scope_e           scope;
    logic                  mc;
    logic [INPUT_W-1:0]    row;
    logic [OUTPUT_W-1:0]   output_index;
    logic [SUBPORT_W-1:0]  subport;
    logic [LIMIT_W-1:0]    amount;
  } ctrl_record_t;

  // One instance's records of one slot
  typedef struct packed {
    uc_record_t [NUM_OUTPUTS-1:0]  uc;
    mc_record_t [NUM_OUTPUTS-1:0]  mc;
    logic [NUM_INPUTS-1:0]         immediate;
    ctrl_record_t                  ctrl;
  } xch_records_t;

  // Exchange bus: every record with its own SEC-DED check bits
  function automatic int unsigned secded_check_bits(int unsigned data_width);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_width + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned UC_RECORD_W = $bits(uc_record_t);
  localparam int unsigned MC_RECORD_W = $bits(mc_record_t);
  localparam int unsigned CTRL_RECORD_W = $bits(ctrl_record_t);
  localparam int unsigned IMM_CHUNK_W = 16;
  localparam int unsigned IMM_CHUNKS = (NUM_INPUTS + IMM_CHUNK_W - 1) / IMM_CHUNK_W;
  localparam int unsigned UC_CODE_W = UC_RECORD_W + secded_check_bits(UC_RECORD_W);
  localparam int unsigned MC_CODE_W = MC_RECORD_W + secded_check_bits(MC_RECORD_W);
  localparam int unsigned CTRL_CODE_W = CTRL_RECORD_W + secded_check_bits(CTRL_RECORD_W);
  localparam int unsigned IMM_CODE_W = IMM_CHUNK_W + secded_check_bits(IMM_CHUNK_W);

  typedef struct packed {
    logic [NUM_OUTPUTS-1:0][UC_CODE_W-1:0]  uc;
    logic [NUM_OUTPUTS-1:0][MC_CODE_W-1:0]  mc;
    logic [IMM_CHUNKS-1:0][IMM_CODE_W-1:0]  immediate;
    logic [CTRL_CODE_W-1:0]                 ctrl;
  } xch_bus_t;

  localparam int unsigned XCH_BUS_W = $bits(xch_bus_t);
  localparam int unsigned XCH_PEERS = NUM_GROUPS - 1;

  // Per-slot error and count events for the counters
  typedef struct packed {
    logic                  valid;
    logic [INPUT_W-1:0]    row;
    logic [OUTPUT_W-1:0]   output_index;
    logic [AREA_W-1:0]     area;
  } violation_t;

  typedef struct packed {
    logic                  valid;
    logic                  pointer_ram;
    logic [INPUT_W-1:0]    row;
    logic [OUTPUT_W-1:0]   output_index;
    logic [ADDR_W:0]       word;
  } ram_error_t;

  // Queue banks: bank b * NUM_OUTPUTS + o serves rows 4b to 4b+3 of output o
  localparam int unsigned NUM_BANKS = NUM_BANK_GROUPS * NUM_OUTPUTS;
  localparam int unsigned INJECT_BANK_W = 8;
  localparam int unsigned INJECT_BIT_W = 8;

  // Error injection: flips bit_index (and the bit above it for a double error) in every
  // field of the chosen bank's next write to the chosen memory
  typedef struct packed {
    logic                     arm;
    logic                     pointer_ram;
    logic                     double_error;
    logic                     context_ram;
    logic [INJECT_BANK_W-1:0] bank;
    logic [INJECT_BIT_W-1:0]  bit_index;
  } inject_t;

  // Shaping buckets of one output: the port bucket, then one per sub-port
  localparam int unsigned NUM_BUCKETS = NUM_SUBPORTS + 1;
  localparam int unsigned PORT_BUCKET = 0;
  localparam int unsigned SHAPE_RATE_W = 17;
  localparam int unsigned SHAPE_DEPTH_W = 8;
  localparam int unsigned SHAPE_RATE_MAX = 65536;

  // Token count: 9 integer and 16 fraction bits, one cell is 1 << TOKEN_FRAC_W
  localparam int unsigned TOKEN_FRAC_W = 16;
  localparam int unsigned TOKEN_INT_W = 9;
  localparam int unsigned TOKEN_W = TOKEN_INT_W + TOKEN_FRAC_W;

  // Live settings of one bucket, as stored: a rate or depth of 0 counts as 1
  typedef struct packed {
    logic                     enable;
    logic [SHAPE_RATE_W-1:0]  rate;
    logic [SHAPE_DEPTH_W-1:0] depth;
  } shape_cfg_t;

  // Congestion marking settings of one output, as in the MARK register. A threshold of 0 is
  // off, and a threshold above what its measure can reach never marks.
  localparam int unsigned MARK_THRESHOLD_W = 8;

  typedef struct packed {
    logic [MARK_THRESHOLD_W-1:0] mc_backlog;
    logic [MARK_THRESHOLD_W-1:0] uc_backlog;
    logic [MARK_THRESHOLD_W-1:0] contention;
    logic [NUM_CLASSES-1:0]      class_mask;
  } mark_cfg_t;

  // Drain requests, written through DRAIN_REQ or raised by a header CRC error. The same
  // record carries an applied setting from the drain sequencer back to the registers.
  typedef enum logic [2:0] {
    DRAIN_NONE   = 3'd0,
    DRAIN_MODE   = 3'd1,
    DRAIN_RESIZE = 3'd2,
    DRAIN_ENABLE = 3'd3,
    DRAIN_RESYNC = 3'd4
  } drain_op_e;

  typedef struct packed {
    logic                valid;
    drain_op_e           op;
    logic [PORT_W-1:0]   port;
    logic [7:0]          value;
  } drain_req_t;

  // A set of domains for a revoke or a grant: SCOPE_OUTPUT names the unicast domains of
  // local output output_index, SCOPE_INPUT every domain of row in this group, and
  // SCOPE_DOMAIN the unicast domain (row, output_index, subport) of a recall
  typedef struct packed {
    logic                  valid;
    ctrl_scope_e           scope;
    logic [INPUT_W-1:0]    row;
    logic [OUTPUT_W-1:0]   output_index;
    logic [SUBPORT_W-1:0]  subport;
  } drain_scope_t;

  // Occupancy lookup of one crosspoint (unicast areas) and of its row's multicast pool
  typedef struct packed {
    logic                  valid;
    logic [INPUT_W-1:0]    row;
    logic [OUTPUT_W-1:0]   output_index;
  } occ_query_t;

  localparam int unsigned DRAIN_QUEUE_DEPTH = 8;

  // Dynamic sharing of crosspoint locations
  localparam int unsigned ALLOC_W = 8;
  localparam int unsigned GUARANTEE_MAX = XP_DEPTH / 4;
  localparam int unsigned GUARANTEE_W = $clog2(GUARANTEE_MAX + 1);
  localparam int unsigned SHARE_SHIFT_W = 2;
  localparam int unsigned RECALL_IDLE_W = 16;

  // Live SHARE settings of one output; the guarantee is stored from 1 to GUARANTEE_MAX
  typedef struct packed {
    logic                     enable;
    logic [GUARANTEE_W-1:0]   guarantee;
    logic [SHARE_SHIFT_W-1:0] shift;
  } share_cfg_t;

  // Lend and take-back flags of one unicast domain
  typedef struct packed {
    logic lend;
    logic take;
  } share_flags_t;

  // Marked domain offered to the drain sequencer for a recall
  typedef struct packed {
    logic                  valid;
    logic [INPUT_W-1:0]    row;
    logic [OUTPUT_W-1:0]   output_index;
    logic [SUBPORT_W-1:0]  subport;
  } recall_t;

  // Sub-port mode of an output
  typedef enum logic {
    MODE_PORT    = 1'b0,
    MODE_SUBPORT = 1'b1
  } port_mode_e;

  // Helpers
  function automatic logic [QUEUE_W-1:0] uc_queue(logic [SUBPORT_W-1:0] subport,
                                                  logic [CLASS_W-1:0] cls);
    return QUEUE_W'({subport, cls});
  endfunction

  function automatic logic [QUEUE_W-1:0] mc_queue(logic [CLASS_W-1:0] cls);
    return QUEUE_W'(UC_QUEUES) + QUEUE_W'(cls);
  endfunction

  function automatic logic [COUNT_W-1:0] area_size(port_mode_e mode,
                                                   logic [COUNT_W-1:0] mc_area);
    logic [COUNT_W-1:0] unicast;
    unicast = COUNT_W'(XP_DEPTH) - mc_area;
    return (mode == MODE_SUBPORT) ? (unicast >> 2) : unicast;
  endfunction

  // Each of these reads only some fields of the settings
  // verilator lint_off UNUSEDSIGNAL

  // A crosspoint shares when its output is in sub-port mode with sharing enabled
  function automatic logic shares(port_mode_e mode, share_cfg_t cfg);
    return mode == MODE_SUBPORT && cfg.enable;
  endfunction

  // Guarantee G of crosspoint (i, o): the field, clamped to floor(U / 4) and UC_LIMIT[o]
  function automatic logic [ALLOC_W-1:0] share_guarantee(share_cfg_t cfg,
                                                         logic [COUNT_W-1:0] mc_area,
                                                         logic [LIMIT_W-1:0] uc_limit);
    logic [ALLOC_W-1:0] guarantee;
    logic [ALLOC_W-1:0] quarter;
    guarantee = (cfg.guarantee == '0) ? ALLOC_W'(1) : ALLOC_W'(cfg.guarantee);
    quarter = ALLOC_W'(area_size(MODE_SUBPORT, mc_area));
    if (quarter < guarantee) guarantee = quarter;
    if (ALLOC_W'(uc_limit) < guarantee) guarantee = ALLOC_W'(uc_limit);
    return guarantee;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [DOMAIN_FIELD_W-1:0] uc_domain(logic [PORT_W-1:0] port,
                                                         logic [SUBPORT_W-1:0] subport);
    return DOMAIN_FIELD_W'({port, subport});
  endfunction

  function automatic logic [DOMAIN_FIELD_W-1:0] mc_domain(logic [GROUP_W-1:0] group);
    return DOMAIN_FIELD_W'(MC_DOMAIN_BASE) + DOMAIN_FIELD_W'(group);
  endfunction

`ifdef RDG_SPLIT
  // Split link between the two halves of a group
  localparam int unsigned SPLIT_ADDR_W = $clog2(MC_AREA_MAX);
  localparam int unsigned SPLIT_TIME_W = 20;
  localparam int unsigned SPLIT_TIMEOUT_W = 24;
  localparam int unsigned SPLIT_VALUE_W = 8;
  localparam int unsigned SPLIT_CHECK_W = 16;
  localparam int unsigned SPLIT_AREA_W = 7;
  localparam int unsigned SPLIT_HALF_ROWS = OWNED_ROWS / 2;
  localparam logic [SPLIT_CHECK_W-1:0] SPLIT_CHECK_POLY = 16'h1021;
  localparam logic [SPLIT_CHECK_W-1:0] SPLIT_CHECK_INIT = 16'hFFFF;

  // Multicast record of an owned row, and the same record as the follower queues it
  typedef struct packed {
    logic                     valid;
    logic [SPLIT_ADDR_W-1:0]  addr;
    logic [CLASS_W-1:0]       cls;
    logic [NUM_OUTPUTS-1:0]   fanout;
  } mc_link_t;

  typedef mc_link_t follower_t;

  // Copy record of a departing follower copy, one per local output
  typedef struct packed {
    logic                     valid;
    logic [INPUT_W-1:0]       row;
    logic [SPLIT_ADDR_W-1:0]  addr;
  } copy_t;

  // Drop record of a followed row: copies of the address that never queued
  typedef struct packed {
    logic                     valid;
    logic [SPLIT_ADDR_W-1:0]  addr;
    logic [NUM_OUTPUTS-1:0]   outputs;
  } drop_t;

  // Reinit record of a followed row: outputs whose crosspoints lost copies
  typedef struct packed {
    logic                    valid;
    logic [NUM_OUTPUTS-1:0]  outputs;
  } reinit_t;

  typedef enum logic [2:0] {
    JOINT_NONE     = 3'd0,
    JOINT_START    = 3'd1,
    JOINT_APPLY    = 3'd2,
    JOINT_ABORT    = 3'd3,
    JOINT_MISMATCH = 3'd4,
    JOINT_WITHDRAW = 3'd5,
    JOINT_LINK_UP  = 3'd6
  } joint_kind_e;

  // Decision word of half 0; countdown is the number of slots to its effect
  typedef struct packed {
    joint_kind_e                 kind;
    logic [1:0]                  countdown;
    logic [SPLIT_TIME_W-1:0]     drain_time;
    logic [SPLIT_TIMEOUT_W-1:0]  drain_timeout;
    drain_op_e                   op;
    logic [PORT_W-1:0]           port;
    logic [SPLIT_VALUE_W-1:0]    value;
  } joint_decision_t;

  // Request word of half 1
  typedef struct packed {
    logic                      proposed;
    drain_op_e                 op;
    logic [PORT_W-1:0]         port;
    logic [SPLIT_VALUE_W-1:0]  value;
    logic                      ready;
  } joint_request_t;

  // Alive word, sent by both halves in every slot
  typedef struct packed {
    logic                      aligned;
    logic                      init_done;
    logic                      up;
    logic                      busy;
    logic                      half;
    logic [GROUP_W-1:0]        group;
    logic [SPLIT_CHECK_W-1:0]  check;
  } alive_t;

  localparam int unsigned MC_LINK_W = $bits(mc_link_t);
  localparam int unsigned COPY_RECORD_W = $bits(copy_t);
  localparam int unsigned DROP_RECORD_W = $bits(drop_t);
  localparam int unsigned REINIT_RECORD_W = $bits(reinit_t);
  localparam int unsigned DECISION_W = $bits(joint_decision_t);
  localparam int unsigned REQUEST_W = $bits(joint_request_t);
  localparam int unsigned ALIVE_W = $bits(alive_t);

  localparam int unsigned SPLIT_MC_CODE_W = MC_LINK_W + secded_check_bits(MC_LINK_W);
  localparam int unsigned SPLIT_COPY_CODE_W = COPY_RECORD_W + secded_check_bits(COPY_RECORD_W);
  localparam int unsigned SPLIT_DROP_CODE_W = DROP_RECORD_W + secded_check_bits(DROP_RECORD_W);
  localparam int unsigned SPLIT_REINIT_CODE_W =
      REINIT_RECORD_W + secded_check_bits(REINIT_RECORD_W);
  localparam int unsigned SPLIT_DECISION_CODE_W = DECISION_W + secded_check_bits(DECISION_W);
  localparam int unsigned SPLIT_REQUEST_CODE_W = REQUEST_W + secded_check_bits(REQUEST_W);
  localparam int unsigned SPLIT_ALIVE_CODE_W = ALIVE_W + secded_check_bits(ALIVE_W);

  // Half 0 sends a decision and half 1 a request, zero-extended, in the same drain word
  localparam int unsigned SPLIT_DRAIN_CODE_W = SPLIT_DECISION_CODE_W;

  // Link records of one half. Each field is valid one phase before its beat at the link
  // output and one phase after it at the link input. The multicast and drop fields carry
  // the lower rows in the first of their two beats and the upper rows in the second.
  typedef struct packed {
    logic [SPLIT_HALF_ROWS-1:0][SPLIT_MC_CODE_W-1:0]    mc;
    logic [SPLIT_HALF_ROWS-1:0][SPLIT_DROP_CODE_W-1:0]  drop;
    logic [OWNED_ROWS-1:0][SPLIT_REINIT_CODE_W-1:0]     reinit;
    logic [SPLIT_DRAIN_CODE_W-1:0]                      drain;
    logic [SPLIT_ALIVE_CODE_W-1:0]                      alive;
    logic [NUM_OUTPUTS-1:0][SPLIT_COPY_CODE_W-1:0]      copy;
  } split_link_t;

  // Beats of the link, one phase each
  localparam int unsigned BEAT_MC_LOW = 1;
  localparam int unsigned BEAT_MC_HIGH = 2;
  localparam int unsigned BEAT_DROP_LOW = 3;
  localparam int unsigned BEAT_DROP_HIGH = 4;
  localparam int unsigned BEAT_STATE = 5;
  localparam int unsigned BEAT_COPY = 6;

  // Cause of the last link down, as in LINK_STATUS
  typedef enum logic [2:0] {
    LINK_CAUSE_NONE     = 3'd0,
    LINK_CAUSE_ALIVE    = 3'd1,
    LINK_CAUSE_PARTNER  = 3'd2,
    LINK_CAUSE_CHECK    = 3'd3,
    LINK_CAUSE_RECORD   = 3'd4,
    LINK_CAUSE_STRAP    = 3'd5,
    LINK_CAUSE_DECISION = 3'd6
  } link_cause_e;

  // Single errors of one slot's link records, for CNT_LINK_SINGLE
  localparam int unsigned SPLIT_RECORDS = 3 * OWNED_ROWS + NUM_OUTPUTS + 2;
  localparam int unsigned SPLIT_SINGLE_W = $clog2(SPLIT_RECORDS + 1);
`endif

endpackage
