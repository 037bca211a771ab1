// Output arbiter
//
// One arbiter serves one output and makes one decision per slot. At phase 0 we mask the queue
// flags with the fences, the egress credit and the shaping buckets (both ignored during a flush),
// pick a class for every destination from the class state and the destination by its turns, and
// register the eligible rows of each destination. The round-robin context of the chosen
// destination and class is read in phase 1 and searched in phases 2 and 3 while the class state
// of that destination is worked out. All scheduler state and the buckets are updated at the end
// of phase 4, when the decision is taken elsewhere, and the context is written back in the clock
// after.
// Beside the search, phases 1 and 2 count the eligible rows of the chosen destination and class,
// and phase 3 compares the count with the contention threshold for the decision's contended bit.
// The sharing flags of the chosen sub-port enter the search at phase 2 and leave the tree with
// the winner, so the decided row's flags reach the decision without a select on its row.
// The drained bit of the plane switch-over comes from the same phase 0 sample of the queue
// flags and fences, before the credit and shaping masks, and moves at the end of phase 7.

`include "rdg_assert.svh"

module rdg_oarb
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
#(
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic       [SLOT_CYCLES-1:0]                phase_i,
    input  logic                                        aligned_i,
    input  logic                                        output_enable_i,
    input  port_mode_e                                  subport_mode_i,
    input  logic       [ NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input  logic       [ NUM_INPUTS-1:0]                fence_i,
    input  logic       [  NUM_AREAS-1:0]                area_credit_i,
    input  logic       [ NUM_INPUTS-1:0][ WEIGHT_W-1:0] weight_i,
    input  logic       [NUM_CLASSES-1:0]                class_mode_i,
    input  logic       [NUM_CLASSES-1:0][          7:0] class_min_bw_i,
    input  logic                                        flush_i,
    input  logic                                        clear_i,
    input  inject_t                                     inject_i,
    input  shape_cfg_t [NUM_BUCKETS-1:0]                shape_i,
    input  mark_cfg_t                                   mark_cfg_i,
    input  share_flags_t [NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] share_flags_i,
    input  logic                                        all_left_i,
    output logic                                        inject_done_o,
    output logic                                        context_parity_o,
    output logic                                        shaped_o,
    output pick_t                                       pick_o,
    output decision_t                                   decision_o,
    output decision_t  [NUM_BANK_GROUPS-1:0]            bank_decision_o,
    output logic                                        drained_o
);

  logic      [NUM_BUCKETS-1:0]                                  conform;
  logic      [  NUM_DESTS-1:0]                                  dest_exists;
  logic      [  NUM_DESTS-1:0]                                  bucket_open;
  logic      [  NUM_DESTS-1:0]                                  dest_open;
  logic      [  NUM_DESTS-1:0]                                  held;
  logic      [  NUM_DESTS-1:0][NUM_CLASSES-1:0][NUM_INPUTS-1:0] eligible;
  logic      [  NUM_DESTS-1:0][NUM_CLASSES-1:0]                 backlog;
  logic      [  NUM_DESTS-1:0]                                  dest_backlog;
  logic      [  NUM_DESTS-1:0][NUM_CLASSES-1:0]                 class_onehot;
  logic      [  NUM_DESTS-1:0][    CLASS_W-1:0]                 class_index;
  logic      [  NUM_DESTS-1:0]                                  class_weighted;
  logic      [  NUM_DESTS-1:0][NUM_CLASSES-1:0]                 behind;
  logic      [  NUM_DESTS-1:0][  NUM_PAIRS-1:0]                 ahead;
  logic      [  NUM_DESTS-1:0][ NUM_INPUTS-1:0]                 rows;
  logic                                                         dest_valid;
  logic      [  NUM_DESTS-1:0]                                  dest_onehot;
  logic      [     TURN_W-1:0]                                  turn;
  logic                                                         sample;

  logic      [  NUM_DESTS-1:0]                                  dest_q;
  logic      [     TURN_W-1:0]                                  turn_q;
  logic      [  NUM_DESTS-1:0][    CLASS_W-1:0]                 class_q;
  logic      [  NUM_DESTS-1:0][ NUM_INPUTS-1:0]                 rows_q;
  logic      [  NUM_DESTS-1:0][NUM_CLASSES-1:0]                 backlog_q;
  logic      [  NUM_DESTS-1:0]                                  weighted_q;
  logic                                                         discard_q;

  logic      [ NUM_INPUTS-1:0]                                  chosen_rows;
  logic      [    CLASS_W-1:0]                                  chosen_class;
  logic      [  SUBPORT_W-1:0]                                  chosen_subport;
  logic      [     DEST_W-1:0]                                  chosen_dest;
  logic                                                         winner_valid;
  logic      [    INPUT_W-1:0]                                  winner_row;
  share_flags_t [NUM_INPUTS-1:0]                                chosen_flags;
  share_flags_t                                                 winner_flags;
  decision_t                                                    decision_new;
  decision_t                                                    decision_q;
  logic                                                         served;

  // Contention count in four groups of rows
  localparam int unsigned CountGroups = 4;
  localparam int unsigned GroupRows = NUM_INPUTS / CountGroups;
  localparam int unsigned GroupCountWidth = $clog2(GroupRows + 1);
  localparam int unsigned CountWidth = $clog2(NUM_INPUTS + 1);
  localparam int unsigned CompareWidth =
      (CountWidth > MARK_THRESHOLD_W) ? CountWidth : MARK_THRESHOLD_W;

  logic      [ CountGroups-1:0][GroupCountWidth-1:0]            group_count;
  logic      [ CountGroups-1:0][GroupCountWidth-1:0]            group_count_q;
  logic      [  CountWidth-1:0]                                 contention;
  logic      [  CountWidth-1:0]                                 contention_q;
  logic      [MARK_THRESHOLD_W-1:0]                             threshold_q;
  logic                                                         contended;

  // Shaping buckets
  // The token counts are for the testbenches.
  // verilator lint_off PINCONNECTEMPTY
  rdg_oarb_shaper u_shaper (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .aligned_i     (aligned_i),
      .subport_mode_i(subport_mode_i),
      .cfg_i         (shape_i),
      .decision_i    (decision_q),
      .conform_o     (conform),
      .tokens_o      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Drained bit
  logic column_busy;

  rdg_oarb_drained u_drained (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .phase_i      (phase_i),
      .aligned_i    (aligned_i),
      .nonempty_i   (nonempty_i),
      .fence_i      (fence_i),
      .all_left_i   (all_left_i),
      .column_busy_o(column_busy),
      .drained_o    (drained_o)
  );

  // Mask
  // Sub-ports 1 to 3 exist only in sub-port mode. In port mode unicast uses sub-port 0 and area 0,
  // and only the port bucket applies.
  always_comb begin
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      dest_exists[dest] = dest == 0 || dest == MC_DEST || subport_mode_i == MODE_SUBPORT;
      if (dest == MC_DEST) begin
        bucket_open[dest] = conform[PORT_BUCKET];
      end else begin
        bucket_open[dest] = conform[PORT_BUCKET] & (subport_mode_i == MODE_PORT || conform[1+dest]);
      end
      dest_open[dest] = (flush_i | (area_credit_i[dest] & bucket_open[dest])) & dest_exists[dest];
    end
  end

  always_comb begin
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
          eligible[dest][cls][row] = nonempty_i[row][dest*NUM_CLASSES+cls] & ~fence_i[row] &
              dest_open[dest];
        end
        backlog[dest][cls] = |eligible[dest][cls];
      end
    end
  end

  // Class of each destination
  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_class
    rdg_oarb_class u_class (
        .eligible_i    (backlog[dest]),
        .strict_i      (class_mode_i),
        .behind_i      (behind[dest]),
        .ahead_i       (ahead[dest]),
        .valid_o       (dest_backlog[dest]),
        .class_onehot_o(class_onehot[dest]),
        .class_o       (class_index[dest]),
        .weighted_o    (class_weighted[dest])
    );
  end

  // Class state
  rdg_oarb_sched u_sched (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .dest_i    (dest_q),
      .eligible_i(backlog_q),
      .class_i   (class_q),
      .weighted_i(weighted_q),
      .strict_i  (class_mode_i),
      .min_bw_i  (class_min_bw_i),
      .update_i  (served),
      .behind_o  (behind),
      .ahead_o   (ahead)
  );

  // Eligible rows of each destination and its class
  always_comb begin
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      rows[dest] = '0;
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        rows[dest] = rows[dest] | (class_onehot[dest][cls] ? eligible[dest][cls] : '0);
      end
    end
  end

  // Destination
  rdg_oarb_dest u_dest (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mode_i       (subport_mode_i),
      .backlog_i    (dest_backlog),
      .valid_o      (dest_valid),
      .dest_o       (dest_onehot),
      .turn_o       (turn),
      .advance_i    (served),
      .served_turn_i(turn_q)
  );

  // Phase 0 sample
  assign sample = aligned_i & phase_i[PH_DECIDE_START];

  // Slots held back by the buckets alone
  // A destination is held when it has a queued cell that only its buckets keep from the mask.
  always_comb begin
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      held[dest] = 1'b0;
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
          held[dest] = held[dest] | (nonempty_i[row][dest*NUM_CLASSES+cls] & ~fence_i[row]);
        end
      end
      held[dest] = held[dest] & area_credit_i[dest] & dest_exists[dest];
    end
  end

  assign shaped_o = sample & output_enable_i & ~flush_i & ~dest_valid & (|held);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_q      <= '0;
      turn_q      <= '0;
      discard_q   <= 1'b0;
      threshold_q <= '0;
    end else if (sample) begin
      dest_q      <= (output_enable_i && dest_valid) ? dest_onehot : '0;
      turn_q      <= turn;
      discard_q   <= flush_i;
      threshold_q <= mark_cfg_i.contention;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample) begin
      class_q     <= class_index;
      rows_q      <= rows;
      backlog_q   <= backlog;
      weighted_q  <= class_weighted;
    end
  end

  // Chosen destination
  always_comb begin
    chosen_rows  = '0;
    chosen_class = '0;
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      chosen_rows  = chosen_rows | (dest_q[dest] ? rows_q[dest] : '0);
      chosen_class = chosen_class | (dest_q[dest] ? class_q[dest] : '0);
    end
  end

  always_comb begin
    chosen_dest = '0;
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      chosen_dest = chosen_dest | (dest_q[dest] ? DEST_W'(dest) : '0);
    end
  end

  assign chosen_subport = dest_q[MC_DEST] ? '0 : SUBPORT_W'(chosen_dest);

  // Destination and class of the coming decision
  assign pick_o = '{
      valid: aligned_i & phase_i[1] & (|dest_q),
      cell_type: dest_q[MC_DEST] ? CELL_MULTICAST : CELL_UNICAST,
      subport: chosen_subport,
      cls: chosen_class
  };

  // Sharing flags of the chosen sub-port, none for multicast
  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      chosen_flags[row] = '0;
      for (int unsigned subport = 0; subport < NUM_SUBPORTS; subport++) begin
        chosen_flags[row] = chosen_flags[row] | (dest_q[subport] ? share_flags_i[row][subport] : '0);
      end
    end
  end

  // Crosspoint
  rdg_oarb_wrr #(
      .OUTPUT_INDEX(OUTPUT_INDEX)
  ) u_wrr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .read_i        (pick_o.valid),
      .context_i     ({chosen_dest, chosen_class}),
      .eligible_i    (chosen_rows),
      .weight_i      (weight_i),
      .flags_i       (chosen_flags),
      .update_i      (served),
      .clear_i       (clear_i),
      .inject_i      (inject_i),
      .inject_done_o (inject_done_o),
      .winner_valid_o(winner_valid),
      .winner_row_o  (winner_row),
      .winner_flags_o(winner_flags),
      .parity_error_o(context_parity_o)
  );

  // Contention
  // The popcount of the chosen rows is split over phases 1 and 2 to keep it off the mux of
  // phase 1, and phase 3 compares it in time for the decision register.
  for (genvar group = 0; group < CountGroups; group++) begin : g_count
    rdg_popcount #(
        .N(GroupRows)
    ) u_popcount (
        .in_i   (chosen_rows[group*GroupRows+:GroupRows]),
        .count_o(group_count[group])
    );
  end

  always_comb begin
    contention = '0;
    for (int unsigned group = 0; group < CountGroups; group++) begin
      contention = contention + CountWidth'(group_count_q[group]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_i[1]) begin
      group_count_q <= group_count;
    end
    if (phase_i[2]) begin
      contention_q <= contention;
    end
  end

  assign contended = threshold_q != '0 &&
      CompareWidth'(contention_q) >= CompareWidth'(threshold_q);

  // Decision
  assign decision_new = '{
      valid: aligned_i & winner_valid,
      discard: discard_q,
      cell_type: dest_q[MC_DEST] ? CELL_MULTICAST : CELL_UNICAST,
      row: winner_row,
      subport: chosen_subport,
      cls: chosen_class,
      contended: contended,
      lend: winner_flags.lend,
      take: winner_flags.take
  };

  // Decision copies, one per queue bank of the column
  // The full instance builds its queue banks as one kept module, which is not buffered at its
  // ports, so each bank reads a register of its own. The keep attribute stops synthesis from
  // joining the copies again.
  (* keep *) decision_t [NUM_BANK_GROUPS-1:0] bank_decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q      <= '0;
      bank_decision_q <= '0;
    end else if (phase_i[PH_DECISION-1]) begin
      decision_q      <= decision_new;
      bank_decision_q <= {NUM_BANK_GROUPS{decision_new}};
    end else begin
      decision_q.valid <= 1'b0;
      for (int unsigned group = 0; group < NUM_BANK_GROUPS; group++) begin
        bank_decision_q[group].valid <= 1'b0;
      end
    end
  end

  assign decision_o = decision_q;
  assign bank_decision_o = bank_decision_q;
  assign served = decision_q.valid & phase_i[PH_DECISION];

  `RDG_ASSERT_INIT(a_queue_order, MC_DEST * NUM_CLASSES == UC_QUEUES && PH_DECIDE_START == 0)
  `RDG_ASSERT(a_phase_onehot, $onehot0(phase_i), clk_i, rst_ni)
  `RDG_ASSERT(a_sample_onehot, $onehot0(dest_q), clk_i, rst_ni)
  `RDG_ASSERT(a_decision_phase, decision_o.valid |-> phase_i[PH_DECISION], clk_i, rst_ni)
  `RDG_ASSERT(a_bank_decision_copies, bank_decision_o == {NUM_BANK_GROUPS{decision_o}}, clk_i,
              rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_decision_known, decision_o, decision_o.valid, clk_i, rst_ni)
  `RDG_ASSERT(a_decision_row, decision_o.valid |-> chosen_rows[decision_o.row], clk_i, rst_ni)
  `RDG_ASSERT(a_winner_when_chosen,
              aligned_i && phase_i[PH_DECISION-1] |-> winner_valid == (|dest_q), clk_i, rst_ni)
  // Class settings and flush change only from the end of phase 7 to the start of phase 0
  `RDG_ASSERT(a_class_mode_stable,
              aligned_i && $past(aligned_i && |phase_i[SLOT_CYCLES-2:0]) |->
                  $stable(class_mode_i),
              clk_i, rst_ni)
  `RDG_ASSERT(a_class_min_stable,
              aligned_i && $past(aligned_i && |phase_i[SLOT_CYCLES-2:0]) |->
                  $stable(class_min_bw_i),
              clk_i, rst_ni)
  `RDG_ASSERT(a_flush_stable,
              aligned_i && $past(aligned_i && |phase_i[SLOT_CYCLES-2:0]) |-> $stable(flush_i),
              clk_i, rst_ni)
  `RDG_ASSERT(a_mark_stable,
              aligned_i && $past(aligned_i && |phase_i[SLOT_CYCLES-2:0]) |-> $stable(mark_cfg_i),
              clk_i, rst_ni)
  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_class_check
    `RDG_ASSERT(a_class_onehot, $onehot(class_onehot[dest]) == dest_backlog[dest], clk_i, rst_ni)
    `RDG_ASSERT(a_class_eligible, (class_onehot[dest] & ~backlog[dest]) == '0, clk_i, rst_ni)
  end
  // Shaping
  `RDG_ASSERT(a_decision_conformed,
              served && !decision_o.discard |-> (dest_q & $past(bucket_open, PH_DECISION)) != '0,
              clk_i, rst_ni)
  `RDG_ASSERT(a_flush_discards, served |-> decision_o.discard == flush_i, clk_i, rst_ni)
  `RDG_ASSERT(a_shaped_idle, shaped_o |=> dest_q == '0, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_shaped_known, shaped_o, clk_i, rst_ni)
  // Contention
  `RDG_ASSERT_INIT(a_count_groups, GroupRows * CountGroups == NUM_INPUTS && PH_DECISION == 4)
  `RDG_ASSERT(a_contention_count, served |-> contention_q == CountWidth'($countones(chosen_rows)),
              clk_i, rst_ni)
  `RDG_ASSERT(a_contention_positive, served |-> contention_q != '0, clk_i, rst_ni)
  `RDG_ASSERT(a_contended_threshold,
              served && decision_o.contended |->
                  threshold_q != '0 && CompareWidth'(contention_q) >= CompareWidth'(threshold_q),
              clk_i, rst_ni)
  `RDG_ASSERT(a_contended_settings,
              served |-> decision_o.contended == (mark_cfg_i.contention != '0 &&
                  CompareWidth'(contention_q) >= CompareWidth'(mark_cfg_i.contention)),
              clk_i, rst_ni)
  `RDG_COVER(c_mark_contended, served && decision_o.contended, clk_i, rst_ni)
  // Sharing flags hold from phase 2 to the next phase 1
  `RDG_ASSERT(a_share_flags_stable,
              aligned_i && $past(aligned_i) && !$past(phase_i[1]) |->
                  $stable(share_flags_i),
              clk_i, rst_ni)
  `RDG_ASSERT(a_multicast_no_flags,
              decision_o.valid && decision_o.cell_type == CELL_MULTICAST |->
                  !decision_o.lend && !decision_o.take,
              clk_i, rst_ni)
  // Plane switch-over
`ifndef SYNTHESIS
  logic queued_at_sample;
  logic queued_q;
  logic decided_q;

  always_comb begin
    queued_at_sample = 1'b0;
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      for (int unsigned queue = 0; queue < XP_QUEUES; queue++) begin
        queued_at_sample = queued_at_sample | (nonempty_i[row][queue] & ~fence_i[row]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q  <= 1'b0;
      decided_q <= 1'b0;
    end else begin
      if (sample) begin
        queued_q  <= queued_at_sample;
        decided_q <= 1'b0;
      end
      if (served) begin
        decided_q <= 1'b1;
      end
    end
  end
`endif

  `RDG_ASSERT(a_decision_column_busy, served |-> column_busy, clk_i, rst_ni)
  `RDG_ASSERT(a_drained_no_decision,
              aligned_i && phase_i[SLOT_CYCLES-1] && decided_q |=> !drained_o, clk_i, rst_ni)
  `RDG_ASSERT(a_drained_column_empty,
              aligned_i && phase_i[SLOT_CYCLES-1] && queued_q |=> !drained_o, clk_i, rst_ni)
  `RDG_ASSERT(a_drained_all_left,
              aligned_i && phase_i[SLOT_CYCLES-1] && !all_left_i |=> !drained_o, clk_i, rst_ni)
  `RDG_ASSERT(a_port_mode_subport,
              decision_o.valid && subport_mode_i == MODE_PORT |-> decision_o.subport == '0, clk_i,
              rst_ni)

endmodule
