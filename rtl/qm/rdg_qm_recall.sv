// Recall look timer and recall picker
//
// The look timer counts aligned slots and tells the banks to look at the end of every
// RECALL_IDLE-th one. The picker finds, during slot S0 - 1, the first domain marked at the
// end of slot S0 - 2 in round-robin order from the recall pointer, checks at phase 7 that
// its mark is not cleared, and offers it during phase 0 of S0. The 16 domains of a bank are
// contiguous in the order, so we search the bank "any mark" bits in groups of 16 and then
// the marks of the chosen bank, which keeps every clock to a 16-way search or mux.

`include "rdg_assert.svh"

module rdg_qm_recall
  import rdg_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic         [  SLOT_CYCLES-1:0]                             phase_i,
    input  logic                                                         aligned_i,
    input  logic         [RECALL_IDLE_W-1:0]                             recall_idle_i,
    input  logic                                                         recall_idle_write_i,
    input  logic         [  NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] mark_i,
    input  logic         [  NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] clear_i,
    input  logic                                                         recall_taken_i,
    output logic                                                         look_o,
    output recall_t                                                      recall_o
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;
  localparam int unsigned NumDomains = NUM_OUTPUTS * NUM_INPUTS * NUM_SUBPORTS;
  localparam int unsigned BlockSize = BANK_ROWS * NUM_SUBPORTS;
  localparam int unsigned NumBlocks = NumDomains / BlockSize;
  localparam int unsigned GroupSize = (NumBlocks < 16) ? NumBlocks : 16;
  localparam int unsigned NumGroups = NumBlocks / GroupSize;
  localparam int unsigned IndexW = $clog2(NumDomains);
  localparam int unsigned PositionW = $clog2(BlockSize);
  localparam int unsigned BlockW = IndexW - PositionW;
  localparam int unsigned MemberW = $clog2(GroupSize);
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;

  // Look timer
  logic [RECALL_IDLE_W-1:0] look_count_q;
  logic [  RECALL_IDLE_W:0] look_next;
  logic                     look_due;

  assign look_next = {1'b0, look_count_q} + 1'b1;
  assign look_due  = recall_idle_i != '0 && look_next >= {1'b0, recall_idle_i};
  assign look_o    = phase_i[LastPhase] && aligned_i && look_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_count_q <= '0;
    end else if (recall_idle_write_i || look_o) begin
      look_count_q <= '0;
    end else if (phase_i[LastPhase] && aligned_i) begin
      look_count_q <= look_next[RECALL_IDLE_W-1:0];
    end
  end

  // Marks and clears by bank block, in recall order
  logic [NumBlocks-1:0][BlockSize-1:0] marks;
  logic [NumBlocks-1:0][BlockSize-1:0] clears;

  assign marks  = mark_i;
  assign clears = clear_i;

  // Recall pointer, moved at phase 0 past a taken offer
  logic    [   IndexW-1:0] pointer_q;
  logic    [   BlockW-1:0] pointer_block;
  logic    [PositionW-1:0] pointer_position;
  recall_t                 recall_q;
  logic    [   IndexW-1:0] recall_index_q;

  assign pointer_block    = pointer_q[IndexW-1:PositionW];
  assign pointer_position = pointer_q[PositionW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (phase_i[0] && recall_taken_i && recall_q.valid) begin
      pointer_q <= recall_index_q + 1'b1;
    end
  end

  // Phase 0: bank "any mark" bits
  logic [NumBlocks-1:0] block_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_any_q <= '0;
    end else if (phase_i[0]) begin
      for (int unsigned block = 0; block < NumBlocks; block++) begin
        block_any_q[block] <= |marks[block];
      end
    end
  end

  // Phase 1: first block of each group above the pointer's block, and first of any
  logic [NumBlocks-1:0]              block_above;
  logic [NumGroups-1:0]              group_upper_q;
  logic [NumGroups-1:0][MemberW-1:0] group_upper_first_q;
  logic [NumGroups-1:0]              group_any_q;
  logic [NumGroups-1:0][MemberW-1:0] group_any_first_q;

  always_comb begin
    for (int unsigned block = 0; block < NumBlocks; block++) begin
      block_above[block] = BlockW'(block) > pointer_block;
    end
  end

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    logic [GroupSize-1:0] upper;
    logic [GroupSize-1:0] members;
    logic                 upper_valid;
    logic [  MemberW-1:0] upper_index;
    logic                 any_valid;
    logic [  MemberW-1:0] any_index;

    for (genvar member = 0; member < GroupSize; member++) begin : g_member
      localparam int unsigned Block = group * GroupSize + member;
      assign members[member] = block_any_q[Block];
      assign upper[member]   = block_any_q[Block] && block_above[Block];
    end

    rdg_qm_recall_search #(
        .N(GroupSize)
    ) u_search (
        .upper_i      (upper),
        .all_i        (members),
        .upper_valid_o(upper_valid),
        .upper_index_o(upper_index),
        .all_valid_o  (any_valid),
        .all_index_o  (any_index)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_upper_q[group]       <= 1'b0;
        group_upper_first_q[group] <= '0;
        group_any_q[group]         <= 1'b0;
        group_any_first_q[group]   <= '0;
      end else if (phase_i[1]) begin
        group_upper_q[group]       <= upper_valid;
        group_upper_first_q[group] <= upper_index;
        group_any_q[group]         <= any_valid;
        group_any_first_q[group]   <= any_index;
      end
    end
  end

  // Phase 2: the chosen block, the next one after the pointer's with a mark. The pointer's
  // own block comes last here, because its marks at or above the pointer are searched apart.
  logic                 upper_group_valid;
  logic [ GroupW-1:0]   upper_group;
  logic                 any_group_valid;
  logic [ GroupW-1:0]   any_group;
  logic [ BlockW-1:0]   chosen_block;
  logic                 found_q;
  logic [ BlockW-1:0]   chosen_block_q;

  rdg_qm_recall_search #(
      .N(NumGroups)
  ) u_group_search (
      .upper_i      (group_upper_q),
      .all_i        (group_any_q),
      .upper_valid_o(upper_group_valid),
      .upper_index_o(upper_group),
      .all_valid_o  (any_group_valid),
      .all_index_o  (any_group)
  );

  always_comb begin
    logic [GroupW-1:0]  group;
    logic [MemberW-1:0] member;
    group  = upper_group_valid ? upper_group : any_group;
    member = upper_group_valid ? group_upper_first_q[group] : group_any_first_q[group];
    chosen_block = BlockW'((int'(group) * GroupSize) + int'(member));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q        <= 1'b0;
      chosen_block_q <= '0;
    end else if (phase_i[2]) begin
      found_q        <= any_group_valid;
      chosen_block_q <= chosen_block;
    end
  end

  // Marks of one block, picked in two steps of at most 16 ways: the pointer's block at
  // phases 1 and 2, the chosen block at phases 3 and 4
  logic [ BlockW-1:0]                  select_block;
  logic [NumGroups-1:0][BlockSize-1:0] block_part_q;
  logic [BlockSize-1:0]                block_marks_q;

  assign select_block = phase_i[1] ? pointer_block : chosen_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_part_q  <= '0;
      block_marks_q <= '0;
    end else begin
      if (phase_i[1] || phase_i[3]) begin
        for (int unsigned group = 0; group < NumGroups; group++) begin
          block_part_q[group] <= marks[group*GroupSize+int'(select_block)%GroupSize];
        end
      end
      if (phase_i[2]) begin
        block_marks_q <= block_part_q[int'(pointer_block)/GroupSize];
      end else if (phase_i[4]) begin
        block_marks_q <= block_part_q[int'(chosen_block_q)/GroupSize];
      end
    end
  end

  // Marks of the block in block_marks_q: at or above the pointer for the pointer's block
  // at phase 3, all of them for the chosen block at phase 5
  logic [BlockSize-1:0] own_upper;
  logic                 own_valid;
  logic [PositionW-1:0] own_index;
  logic                 chosen_valid;
  logic [PositionW-1:0] chosen_position;

  always_comb begin
    for (int unsigned position = 0; position < BlockSize; position++) begin
      own_upper[position] = block_marks_q[position] && PositionW'(position) >= pointer_position;
    end
  end

  rdg_qm_recall_search #(
      .N(BlockSize)
  ) u_block_search (
      .upper_i      (own_upper),
      .all_i        (block_marks_q),
      .upper_valid_o(own_valid),
      .upper_index_o(own_index),
      .all_valid_o  (chosen_valid),
      .all_index_o  (chosen_position)
  );

  // Phase 3: the first mark of the pointer's block at or above the pointer
  logic                 own_hit_q;
  logic [PositionW-1:0] own_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_hit_q      <= 1'b0;
      own_position_q <= '0;
    end else if (phase_i[3]) begin
      own_hit_q      <= own_valid;
      own_position_q <= own_index;
    end
  end

  // Phase 5: the candidate
  logic                 candidate_valid_q;
  logic [   IndexW-1:0] candidate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
      candidate_q       <= '0;
    end else if (phase_i[5]) begin
      candidate_valid_q <= own_hit_q || (found_q && chosen_valid);
      candidate_q       <= own_hit_q ? {pointer_block, own_position_q}
                                     : {chosen_block_q, chosen_position};
    end
  end

  // Phase 6: one-hot selects of the candidate's block and position
  logic [NumBlocks-1:0] block_select_q;
  logic [BlockSize-1:0] position_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_select_q    <= '0;
      position_select_q <= '0;
    end else if (phase_i[6]) begin
      for (int unsigned block = 0; block < NumBlocks; block++) begin
        block_select_q[block] <= candidate_valid_q
                              && candidate_q[IndexW-1:PositionW] == BlockW'(block);
      end
      position_select_q <= BlockSize'(1) << candidate_q[PositionW-1:0];
    end
  end

  // Phase 7: drop the candidate when its bank clears the mark in this clock
  logic cleared;

  always_comb begin
    cleared = 1'b0;
    for (int unsigned block = 0; block < NumBlocks; block++) begin
      cleared = cleared | (block_select_q[block] && |(clears[block] & position_select_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recall_q       <= '0;
      recall_index_q <= '0;
    end else if (phase_i[LastPhase]) begin
      recall_q <= '0;
      recall_index_q <= candidate_q;
      if (aligned_i && candidate_valid_q && !cleared && recall_idle_i != '0) begin
        recall_q.valid        <= 1'b1;
        recall_q.subport      <= candidate_q[SUBPORT_W-1:0];
        recall_q.row          <= candidate_q[SUBPORT_W+:INPUT_W];
        recall_q.output_index <= OUTPUT_W'(candidate_q >> (SUBPORT_W + INPUT_W));
      end
    end
  end

  assign recall_o = phase_i[0] ? recall_q : '0;

  `RDG_ASSERT(a_taken_offered, recall_taken_i |-> recall_o.valid, clk_i, rst_ni)
  `RDG_ASSERT(a_one_phase, $onehot0(phase_i), clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_blocks, NumBlocks * BlockSize == NumDomains && NumBlocks >= 2)
  `RDG_ASSERT_INIT(a_groups, NumGroups * GroupSize == NumBlocks && NumGroups <= 16)

endmodule
