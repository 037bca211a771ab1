// Queue manager: one queue bank per four input rows and output column
//
// Arrivals are broadcast to every bank of their rows, and each bank takes the ones whose
// fan-out names its column. Every bank of a column reads its own register copy of the
// column's decision, and only the bank of the decided row acts on one. Store commands and
// arrival events are gathered here and registered at the end of phase 7. The store commands
// are held through any waiting clocks to the end of phase 0, and the events last the one
// clock after phase 7. A drain reinitializes crosspoints at phase 7, and each bank reports
// the cells it lost. The ingress credit manager looks up the area counters of one crosspoint
// per slot. The recall unit tells every bank when to look, gathers their marks and offers
// the next marked domain to the drain sequencer. Each bank keeps its own copy of the slot
// timer's phase and aligned flag, loaded from the timer's next values.

`include "rdg_assert.svh"

module rdg_qm
  import rdg_pkg::*;
  import rdg_qm_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic       [ SLOT_CYCLES-1:0]                                phase_i,
    input  logic       [ SLOT_CYCLES-1:0]                                phase_next_i,
    input  logic                                                         aligned_i,
    input  logic                                                         aligned_next_i,
    input  arrival_t   [  NUM_INPUTS-1:0]                                arrival_i,
    input  mc_alloc_t  [  NUM_INPUTS-1:0]                                mc_alloc_i,
    input  port_mode_e [ NUM_OUTPUTS-1:0]                                subport_mode_i,
    input  logic       [  NUM_INPUTS-1:0][   COUNT_W-1:0]                mc_area_i,
    input  decision_t  [ NUM_OUTPUTS-1:0][NUM_BANK_GROUPS-1:0]           decision_i,
    input  pick_t      [ NUM_OUTPUTS-1:0]                                pick_i,
    input  mark_cfg_t  [ NUM_OUTPUTS-1:0]                                mark_cfg_i,
    input  logic       [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]                reinit_i,
    input  logic                                                         scrub_enable_i,
    input  occ_query_t                                                   occ_query_i,
    input  share_cfg_t [ NUM_OUTPUTS-1:0]                                share_cfg_i,
    input  logic       [ NUM_OUTPUTS-1:0][   LIMIT_W-1:0]                uc_limit_i,
    input  logic       [RECALL_IDLE_W-1:0]                               recall_idle_i,
    input  logic                                                         recall_idle_write_i,
    input  ctrl_record_t                                                 ctrl_i,
    input  logic                                                         recall_taken_i,
    input  inject_t                                                      inject_i,
    output logic                                                         inject_done_o,
    output logic                                                         init_done_o,
    output logic       [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_o,
    output logic       [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]                fence_o,
    output store_cmd_t [  NUM_INPUTS-1:0]                                store_o,
    output dequeue_t   [ NUM_OUTPUTS-1:0]                                dequeue_o,
    output mc_head_t   [ NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]                mc_head_o,
    output logic       [  NUM_INPUTS-1:0]                                accepted_o,
    output violation_t [  NUM_INPUTS-1:0]                                violation_o,
    output logic       [  NUM_INPUTS-1:0]                                fence_drop_o,
    output logic       [   NUM_BANKS-1:0]                                ram_single_o,
    output ram_error_t [   NUM_BANKS-1:0]                                ram_double_o,
    output logic       [   NUM_BANKS-1:0][   COUNT_W+1:0]                cells_lost_o,
    output logic       [NUM_SUBPORTS-1:0][   COUNT_W-1:0]                uc_occupancy_o,
    output share_flags_t [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] share_flags_o,
    output recall_t                                                      recall_o
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Bank outputs, by row and column
  logic     [ NUM_INPUTS-1:0][    NUM_OUTPUTS-1:0]                                enqueue;
  logic     [ NUM_INPUTS-1:0][    NUM_OUTPUTS-1:0][      ADDR_W-1:0]              enqueue_addr;
  logic     [ NUM_INPUTS-1:0][    NUM_OUTPUTS-1:0]                                violation;
  logic     [ NUM_INPUTS-1:0][    NUM_OUTPUTS-1:0][      AREA_W-1:0]              violation_area;
  logic     [ NUM_INPUTS-1:0][    NUM_OUTPUTS-1:0]                                fence_drop;
  logic     [NUM_OUTPUTS-1:0][NUM_BANK_GROUPS-1:0]                                bank_init_done;
  logic     [NUM_OUTPUTS-1:0][NUM_BANK_GROUPS-1:0]                                bank_inject_done;
  dequeue_t [NUM_OUTPUTS-1:0][NUM_BANK_GROUPS-1:0]                                bank_dequeue;
  logic     [NUM_OUTPUTS-1:0][     NUM_INPUTS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_count;
  logic     [NUM_OUTPUTS-1:0][     NUM_INPUTS-1:0][NUM_SUBPORTS-1:0]              recall_mark;
  logic     [NUM_OUTPUTS-1:0][     NUM_INPUTS-1:0][NUM_SUBPORTS-1:0]              recall_clear;
  logic                                                                           look;

  for (genvar group = 0; group < NUM_BANK_GROUPS; group++) begin : g_group
    for (genvar column = 0; column < NUM_OUTPUTS; column++) begin : g_column
      localparam int unsigned Base = group * BANK_ROWS;
      localparam int unsigned Bank = group * NUM_OUTPUTS + column;

      logic [BANK_ROWS-1:0]                                bank_enqueue;
      logic [BANK_ROWS-1:0][      ADDR_W-1:0]              bank_enqueue_addr;
      logic [BANK_ROWS-1:0]                                bank_violation;
      logic [BANK_ROWS-1:0][      AREA_W-1:0]              bank_violation_area;
      logic [BANK_ROWS-1:0]                                bank_fence_drop;
      logic [BANK_ROWS-1:0][   XP_QUEUES-1:0]              bank_nonempty;
      logic [BANK_ROWS-1:0]                                bank_fence;
      logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] bank_area_count;
      mc_head_t [BANK_ROWS-1:0]                            bank_mc_head;
      share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]      bank_share_flags;
      logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              bank_recall_mark;
      logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              bank_recall_clear;

      rdg_qm_bank #(
          .BANK_GROUP  (group),
          .OUTPUT_INDEX(column)
      ) u_bank (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .phase_i         (phase_i),
          .phase_next_i    (phase_next_i),
          .aligned_i       (aligned_i),
          .aligned_next_i  (aligned_next_i),
          .arrival_i       (arrival_i[Base+:BANK_ROWS]),
          .mc_alloc_i      (mc_alloc_i[Base+:BANK_ROWS]),
          .subport_mode_i  (subport_mode_i[column]),
          .mc_area_i       (mc_area_i[Base+:BANK_ROWS]),
          .decision_i      (decision_i[column][group]),
          .pick_i          (pick_i[column]),
          .mark_cfg_i      (mark_cfg_i[column]),
          .reinit_i        (reinit_i[column][Base+:BANK_ROWS]),
          .share_cfg_i     (share_cfg_i[column]),
          .uc_limit_i      (uc_limit_i[column]),
          .ctrl_i          (ctrl_i),
          .look_i          (look),
          .scrub_enable_i  (scrub_enable_i),
          .inject_i        (inject_i),
          .inject_done_o   (bank_inject_done[column][group]),
          .init_done_o     (bank_init_done[column][group]),
          .nonempty_o      (bank_nonempty),
          .fence_o         (bank_fence),
          .enqueue_o       (bank_enqueue),
          .enqueue_addr_o  (bank_enqueue_addr),
          .violation_o     (bank_violation),
          .violation_area_o(bank_violation_area),
          .fence_drop_o    (bank_fence_drop),
          .dequeue_o       (bank_dequeue[column][group]),
          .mc_head_o       (bank_mc_head),
          .area_count_o    (bank_area_count),
          .ram_single_o    (ram_single_o[Bank]),
          .ram_double_o    (ram_double_o[Bank]),
          .cells_lost_o    (cells_lost_o[Bank]),
          .share_flags_o   (bank_share_flags),
          .recall_mark_o   (bank_recall_mark),
          .recall_clear_o  (bank_recall_clear)
      );

      for (genvar row = 0; row < BANK_ROWS; row++) begin : g_row
        assign nonempty_o[column][Base+row] = bank_nonempty[row];
        assign fence_o[column][Base+row] = bank_fence[row];
        assign enqueue[Base+row][column] = bank_enqueue[row];
        assign enqueue_addr[Base+row][column] = bank_enqueue_addr[row];
        assign violation[Base+row][column] = bank_violation[row];
        assign violation_area[Base+row][column] = bank_violation_area[row];
        assign fence_drop[Base+row][column] = bank_fence_drop[row];
        assign area_count[column][Base+row] = bank_area_count[row];
        assign mc_head_o[column][Base+row] = bank_mc_head[row];
        assign share_flags_o[column][Base+row] = bank_share_flags[row];
        assign recall_mark[column][Base+row] = bank_recall_mark[row];
        assign recall_clear[column][Base+row] = bank_recall_clear[row];
      end
    end
  end

  assign init_done_o   = &bank_init_done;
  assign inject_done_o = |bank_inject_done;

  // Dequeue records: at most one bank of a column drives a nonzero record
  always_comb begin
    for (int column = 0; column < NUM_OUTPUTS; column++) begin
      dequeue_o[column] = '0;
      for (int group = 0; group < NUM_BANK_GROUPS; group++) begin
        dequeue_o[column] = dequeue_o[column] | bank_dequeue[column][group];
      end
    end
  end

  // Occupancy lookup
  rdg_qm_occupancy u_occupancy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .phase_i    (phase_i[2:0]),
      .aligned_i  (aligned_i),
      .query_i    (occ_query_i),
      .count_i    (area_count),
      .occupancy_o(uc_occupancy_o)
  );

  // Recall look timer and picker
  rdg_qm_recall u_recall (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_i),
      .aligned_i          (aligned_i),
      .recall_idle_i      (recall_idle_i),
      .recall_idle_write_i(recall_idle_write_i),
      .mark_i             (recall_mark),
      .clear_i            (recall_clear),
      .recall_taken_i     (recall_taken_i),
      .look_o             (look),
      .recall_o           (recall_o)
  );

  // Store commands and arrival events of each row
  store_cmd_t [NUM_INPUTS-1:0] store_d, store_q;
  violation_t [NUM_INPUTS-1:0] violation_d, violation_q;
  logic [NUM_INPUTS-1:0] accepted_d, accepted_q;
  logic [NUM_INPUTS-1:0] fence_drop_d, fence_drop_q;

  always_comb begin
    for (int input_row = 0; input_row < NUM_INPUTS; input_row++) begin
      logic [ADDR_W-1:0] unicast_addr;
      unicast_addr = '0;
      violation_d[input_row] = '0;
      for (int column = 0; column < NUM_OUTPUTS; column++) begin
        if (enqueue[input_row][column]) begin
          unicast_addr = unicast_addr | enqueue_addr[input_row][column];
        end
        if (violation[input_row][column]) begin
          violation_d[input_row].valid = 1'b1;
          violation_d[input_row].row = INPUT_W'(input_row);
          violation_d[input_row].output_index = OUTPUT_W'(column);
          violation_d[input_row].area = violation_area[input_row][column];
        end
      end

      store_d[input_row].valid = |enqueue[input_row];
      store_d[input_row].cell_type = arrival_i[input_row].cell_type;
      store_d[input_row].fanout = enqueue[input_row];
      store_d[input_row].addr = (arrival_i[input_row].cell_type == CELL_MULTICAST)
                              ? mc_alloc_i[input_row].addr : unicast_addr;
      if (!store_d[input_row].valid) begin
        store_d[input_row] = '0;
      end

      accepted_d[input_row]   = |enqueue[input_row];
      fence_drop_d[input_row] = |fence_drop[input_row];
    end
  end

  // The store command register takes the commands at phase 0, after any waiting clocks,
  // but the counters take the events in every clock, so only the commands are held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
      violation_q <= '0;
      accepted_q <= '0;
      fence_drop_q <= '0;
    end else begin
      if (phase_i[LastPhase]) begin
        store_q <= store_d;
      end else if (|phase_i) begin
        store_q <= '0;
      end
      violation_q <= phase_i[LastPhase] ? violation_d : '0;
      accepted_q <= phase_i[LastPhase] ? accepted_d : '0;
      fence_drop_q <= phase_i[LastPhase] ? fence_drop_d : '0;
    end
  end

  assign store_o = store_q;
  assign violation_o = violation_q;
  assign accepted_o = accepted_q;
  assign fence_drop_o = fence_drop_q;

  // A unicast arrival names one column, so at most one bank allocates or violates
  for (genvar input_row = 0; input_row < NUM_INPUTS; input_row++) begin : g_check
    logic unicast;
    logic [NUM_OUTPUTS-1:0] taken;
    assign unicast = phase_i[LastPhase] && arrival_i[input_row].cell_type == CELL_UNICAST;
    assign taken   = enqueue[input_row] | violation[input_row];
    `RDG_ASSERT(a_unicast_one_column, unicast |-> $onehot0(taken), clk_i, rst_ni)
  end

  for (genvar column = 0; column < NUM_OUTPUTS; column++) begin : g_dequeue_check
    logic [NUM_BANK_GROUPS-1:0] dequeue_valid;
    for (genvar group = 0; group < NUM_BANK_GROUPS; group++) begin : g_valid
      assign dequeue_valid[group] = bank_dequeue[column][group].valid;
    end
    `RDG_ASSERT(a_one_dequeue, $onehot0(dequeue_valid), clk_i, rst_ni)
  end

endmodule
