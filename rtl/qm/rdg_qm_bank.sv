// Queue bank: the 40 queues of four rows of one output column
//
// Queues are linked lists over crosspoint locations. The link memory holds one next
// pointer per location and row, the pointer memory one head and tail per queue and row,
// both with SEC-DED per row field (rdg_qm_memories, which also holds the scrubber and the
// error injector). Every slot runs one eight-phase schedule: the enqueues of the previous
// slot's arrivals at phases 0 to 5, the dequeue of this slot's decision at 4 to 7, and the
// allocations and free-list push at 7. Non-empty and last-cell flags live in flops, so the
// arbiter never waits on a memory, and so do copies of the multicast heads, which the
// multicast address manager reads for the picked class at phase 1. Crosspoints of a column
// in sub-port mode with sharing enabled also keep allocations and flags (rdg_qm_share). The
// bank runs on its own copy of the slot timer's phase and aligned flag.

`include "rdg_assert.svh"

module rdg_qm_bank
  import rdg_pkg::*;
  import rdg_qm_pkg::*;
#(
    parameter int unsigned BANK_GROUP   = 0,
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic       [SLOT_CYCLES-1:0]                                phase_i,
    input  logic       [SLOT_CYCLES-1:0]                                phase_next_i,
    input  logic                                                        aligned_i,
    input  logic                                                        aligned_next_i,
    input  arrival_t   [  BANK_ROWS-1:0]                                arrival_i,
    input  mc_alloc_t  [  BANK_ROWS-1:0]                                mc_alloc_i,
    input  port_mode_e                                                  subport_mode_i,
    input  logic       [  BANK_ROWS-1:0][     COUNT_W-1:0]              mc_area_i,
    input  decision_t                                                   decision_i,
    // The bank reads only the destination and class of the pick
    // verilator lint_off UNUSEDSIGNAL
    input  pick_t                                                       pick_i,
    // The bank reads only the unicast backlog threshold of its output
    input  mark_cfg_t                                                   mark_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [  BANK_ROWS-1:0]                                reinit_i,
    input  share_cfg_t                                                  share_cfg_i,
    input  logic       [    LIMIT_W-1:0]                                uc_limit_i,
    input  ctrl_record_t                                                ctrl_i,
    input  logic                                                        look_i,
    input  logic                                                        scrub_enable_i,
    input  inject_t                                                     inject_i,
    output logic                                                        inject_done_o,
    output logic                                                        init_done_o,
    output logic       [  BANK_ROWS-1:0][   XP_QUEUES-1:0]              nonempty_o,
    output logic       [  BANK_ROWS-1:0]                                fence_o,
    output logic       [  BANK_ROWS-1:0]                                enqueue_o,
    output logic       [  BANK_ROWS-1:0][      ADDR_W-1:0]              enqueue_addr_o,
    output logic       [  BANK_ROWS-1:0]                                violation_o,
    output logic       [  BANK_ROWS-1:0][      AREA_W-1:0]              violation_area_o,
    output logic       [  BANK_ROWS-1:0]                                fence_drop_o,
    output dequeue_t                                                    dequeue_o,
    output mc_head_t   [  BANK_ROWS-1:0]                                mc_head_o,
    output logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_count_o,
    output logic                                                        ram_single_o,
    output ram_error_t                                                  ram_double_o,
    output logic       [    COUNT_W+1:0]                                cells_lost_o,
    output share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              share_flags_o,
    output logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_mark_o,
    output logic       [  BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_clear_o
);

  localparam int unsigned BankIndex = BANK_GROUP * NUM_OUTPUTS + OUTPUT_INDEX;
  localparam int unsigned PtrAddrWidth = $clog2(XP_QUEUES);

  // Phase 7 is the last phase of the slot
  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Phase copies
  // The copies load the slot timer's next phase and aligned flag, so they equal phase_i and
  // aligned_i in every clock, and the bank's logic starts at a local register. Synthesis
  // builds the bank once as a kept module, where nothing buffers a net across its ports,
  // and the timer's one register behind 256 banks then missed the clock. The copies carry
  // keep so that a flat build does not join them again, and they reset as the timer does.
  (* keep *) logic [SLOT_CYCLES-1:0] phase_q;
  (* keep *) logic                   aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= SLOT_CYCLES'(1);
      aligned_q <= 1'b0;
    end else begin
      phase_q   <= phase_next_i;
      aligned_q <= aligned_next_i;
    end
  end

  `RDG_ASSERT(a_phase_copy, phase_q == phase_i && aligned_q == aligned_i, clk_i, rst_ni)
  `RDG_ASSERT(a_phase_copy_in_reset,
              !rst_ni ##1 1'b1 |-> phase_q == phase_i && aligned_q == aligned_i, clk_i, 1'b1)

  // Init sweep
  logic [INIT_W-1:0] init_word_q;
  logic              init_done_q;
  logic              active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_word_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_word_q <= init_word_q + INIT_W'(1);
      init_done_q <= init_word_q == INIT_W'(INIT_WORDS - 1);
    end
  end

  assign init_done_o = init_done_q;
  assign active = init_done_q && aligned_q;

  // Copies of the configuration
  // The sub-port mode and the multicast areas change only while the crosspoint is idle
  // (in a drain, or before traffic), so the bank works from registered copies one clock
  // late. Their broadcast to every bank of a column or row then ends at these flops, and
  // the allocation starts at a local register and a compare.
  port_mode_e port_mode_q;
  logic [BANK_ROWS-1:0][COUNT_W-1:0] unicast_size_d, unicast_size_q;
  logic [BANK_ROWS-1:0][COUNT_W-1:0] area_size_d, area_size_q;
  logic [BANK_ROWS-1:0] area_move;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_size
    assign unicast_size_d[row] = COUNT_W'(XP_DEPTH) - mc_area_i[row];
    assign area_size_d[row] = area_size(subport_mode_i, mc_area_i[row]);
    assign area_move[row] = unicast_size_d[row] != unicast_size_q[row];
  end

  share_cfg_t         share_cfg_q;
  logic [LIMIT_W-1:0] uc_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_mode_q    <= MODE_PORT;
      unicast_size_q <= '0;
      area_size_q    <= '0;
      share_cfg_q    <= '0;
      uc_limit_q     <= '0;
    end else begin
      port_mode_q    <= subport_mode_i;
      unicast_size_q <= unicast_size_d;
      area_size_q    <= area_size_d;
      share_cfg_q    <= share_cfg_i;
      uc_limit_q     <= uc_limit_i;
    end
  end

  // Sharing settings of each crosspoint, and a change of any of them in this clock
  logic                              sharing;
  logic [BANK_ROWS-1:0][ALLOC_W-1:0] guarantee;
  logic [BANK_ROWS-1:0]              settings_change;
  logic                              column_change;

  assign sharing = shares(port_mode_q, share_cfg_q);
  assign column_change = subport_mode_i != port_mode_q || share_cfg_i != share_cfg_q
                      || uc_limit_i != uc_limit_q;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_share_cfg
    assign guarantee[row] = share_guarantee(share_cfg_q, COUNT_W'(XP_DEPTH) - unicast_size_q[row],
                                            uc_limit_q);
    assign settings_change[row] = column_change || area_move[row];
  end

  // Flag of one queue; an index past the last queue reads zero
  function automatic logic flag_of(logic [XP_QUEUES-1:0] flags, logic [QUEUE_W-1:0] queue);
    logic flag;
    flag = 1'b0;
    for (int index = 0; index < XP_QUEUES; index++) begin
      if (queue == QUEUE_W'(index)) begin
        flag = flags[index];
      end
    end
    return flag;
  endfunction

  // Flags, fences and pipeline registers
  logic [BANK_ROWS-1:0][XP_QUEUES-1:0] nonempty_q, nonempty_d;
  logic [BANK_ROWS-1:0][XP_QUEUES-1:0] last_q, last_d;
  logic [BANK_ROWS-1:0] fence_q, fence_d;

  logic                                           enq_link_valid_q;
  logic       [  BANK_ROW_W-1:0]                  enq_link_row_q;
  logic       [      ADDR_W-1:0]                  enq_link_addr_q;
  logic       [      ADDR_W-1:0]                  enq_link_data_q;

  logic       [   BANK_ROWS-1:0]                  enq_valid_q;
  logic       [   BANK_ROWS-1:0][    QUEUE_W-1:0] enq_queue_q;
  logic       [   BANK_ROWS-1:0][     ADDR_W-1:0] enq_addr_q;
  logic       [   BANK_ROWS-1:0]                  enq_was_empty_q;

  logic                                           dec_valid_q;
  logic       [  BANK_ROW_W-1:0]                  dec_row_q;
  logic       [     QUEUE_W-1:0]                  dec_queue_q;
  logic                                           dec_last_q;
  logic                                           dec_discard_q;
  cell_type_e                                     dec_type_q;
  logic       [   SUBPORT_W-1:0]                  dec_subport_q;
  logic       [     CLASS_W-1:0]                  dec_cls_q;
  logic                                           dec_contended_q;
  logic                                           dec_lend_q;
  logic                                           dec_take_q;
  logic                                           deq_backlog_q;
  logic                                           deq_ok_q;
  logic                                           deq_ptr_single_q;
  logic       [      ADDR_W-1:0]                  deq_head_q;
  logic       [      ADDR_W-1:0]                  deq_tail_q;
  dequeue_t                                       dequeue_q;

  logic       [   BANK_ROWS-1:0][     ADDR_W-1:0] free_next_q;

  // Memory ports, decoded read data and scrubber state
  logic                                           link_rd_en;
  logic       [      ADDR_W-1:0]                  link_rd_addr;
  logic                                           link_wr_en;
  logic       [      ADDR_W-1:0]                  link_wr_addr;
  logic       [  BANK_ROW_W-1:0]                  link_wr_row;
  logic       [ LINK_DATA_W-1:0]                  link_wr_data;
  logic                                           link_rd_valid;
  logic       [   BANK_ROWS-1:0][LINK_DATA_W-1:0] link_field;
  logic       [   BANK_ROWS-1:0]                  link_single;
  logic       [   BANK_ROWS-1:0]                  link_double;
  logic                                           link_scrub_data;
  logic                                           link_scrub_write;
  logic       [      ADDR_W-1:0]                  link_scrub_addr;

  logic                                           ptr_rd_en;
  logic       [PtrAddrWidth-1:0]                  ptr_rd_addr;
  logic                                           ptr_wr_en;
  logic       [PtrAddrWidth-1:0]                  ptr_wr_addr;
  logic       [  BANK_ROW_W-1:0]                  ptr_wr_row;
  logic       [  PTR_DATA_W-1:0]                  ptr_wr_data;
  logic                                           ptr_rd_valid;
  logic       [   BANK_ROWS-1:0][ PTR_DATA_W-1:0] ptr_field;
  logic       [   BANK_ROWS-1:0]                  ptr_single;
  logic       [   BANK_ROWS-1:0]                  ptr_double;
  logic                                           ptr_scrub_data;
  logic                                           ptr_scrub_write;
  logic       [PtrAddrWidth-1:0]                  ptr_scrub_addr;
  logic       [   BANK_ROWS-1:0][     ADDR_W-1:0] ptr_head;
  logic       [   BANK_ROWS-1:0][     ADDR_W-1:0] ptr_tail;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_ptr_field
    assign ptr_head[row] = ptr_field[row][PTR_DATA_W-1-:ADDR_W];
    assign ptr_tail[row] = ptr_field[row][ADDR_W-1:0];
  end

  // Read data of this clock, by the phase of its read
  logic [BANK_ROWS-1:0] enq_data;
  logic [BANK_ROWS-1:0] prefetch_data;
  logic                 deq_ptr_data;
  logic                 deq_link_data;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_data
    assign enq_data[row] = phase_q[row+1] && ptr_rd_valid;
    assign prefetch_data[row] = phase_q[row+1] && link_rd_valid;
  end

  assign deq_ptr_data  = phase_q[5] && ptr_rd_valid;
  assign deq_link_data = phase_q[LastPhase] && link_rd_valid;

  // Arrivals at phase 7
  logic                                alloc;
  logic [BANK_ROWS-1:0]                uc_request;
  logic [BANK_ROWS-1:0][SUBPORT_W-1:0] uc_subport;
  logic [BANK_ROWS-1:0]                uc_grant;
  logic [BANK_ROWS-1:0][   ADDR_W-1:0] uc_addr;
  logic [BANK_ROWS-1:0]                uc_fence_drop;
  logic [BANK_ROWS-1:0]                mc_request;
  logic [BANK_ROWS-1:0]                mc_grant;
  logic [BANK_ROWS-1:0][  QUEUE_W-1:0] arrival_queue;
  logic [BANK_ROWS-1:0][  QUEUE_W-1:0] arrival_mc_queue;
  logic [BANK_ROWS-1:0][  QUEUE_W-1:0] arrival_uc_queue;
  logic [BANK_ROWS-1:0]                closed;

  assign alloc  = phase_q[LastPhase] && active;

  // A crosspoint being reinitialized takes no arrival in that clock, as if fenced
  assign closed = fence_q | reinit_i;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_arrival
    logic here;
    assign here = arrival_i[row].valid && arrival_i[row].fanout[OUTPUT_INDEX];
    assign uc_request[row] = here && arrival_i[row].cell_type == CELL_UNICAST;
    assign mc_request[row] = here && arrival_i[row].cell_type == CELL_MULTICAST
                          && mc_alloc_i[row].valid;
    assign uc_subport[row] = (port_mode_q == MODE_SUBPORT) ? arrival_i[row].subport : '0;
    assign mc_grant[row] = alloc && mc_request[row] && !closed[row];
    assign arrival_mc_queue[row] = mc_queue(arrival_i[row].cls);
    assign arrival_uc_queue[row] = uc_queue(uc_subport[row], arrival_i[row].cls);
    assign arrival_queue[row] = (arrival_i[row].cell_type == CELL_MULTICAST)
                              ? arrival_mc_queue[row] : arrival_uc_queue[row];
    assign enqueue_o[row] = uc_grant[row] || mc_grant[row];
    assign enqueue_addr_o[row] = mc_request[row] ? mc_alloc_i[row].addr : uc_addr[row];
    assign fence_drop_o[row] = uc_fence_drop[row] || (alloc && mc_request[row] && closed[row]);
  end

  // Unicast allocation
  logic [ BANK_ROWS-1:0]              prefetch;
  logic [ BANK_ROWS-1:0][ ADDR_W-1:0] free_head;
  logic                               departure_push;
  logic                               push_write;
  logic [BANK_ROW_W-1:0]              push_row;
  logic [    ADDR_W-1:0]              push_addr;
  logic [    ADDR_W-1:0]              push_data;

  logic [ BANK_ROWS-1:0][COUNT_W+1:0] occupancy;
  logic [ BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_next;
  logic [ BANK_ROWS-1:0][NUM_SUBPORTS-1:0][ALLOC_W-1:0] allocation;

  // A discarded cell leaves and frees its location like any other
  assign departure_push = phase_q[LastPhase] && active && dequeue_q.valid
                && dequeue_q.cell_type == CELL_UNICAST;

  rdg_ucam u_ucam (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc),
      .subport_mode_i   (port_mode_q),
      .mc_area_i        (mc_area_i),
      .unicast_size_i   (unicast_size_q),
      .area_size_i      (area_size_q),
      .share_i          (sharing),
      .allocation_i     (allocation),
      .fence_i          (closed),
      .reinit_i         (reinit_i),
      .area_move_i      (area_move),
      .occupancy_o      (occupancy),
      .area_count_o     (area_count_o),
      .area_next_o      (area_next),
      .request_i        (uc_request),
      .request_subport_i(uc_subport),
      .grant_o          (uc_grant),
      .grant_addr_o     (uc_addr),
      .violation_o      (violation_o),
      .violation_area_o (violation_area_o),
      .fence_drop_o     (uc_fence_drop),
      .prefetch_o       (prefetch),
      .free_head_o      (free_head),
      .free_next_i      (free_next_q),
      .release_i        (departure_push),
      .release_row_i    (dec_row_q),
      .release_subport_i(dec_subport_q),
      .release_addr_i   (dequeue_q.addr),
      .link_write_o     (push_write),
      .link_write_row_o (push_row),
      .link_write_addr_o(push_addr),
      .link_write_data_o(push_data)
  );

  // Decision at phase 4
  logic                  decide_here;
  logic                  decide;
  logic [BANK_ROW_W-1:0] decide_row;
  logic [   QUEUE_W-1:0] decide_queue;
  logic [   QUEUE_W-1:0] decide_mc_queue;
  logic [   QUEUE_W-1:0] decide_uc_queue;
  logic [ SUBPORT_W-1:0] decide_subport;

  assign decide_row = decision_i.row[BANK_ROW_W-1:0];
  assign decide_subport = (port_mode_q == MODE_SUBPORT) ? decision_i.subport : '0;
  assign decide_mc_queue = mc_queue(decision_i.cls);
  assign decide_uc_queue = uc_queue(decide_subport, decision_i.cls);
  assign decide_queue = (decision_i.cell_type == CELL_MULTICAST) ? decide_mc_queue
                                                                  : decide_uc_queue;
  assign decide_here = phase_q[4] && active && decision_i.valid
                    && 32'(decision_i.row >> BANK_ROW_W) == BANK_GROUP;
  assign decide = decide_here && flag_of(nonempty_q[decide_row], decide_queue);

  // Enqueue write data of the row whose pointer read returns in this clock
  logic                  enq_write;
  logic [BANK_ROW_W-1:0] enq_row;
  logic                  enq_ptr_bad;
  logic [    ADDR_W-1:0] enq_head;
  logic                  enq_links;

  always_comb begin
    enq_row = '0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (phase_q[row+1]) begin
        enq_row = BANK_ROW_W'(row);
      end
    end
  end

  assign enq_write = active && |phase_q[BANK_ROWS:1] && enq_valid_q[enq_row];
  assign enq_ptr_bad = !enq_was_empty_q[enq_row] && enq_data[enq_row] && ptr_double[enq_row];
  assign enq_head = enq_was_empty_q[enq_row] ? enq_addr_q[enq_row] : ptr_head[enq_row];
  assign enq_links = active && |phase_q[BANK_ROWS+1:2] && enq_link_valid_q;

  // Dequeue: link read at 6 from the registered head, new head written at 7. A pointer
  // or link word with a double error is still written, so that no decode result
  // reaches a write enable; its crosspoint is fenced in the same clock.
  logic              deq_follow;
  logic              deq_rewrite;
  logic              deq_refresh;
  logic [ADDR_W-1:0] deq_next;

  assign deq_follow = phase_q[6] && active && deq_ok_q && !dec_last_q;
  assign deq_next = link_field[dec_row_q];
  assign deq_rewrite = phase_q[LastPhase] && active && deq_ok_q && !dec_last_q;
  assign deq_refresh = deq_rewrite && deq_link_data && !link_double[dec_row_q];

  // Functional memory requests
  // Decoded read data reaches only write data, never an address or write enable, because
  // the path through the decoder and the memory wrapper's write control would not fit
  // one clock.
  always_comb begin
    ptr_rd_en   = 1'b0;
    ptr_rd_addr = '0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (phase_q[row] && enq_valid_q[row] && !enq_was_empty_q[row]) begin
        ptr_rd_en   = 1'b1;
        ptr_rd_addr = PtrAddrWidth'(enq_queue_q[row]);
      end
    end
    if (decide_here) begin
      ptr_rd_en   = 1'b1;
      ptr_rd_addr = PtrAddrWidth'(decide_queue);
    end
  end

  assign ptr_wr_en = enq_write || deq_rewrite;
  assign ptr_wr_addr = deq_rewrite ? PtrAddrWidth'(dec_queue_q)
                                   : PtrAddrWidth'(enq_queue_q[enq_row]);
  assign ptr_wr_row = deq_rewrite ? dec_row_q : enq_row;
  assign ptr_wr_data = deq_rewrite ? {deq_next, deq_tail_q} : {enq_head, enq_addr_q[enq_row]};

  always_comb begin
    link_rd_en   = 1'b0;
    link_rd_addr = '0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      if (phase_q[row] && prefetch[row]) begin
        link_rd_en   = 1'b1;
        link_rd_addr = free_head[row];
      end
    end
    if (deq_follow) begin
      link_rd_en   = 1'b1;
      link_rd_addr = deq_head_q;
    end
  end

  assign link_wr_en   = enq_links || push_write;
  assign link_wr_addr = push_write ? push_addr : enq_link_addr_q;
  assign link_wr_row  = push_write ? push_row : enq_link_row_q;
  assign link_wr_data = push_write ? push_data : enq_link_data_q;

  // Memories
  rdg_qm_memories #(
      .BANK_INDEX(BankIndex)
  ) u_memories (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase_q),
      .active_i          (active),
      .scrub_enable_i    (scrub_enable_i),
      .init_done_i       (init_done_q),
      .init_word_i       (init_word_q),
      .inject_i          (inject_i),
      .inject_done_o     (inject_done_o),
      .ptr_rd_en_i       (ptr_rd_en),
      .ptr_rd_addr_i     (ptr_rd_addr),
      .ptr_wr_en_i       (ptr_wr_en),
      .ptr_wr_addr_i     (ptr_wr_addr),
      .ptr_wr_row_i      (ptr_wr_row),
      .ptr_wr_data_i     (ptr_wr_data),
      .ptr_rd_valid_o    (ptr_rd_valid),
      .ptr_field_o       (ptr_field),
      .ptr_single_o      (ptr_single),
      .ptr_double_o      (ptr_double),
      .ptr_scrub_data_o  (ptr_scrub_data),
      .ptr_scrub_write_o (ptr_scrub_write),
      .ptr_scrub_addr_o  (ptr_scrub_addr),
      .link_rd_en_i      (link_rd_en),
      .link_rd_addr_i    (link_rd_addr),
      .link_wr_en_i      (link_wr_en),
      .link_wr_addr_i    (link_wr_addr),
      .link_wr_row_i     (link_wr_row),
      .link_wr_data_i    (link_wr_data),
      .link_rd_valid_o   (link_rd_valid),
      .link_field_o      (link_field),
      .link_single_o     (link_single),
      .link_double_o     (link_double),
      .link_scrub_data_o (link_scrub_data),
      .link_scrub_write_o(link_scrub_write),
      .link_scrub_addr_o (link_scrub_addr)
  );

  // Unicast backlog of the decided cell's area
  // The area counts change only at the end of phase 7, so in phase 5 they still hold the
  // state at the decision's sample point, before this slot's allocations and departure. A
  // multicast decision reads area 0 here, and its record drops the compare.
  localparam int unsigned BacklogWidth = (COUNT_W > MARK_THRESHOLD_W) ? COUNT_W : MARK_THRESHOLD_W;

  logic [COUNT_W-1:0] backlog_count;
  logic               backlog_reached;

  assign backlog_count = area_count_o[dec_row_q][dec_subport_q];
  assign backlog_reached = mark_cfg_i.uc_backlog != '0
      && BacklogWidth'(backlog_count) >= BacklogWidth'(mark_cfg_i.uc_backlog);

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_valid_q <= '0;
      enq_queue_q <= '0;
      enq_addr_q <= '0;
      enq_was_empty_q <= '0;
      dec_valid_q <= 1'b0;
      dec_row_q <= '0;
      dec_queue_q <= '0;
      dec_last_q <= 1'b0;
      dec_discard_q <= 1'b0;
      dec_type_q <= CELL_UNICAST;
      dec_subport_q <= '0;
      dec_cls_q <= '0;
      dec_contended_q <= 1'b0;
      dec_lend_q <= 1'b0;
      dec_take_q <= 1'b0;
      deq_backlog_q <= 1'b0;
      enq_link_valid_q <= 1'b0;
      enq_link_row_q <= '0;
      enq_link_addr_q <= '0;
      enq_link_data_q <= '0;
      deq_ok_q <= 1'b0;
      deq_ptr_single_q <= 1'b0;
      deq_head_q <= '0;
      deq_tail_q <= '0;
      dequeue_q <= '0;
      free_next_q <= '0;
    end else begin
      // Link write of the row whose pointer came back, one clock later
      enq_link_valid_q <= enq_write && !enq_was_empty_q[enq_row] && !enq_ptr_bad;
      enq_link_row_q   <= enq_row;
      enq_link_addr_q  <= ptr_tail[enq_row];
      enq_link_data_q  <= enq_addr_q[enq_row];

      if (phase_q[LastPhase]) begin
        for (int row = 0; row < BANK_ROWS; row++) begin
          enq_valid_q[row] <= enqueue_o[row];
          enq_queue_q[row] <= arrival_queue[row];
          enq_addr_q[row] <= enqueue_addr_o[row];
          enq_was_empty_q[row] <= !flag_of(nonempty_q[row], arrival_queue[row]);
        end
      end

      if (phase_q[4]) begin
        dec_valid_q <= decide;
        dec_row_q <= decide_row;
        dec_queue_q <= decide_queue;
        dec_last_q <= flag_of(last_q[decide_row], decide_queue);
        dec_discard_q <= decision_i.discard;
        dec_type_q <= decision_i.cell_type;
        dec_subport_q <= (decision_i.cell_type == CELL_MULTICAST) ? '0 : decide_subport;
        dec_cls_q <= decision_i.cls;
        dec_contended_q <= decision_i.contended;
        dec_lend_q <= decision_i.lend;
        dec_take_q <= decision_i.take;
      end

      if (phase_q[5]) begin
        deq_ok_q <= dec_valid_q && deq_ptr_data && !ptr_double[dec_row_q];
        deq_ptr_single_q <= ptr_single[dec_row_q];
        deq_head_q <= ptr_head[dec_row_q];
        deq_tail_q <= ptr_tail[dec_row_q];
        deq_backlog_q <= backlog_reached;
      end

      // Dequeue record, valid during phase 7
      if (phase_q[6]) begin
        dequeue_q <= '0;
        if (deq_ok_q) begin
          dequeue_q.valid <= 1'b1;
          dequeue_q.discard <= dec_discard_q;
          dequeue_q.cell_type <= dec_type_q;
          dequeue_q.row <= INPUT_W'(BANK_GROUP * BANK_ROWS) + INPUT_W'(dec_row_q);
          dequeue_q.subport <= dec_subport_q;
          dequeue_q.cls <= dec_cls_q;
          dequeue_q.addr <= deq_head_q;
          dequeue_q.contended <= dec_contended_q;
          dequeue_q.last <= dec_last_q;
          dequeue_q.uc_backlog <= dec_type_q == CELL_UNICAST && !dec_last_q && deq_backlog_q;
        end
      end else if (phase_q[LastPhase]) begin
        dequeue_q <= '0;
      end

      for (int row = 0; row < BANK_ROWS; row++) begin
        if (prefetch_data[row]) begin
          free_next_q[row] <= link_field[row];
        end
      end
    end
  end

  assign dequeue_o = dequeue_q;

  // Multicast heads
  // The pointer memory is read for the decided queue only at phase 4, too late for the
  // multicast release, so the heads of the multicast queues are kept here as well. They
  // change at phase 7, with the new head of a departure or the address of an arrival to an
  // empty queue, and at phase 1 the picked class of each row goes out, registered.
  // Multicast addresses lie below MC_AREA_MAX, so the copies drop the upper address bits
  localparam int unsigned McAddrWidth = (MC_AREA_MAX > 1) ? $clog2(MC_AREA_MAX) : 1;

  logic [BANK_ROWS-1:0][MC_QUEUES-1:0][McAddrWidth-1:0] mc_head_q;
  mc_head_t [BANK_ROWS-1:0]                         mc_head_out_q;
  logic                                             head_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_head_q <= '0;
    end else begin
      if (deq_rewrite && dec_type_q == CELL_MULTICAST) begin
        mc_head_q[dec_row_q][dec_cls_q] <= McAddrWidth'(deq_next);
      end
      for (int row = 0; row < BANK_ROWS; row++) begin
        if (mc_grant[row] && !flag_of(nonempty_q[row], arrival_mc_queue[row])) begin
          mc_head_q[row][arrival_i[row].cls] <= McAddrWidth'(mc_alloc_i[row].addr);
        end
      end
    end
  end

  assign head_pick = phase_q[1] && active && pick_i.valid && pick_i.cell_type == CELL_MULTICAST;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_head_out_q <= '0;
    end else if (phase_q[1]) begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        mc_head_out_q[row].valid <= head_pick && !fence_q[row]
            && flag_of(nonempty_q[row], mc_queue(pick_i.cls));
        mc_head_out_q[row].addr <= ADDR_W'(mc_head_q[row][pick_i.cls]);
      end
    end
  end

  assign mc_head_o = mc_head_out_q;

  // Flags
  always_comb begin
    nonempty_d = nonempty_q;
    last_d = last_q;

    if (decide && flag_of(last_q[decide_row], decide_queue)) begin
      nonempty_d[decide_row][decide_queue] = 1'b0;
    end

    if (deq_refresh) begin
      last_d[dec_row_q][dec_queue_q] = deq_next == deq_tail_q;
    end

    for (int row = 0; row < BANK_ROWS; row++) begin
      if (enqueue_o[row]) begin
        nonempty_d[row][arrival_queue[row]] = 1'b1;
        last_d[row][arrival_queue[row]] = !flag_of(nonempty_q[row], arrival_queue[row]);
      end
      if (reinit_i[row]) begin
        nonempty_d[row] = '0;
        last_d[row] = '0;
      end
    end
  end

  // Errors found in this clock
  logic [BANK_ROWS-1:0] ptr_bad;
  logic [BANK_ROWS-1:0] link_bad;
  logic [          3:0] single_found;

  // A single error counts when its field is written back
  assign single_found[0] = enq_write && !enq_was_empty_q[enq_row] && enq_data[enq_row]
                        && ptr_single[enq_row] && !ptr_double[enq_row];
  assign single_found[1] = deq_rewrite && deq_ptr_single_q;
  assign single_found[2] = ptr_scrub_write && |(ptr_single & ~ptr_double);
  assign single_found[3] = link_scrub_write && |(link_single & ~link_double);

  rdg_qm_report #(
      .BANK_GROUP  (BANK_GROUP),
      .OUTPUT_INDEX(OUTPUT_INDEX)
  ) u_report (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (active),
      .fence_i          (fence_q),
      .enq_ptr_bad_i    (enq_ptr_bad),
      .enq_row_i        (enq_row),
      .enq_queue_i      (enq_queue_q[enq_row]),
      .deq_ptr_bad_i    (deq_ptr_data && dec_valid_q && ptr_double[dec_row_q]),
      .deq_link_bad_i   (deq_link_data && deq_ok_q && !dec_last_q && link_double[dec_row_q]),
      .dec_row_i        (dec_row_q),
      .dec_queue_i      (dec_queue_q),
      .deq_head_i       (deq_head_q),
      .prefetch_bad_i   (prefetch_data & link_double),
      .free_head_i      (free_head),
      .ptr_scrub_data_i (ptr_scrub_data),
      .ptr_scrub_addr_i (ptr_scrub_addr),
      .ptr_double_i     (ptr_double),
      .link_scrub_data_i(link_scrub_data),
      .link_scrub_addr_i(link_scrub_addr),
      .link_double_i    (link_double),
      .single_found_i   (single_found),
      .ptr_bad_o        (ptr_bad),
      .link_bad_o       (link_bad),
      .ram_single_o     (ram_single_o),
      .ram_double_o     (ram_double_o)
  );

  assign fence_d = (fence_q | ((ptr_bad | link_bad) & {BANK_ROWS{active}})) & ~reinit_i;

  // Multicast cells per crosspoint, for the count of cells lost at a reinit
  logic [BANK_ROWS-1:0][COUNT_W-1:0] mc_cells_q, mc_cells_d;
  logic [BANK_ROWS-1:0] uc_leaving;
  logic [BANK_ROWS-1:0] mc_leaving;
  logic [COUNT_W+1:0] cells_lost_d, cells_lost_q;

  always_comb begin
    mc_cells_d   = mc_cells_q;
    cells_lost_d = '0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      uc_leaving[row] = departure_push && dec_row_q == BANK_ROW_W'(row);
      mc_leaving[row] = phase_q[LastPhase] && active && dequeue_q.valid
                     && dequeue_q.cell_type == CELL_MULTICAST && dec_row_q == BANK_ROW_W'(row);
      mc_cells_d[row] = mc_cells_q[row] + COUNT_W'(mc_grant[row]) - COUNT_W'(mc_leaving[row]);
      if (reinit_i[row]) begin
        // Only a fenced crosspoint loses cells. A cell that departs in this clock is not lost.
        if (fence_q[row]) begin
          cells_lost_d = cells_lost_d + (COUNT_W + 2)'(occupancy[row])
                       - (COUNT_W + 2)'(uc_leaving[row]) + (COUNT_W + 2)'(mc_cells_q[row])
                       - (COUNT_W + 2)'(mc_leaving[row]);
        end
        mc_cells_d[row] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_cells_q   <= '0;
      cells_lost_q <= '0;
    end else begin
      mc_cells_q   <= mc_cells_d;
      cells_lost_q <= cells_lost_d;
    end
  end

  assign cells_lost_o = cells_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      last_q <= '0;
      fence_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
      last_q <= last_d;
      fence_q <= fence_d;
    end
  end

  assign nonempty_o = nonempty_q;
  assign fence_o = fence_q;

  // Allocations, flags and recall marks
  // A decision's flags count even when its dequeue is refused at a fence, because the
  // ingress credit manager has made its record from the decision alone.
  rdg_qm_share #(
      .BANK_GROUP  (BANK_GROUP),
      .OUTPUT_INDEX(OUTPUT_INDEX)
  ) u_share (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_q),
      .active_i        (active),
      .share_i         (sharing),
      .shift_i         (share_cfg_q.shift),
      .limit_i         (uc_limit_q),
      .unicast_size_i  (unicast_size_q),
      .guarantee_i     (guarantee),
      .change_i        (settings_change),
      .reinit_i        (reinit_i),
      .ctrl_i          (ctrl_i),
      .depart_i        (dec_valid_q && dec_type_q == CELL_UNICAST),
      .depart_row_i    (dec_row_q),
      .depart_subport_i(dec_subport_q),
      .depart_lend_i   (dec_lend_q),
      .depart_take_i   (dec_take_q),
      .arrive_i        (uc_grant),
      .arrive_subport_i(uc_subport),
      .area_count_i    (area_count_o),
      .area_next_i     (area_next),
      .look_i          (look_i),
      .alloc_o         (allocation),
      .share_flags_o   (share_flags_o),
      .recall_mark_o   (recall_mark_o),
      .recall_clear_o  (recall_clear_o)
  );

  // Schedule checks
  logic last_cell_read;
  logic enqueue_meets_dequeue;

  assign last_cell_read = deq_ptr_data && dec_valid_q && dec_last_q && !ptr_double[dec_row_q];
  assign enqueue_meets_dequeue = deq_ptr_data && dec_valid_q && enq_valid_q[dec_row_q]
                              && enq_queue_q[dec_row_q] == dec_queue_q;

  // Nothing uses the configuration in the clock its copy is stale
  logic                 mode_settling;
  logic [BANK_ROWS-1:0] size_settling;
  logic [BANK_ROWS-1:0] uc_open_request;

  assign mode_settling   = subport_mode_i != port_mode_q;
  assign uc_open_request = {BANK_ROWS{alloc}} & uc_request & ~closed;

  `RDG_ASSERT(
      a_mode_idle,
      mode_settling |-> uc_open_request == '0 && !departure_push && !(decide_here && decision_i.cell_type == CELL_UNICAST),
      clk_i, rst_ni)

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_size_check
    assign size_settling[row] = area_move[row] || area_size_d[row] != area_size_q[row];
    `RDG_ASSERT(a_size_idle, size_settling[row] |-> !uc_open_request[row], clk_i, rst_ni)
  end

  `RDG_ASSERT(a_decision_nonempty, decide_here |-> decide, clk_i, rst_ni)
  `RDG_ASSERT(a_phase_onehot, $onehot0(phase_q), clk_i, rst_ni)
  `RDG_ASSERT(a_reinit_at_phase7, reinit_i != '0 |-> phase_q[LastPhase], clk_i, rst_ni)
  `RDG_ASSERT(a_one_link_writer, !(enq_links && push_write), clk_i, rst_ni)
  `RDG_ASSERT(a_one_ptr_writer, !(enq_write && deq_rewrite), clk_i, rst_ni)
  `RDG_ASSERT(a_dequeue_link_back, deq_rewrite |-> deq_link_data, clk_i, rst_ni)
  `RDG_ASSERT(a_last_means_head_is_tail,
              last_cell_read |-> ptr_head[dec_row_q] == ptr_tail[dec_row_q], clk_i, rst_ni)
  `RDG_ASSERT(a_enqueue_read_back, enq_write && !enq_was_empty_q[enq_row] |-> enq_data[enq_row],
              clk_i, rst_ni)
  // The copy of a multicast head matches the pointer memory wherever both are good
  `RDG_ASSERT(a_mc_head_copy,
              deq_ptr_data && dec_valid_q && dec_type_q == CELL_MULTICAST && !ptr_double[dec_row_q]
              && !fence_q[dec_row_q] |-> ptr_head[dec_row_q] == ADDR_W'(mc_head_q[dec_row_q][dec_cls_q]),
              clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_dequeue_known, dequeue_q, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_flags_known, {nonempty_q, last_q, fence_q}, clk_i, rst_ni)
  `RDG_COVER(c_enqueue_meets_dequeue, enqueue_meets_dequeue, clk_i, rst_ni)
  `RDG_COVER(c_ptr_scrub_fix, ptr_scrub_write && |ptr_single, clk_i, rst_ni)
  `RDG_COVER(c_link_scrub_fix, link_scrub_write && |link_single, clk_i, rst_ni)
  `RDG_COVER(c_discard, dequeue_q.valid && dequeue_q.discard, clk_i, rst_ni)
  `RDG_COVER(c_mark_uc_backlog, dequeue_q.valid && dequeue_q.uc_backlog, clk_i, rst_ni)
  `RDG_COVER(
      c_mark_last_blocks,
      dequeue_q.valid && dequeue_q.cell_type == CELL_UNICAST && dequeue_q.last && deq_backlog_q,
      clk_i, rst_ni)

endmodule
