// Crosspoint choice by smooth weighted round robin, one context per destination and class
//
// The current values of the 40 contexts of an output live in one register-file word per
// context. We read the chosen context in phase 1, add the weights and run the first level of
// four-way nodes in phase 2, and the remaining levels in phase 3. The update is worked out in
// phase 4 and the whole context is written back, limited and with parity, in the clock after
// the decision is taken. A word that fails parity counts as zeros, and that decision goes to
// the context's fallback pointer instead of the tree. The sharing flags of every row ride in
// the tree beside the row number, so the winner's flags come out with it.

`include "rdg_assert.svh"

module rdg_oarb_wrr
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
#(
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [SLOT_CYCLES-1:0]               phase_i,
    input  logic                                 read_i,
    input  logic [  CONTEXT_W-1:0]               context_i,
    input  logic [ NUM_INPUTS-1:0]               eligible_i,
    input  logic [ NUM_INPUTS-1:0][WEIGHT_W-1:0] weight_i,
    input  share_flags_t [NUM_INPUTS-1:0]        flags_i,
    input  logic                                 update_i,
    input  logic                                 clear_i,
    // The pointer memory and double error bits belong to the queue banks.
    // verilator lint_off UNUSEDSIGNAL
    input  inject_t                              inject_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 inject_done_o,
    output logic                                 winner_valid_o,
    output logic [    INPUT_W-1:0]               winner_row_o,
    output share_flags_t                         winner_flags_o,
    output logic                                 parity_error_o
);

  localparam int unsigned WideWidth = RAISED_W + 1;
  localparam int unsigned LevelOneNodes = NUM_INPUTS / TREE_RADIX;

  // Context state in flops
  logic [CONTEXT_DEPTH-1:0]              context_valid_q;
  logic [CONTEXT_DEPTH-1:0][INPUT_W-1:0] pointer_q;

  // Phase 1: select the context
  // The context number is kept for the write and the flop updates, which keeps the wide
  // destination and class select off the write port of the macros.
  logic [    CONTEXT_W-1:0] context_q;
  logic [   NUM_INPUTS-1:0] eligible_q;
  logic                     context_valid_sel_q;
  logic [      INPUT_W-1:0] pointer_sel_q;
  logic [   NUM_INPUTS-1:0] upper_q;
  logic [CONTEXT_WORD_W-1:0] read_word;
  logic                     context_valid;
  logic [      INPUT_W-1:0] context_pointer;
  logic [      INPUT_W-1:0] context_start;

  // Select of the context's flops and start row; numbers past the last context read zero
  always_comb begin
    context_valid = 1'b0;
    context_pointer = '0;
    context_start = '0;
    for (int unsigned index = 0; index < CONTEXT_DEPTH; index++) begin
      if (context_i == CONTEXT_W'(index)) begin
        context_valid = context_valid_q[index];
        context_pointer = pointer_q[index];
        context_start = START_ROWS[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_i[1]) begin
      context_q <= context_i;
      eligible_q <= eligible_i;
      context_valid_sel_q <= context_valid;
      pointer_sel_q <= context_pointer;
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        upper_q[row] <= INPUT_W'(row) >= context_start;
      end
    end
  end

  // Phase 2: values, keys and the first tree level
  // A context that is not valid is not read and counts as zero.
  wrr_value_t  [NUM_INPUTS-1:0] current;
  wrr_raised_t [NUM_INPUTS-1:0] raised;
  wrr_node_t   [NUM_INPUTS-1:0] leaf;
  logic        [NUM_FIELDS-1:0] field_bad;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      current[row] = read_word[(row/FIELD_ROWS)*FIELD_W+(row%FIELD_ROWS)*VALUE_W+:VALUE_W] &
          {VALUE_W{context_valid_sel_q}};
      raised[row] = RAISED_W'(current[row]) +
          (eligible_q[row] ? RAISED_W'(weight_i[row]) : '0);
      leaf[row].valid = eligible_q[row];
      leaf[row].key = {raised[row], upper_q[row]};
      leaf[row].row = INPUT_W'(row);
      leaf[row].flags = flags_i[row];
      leaf[row].weight_sum = eligible_q[row] ? SUM_W'(weight_i[row]) : '0;
    end
    for (int unsigned field = 0; field < NUM_FIELDS; field++) begin
      field_bad[field] = ^read_word[field*FIELD_W+:FIELD_W];
    end
  end

  wrr_node_t [LevelOneNodes-1:0] level_one;
  wrr_node_t [LevelOneNodes-1:0] level_one_q;

  for (genvar index = 0; index < LevelOneNodes; index++) begin : g_level_one
    rdg_oarb_max4 u_max (
        .child_i(leaf[TREE_RADIX*index+:TREE_RADIX]),
        .node_o (level_one[index])
    );
  end

  // Fallback pick: the first eligible row at or after the pointer, wrapping
  logic [NUM_INPUTS-1:0] at_or_after;
  logic                  after_found;
  logic [   INPUT_W-1:0] after_row;
  logic [   INPUT_W-1:0] first_row;
  logic [NUM_INPUTS-1:0] after_onehot;
  logic [NUM_INPUTS-1:0] first_onehot;
  logic [NUM_INPUTS-1:0] fallback_onehot;
  share_flags_t          fallback_flags;

  always_comb begin
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      at_or_after[row] = eligible_q[row] && INPUT_W'(row) >= pointer_sel_q;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  rdg_find_first #(
      .N(NUM_INPUTS)
  ) u_after (
      .in_i    (at_or_after),
      .valid_o (after_found),
      .onehot_o(after_onehot),
      .index_o (after_row)
  );

  rdg_find_first #(
      .N(NUM_INPUTS)
  ) u_first (
      .in_i    (eligible_q),
      .valid_o (),
      .onehot_o(first_onehot),
      .index_o (first_row)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign fallback_onehot = after_found ? after_onehot : first_onehot;

  always_comb begin
    fallback_flags = '0;
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      fallback_flags = fallback_flags | (fallback_onehot[row] ? flags_i[row] : '0);
    end
  end

  wrr_raised_t [NUM_INPUTS-1:0] raised_q;
  logic                         parity_bad_q;
  logic        [   INPUT_W-1:0] fallback_row_q;
  share_flags_t                 fallback_flags_q;

  always_ff @(posedge clk_i) begin
    if (phase_i[2]) begin
      level_one_q <= level_one;
      raised_q <= raised;
      parity_bad_q <= context_valid_sel_q && |field_bad;
      fallback_row_q <= after_found ? after_row : first_row;
      fallback_flags_q <= fallback_flags;
    end
  end

  // Phase 3: the remaining levels

  for (genvar level = 2; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned Nodes = NUM_INPUTS >> (2 * level);

    wrr_node_t [Nodes-1:0] node;

    for (genvar index = 0; index < Nodes; index++) begin : g_node
      wrr_node_t [TREE_RADIX-1:0] child;

      if (level == 2) begin : g_from_level_one
        assign child = level_one_q[TREE_RADIX*index+:TREE_RADIX];
      end else begin : g_from_level
        assign child = g_level[level-1].node[TREE_RADIX*index+:TREE_RADIX];
      end

      rdg_oarb_max4 u_max (
          .child_i(child),
          .node_o (node[index])
      );
    end
  end

  // The key of the root is not needed
  // verilator lint_off UNUSEDSIGNAL
  wrr_node_t root;
  // verilator lint_on UNUSEDSIGNAL

  assign root = g_level[TREE_LEVELS].node[0];
  assign winner_valid_o = root.valid;
  assign winner_row_o = parity_bad_q ? fallback_row_q : root.row;
  assign winner_flags_o = parity_bad_q ? fallback_flags_q : root.flags;

  logic               winner_valid_q;
  logic [INPUT_W-1:0] winner_row_q;
  logic [  SUM_W-1:0] weight_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_valid_q <= 1'b0;
      winner_row_q   <= '0;
      weight_sum_q   <= '0;
    end else if (phase_i[3]) begin
      winner_valid_q <= winner_valid_o;
      winner_row_q   <= winner_row_o;
      weight_sum_q   <= root.weight_sum;
    end
  end

  // Phase 4: update
  // The winner gives back the weight sum and every eligible value is limited to plus or minus
  // that sum. Rows that were not eligible keep their values, which the raise left alone. After
  // a parity error the values start from zero, so the raise is the weight alone.
  wrr_value_t [NUM_INPUTS-1:0] next_value;
  wrr_value_t [NUM_INPUTS-1:0] next_value_q;

  always_comb begin
    logic signed [WideWidth-1:0] wide;
    logic signed [WideWidth-1:0] bound;
    bound = WideWidth'(weight_sum_q);
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      if (parity_bad_q) begin
        wide = eligible_q[row] ? WideWidth'(weight_i[row]) : '0;
      end else begin
        wide = WideWidth'(raised_q[row]);
      end
      if (winner_valid_q && winner_row_q == INPUT_W'(row)) begin
        wide = wide - bound;
      end
      if (eligible_q[row] && wide > bound) begin
        wide = bound;
      end else if (eligible_q[row] && wide < -bound) begin
        wide = -bound;
      end
      next_value[row] = wide[VALUE_W-1:0];
    end
  end

  logic write_q;

  always_ff @(posedge clk_i) begin
    if (phase_i[PH_DECISION]) begin
      next_value_q <= next_value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= update_i;
    end
  end

  // Write, in the clock after the decision is taken
  logic                      inject_here;
  logic                      inject_taken_q;
  logic                      inject_done_q;
  logic [CONTEXT_WORD_W-1:0] write_word;

  assign inject_here = inject_i.arm && inject_i.context_ram && !inject_taken_q &&
      32'(inject_i.bank) == OUTPUT_INDEX;

  always_comb begin
    for (int unsigned field = 0; field < NUM_FIELDS; field++) begin
      logic [FIELD_W-2:0] values;
      values = next_value_q[field*FIELD_ROWS+:FIELD_ROWS];
      write_word[field*FIELD_W+:FIELD_W] = {^values, values};
    end
    if (inject_here) begin
      write_word = write_word ^ (CONTEXT_WORD_W'(1) << inject_i.bit_index);
    end
  end

  rdg_ram_1r1w #(
      .DEPTH      (CONTEXT_DEPTH),
      .WIDTH      (CONTEXT_WORD_W),
      .FIELD_WIDTH(FIELD_W),
      .MACRO      (1'b1)
  ) u_context (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (read_i && context_valid),
      .rd_addr_i(context_i),
      .rd_data_o(read_word),
      .wr_en_i  (write_q),
      .wr_addr_i(context_q),
      .wr_data_i(write_word),
      .wr_mask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_taken_q <= 1'b0;
      inject_done_q  <= 1'b0;
    end else begin
      inject_done_q <= write_q && inject_here;
      if (!inject_i.arm) begin
        inject_taken_q <= 1'b0;
      end else if (write_q && inject_here) begin
        inject_taken_q <= 1'b1;
      end
    end
  end

  assign inject_done_o  = inject_done_q;
  assign parity_error_o = write_q && parity_bad_q;

  // Valid bits and fallback pointers
  // A clear comes in phase 0 and a write in the clock after phase 4, so they never meet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_valid_q <= '0;
      pointer_q       <= START_ROWS;
    end else if (clear_i) begin
      context_valid_q <= '0;
      pointer_q       <= START_ROWS;
    end else if (write_q) begin
      for (int unsigned index = 0; index < CONTEXT_DEPTH; index++) begin
        if (context_q == CONTEXT_W'(index)) begin
          context_valid_q[index] <= 1'b1;
          if (parity_bad_q) begin
            pointer_q[index] <= fallback_row_q + 1'b1;
          end
        end
      end
    end
  end

  `RDG_ASSERT_INIT(a_tree_size,
                   NUM_INPUTS == (1 << (2 * TREE_LEVELS)) && TREE_LEVELS >= 2 &&
                   TREE_LEVELS <= 3)
  `RDG_ASSERT_INIT(a_class_field, NUM_CLASSES == (1 << CLASS_W))
  `RDG_ASSERT(a_context_known, read_i |-> !$isunknown(context_i), clk_i, rst_ni)
  `RDG_ASSERT(a_context_range, read_i |-> 32'(context_i) < NUM_CONTEXTS, clk_i, rst_ni)
  `RDG_ASSERT(a_context_held, write_q |-> context_q == context_i, clk_i, rst_ni)
  `RDG_ASSERT(a_update_winner, update_i |-> winner_valid_q && phase_i[PH_DECISION], clk_i,
              rst_ni)
  `RDG_ASSERT(a_clear_apart, clear_i |-> !write_q, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_read_known, read_word, phase_i[2] && $past(read_i) && context_valid_sel_q,
                       clk_i, rst_ni)
  `RDG_COVER(c_parity_error, parity_error_o, clk_i, rst_ni)
  `RDG_COVER(c_inject, write_q && inject_here, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Wait bound
  // While a context keeps its eligible set and weights, a row x of weight w among n eligible
  // rows of weight sum W loses at most ceil(W / w) + floor(2 (n - 1) W / w) decisions of the
  // context in a row. A change of set or weights, a parity error or a clear restarts the count.
  int unsigned                          wait_count_q[CONTEXT_DEPTH][NUM_INPUTS];
  logic        [NUM_INPUTS-1:0]               last_eligible_q[CONTEXT_DEPTH];
  logic        [NUM_INPUTS-1:0][WEIGHT_W-1:0] last_weight_q[CONTEXT_DEPTH];
  logic                                 wait_bound_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < CONTEXT_DEPTH; index++) begin
        last_eligible_q[index] <= '0;
        last_weight_q[index] <= '0;
        for (int unsigned row = 0; row < NUM_INPUTS; row++) wait_count_q[index][row] <= 0;
      end
      wait_bound_ok_q <= 1'b1;
    end else if (clear_i) begin
      for (int unsigned index = 0; index < CONTEXT_DEPTH; index++) begin
        last_eligible_q[index] <= '0;
      end
    end else if (update_i) begin
      automatic longint unsigned sum = 0;
      automatic longint unsigned count = 0;
      automatic longint unsigned weight;
      automatic longint unsigned bound;
      automatic longint unsigned waited;
      automatic logic restart;
      restart = parity_bad_q || last_eligible_q[context_q] != eligible_q ||
          last_weight_q[context_q] != weight_i;
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        if (eligible_q[row]) begin
          sum += longint'(weight_i[row]);
          count++;
        end
      end
      wait_bound_ok_q <= 1'b1;
      for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
        if (!eligible_q[row] || parity_bad_q || winner_row_q == INPUT_W'(row)) begin
          wait_count_q[context_q][row] <= 0;
        end else begin
          weight = longint'(weight_i[row]);
          bound = (sum + weight - 1) / weight + 2 * (count - 1) * sum / weight;
          waited = (restart ? 0 : longint'(wait_count_q[context_q][row])) + 1;
          wait_count_q[context_q][row] <= 32'(waited);
          if (waited > bound) wait_bound_ok_q <= 1'b0;
        end
      end
      last_eligible_q[context_q] <= parity_bad_q ? '0 : eligible_q;
      last_weight_q[context_q] <= weight_i;
    end
  end

  `RDG_ASSERT(a_wait_bound, wait_bound_ok_q, clk_i, rst_ni)
`endif

endmodule
