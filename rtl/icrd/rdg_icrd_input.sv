// Coalescer of one local input
//
// We keep a running total, a frozen flag, revoke repeats and a changed flag for each of the
// input's domains. A unicast record adds one, or two with its loan bit. All records of a slot
// land together at the end of phase 7, the credit records first and the control record after
// them. The totals add the held increments in the
// next phase 0, since only the flags are needed before that. At phase 0 we pick one domain
// for the egress header of the input's port (refresh turn, revoke repeat, changed domain,
// plain refresh), and in phase 1 we read its total and consume the pick.

`include "rdg_assert.svh"

module rdg_icrd_input
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  logic                                                 land_i,
  input  logic                                                 add_i,
  input  logic                                                 pick_i,
  input  logic                                                 read_i,
  input  logic                                                 refresh_turn_i,
  input  logic           [NUM_GROUPS-1:0][NUM_OUTPUTS-1:0]     uc_hit_i,
  input  logic           [NUM_GROUPS-1:0][NUM_OUTPUTS-1:0][SUBPORT_W-1:0] uc_subport_i,
  input  logic           [NUM_GROUPS-1:0][NUM_OUTPUTS-1:0]     uc_loan_i,
  input  logic           [NUM_GROUPS-1:0][MC_COUNT_W-1:0]      mc_count_i,
  input  ctrl_record_t   [NUM_GROUPS-1:0]                      ctrl_i,
  input  logic           [NUM_GROUPS-1:0]                      ctrl_row_hit_i,
  input  ctrl_record_t   [NUM_GROUPS-1:0]                      ctrl_held_i,
  input  logic           [NUM_GROUPS-1:0]                      ctrl_row_hit_held_i,
  output credit_update_t                                       credit_update_o
);

  localparam int unsigned UcPerGroup = NUM_OUTPUTS * NUM_SUBPORTS;

  typedef enum logic [1:0] {
    PICK_REFRESH,
    PICK_REVOKE,
    PICK_CHANGED
  } pick_source_e;

  logic [NUM_DOMAINS-1:0][TOTAL_W-1:0] total;
  logic [NUM_DOMAINS-1:0]              frozen;
  logic [NUM_DOMAINS-1:0]              revoke_req;
  logic [NUM_DOMAINS-1:0]              changed_req;
  logic [NUM_DOMAINS-1:0]              picked;
  logic [NUM_DOMAINS-1:0]              grant_hit;

  logic [DOMAIN_INDEX_W-1:0] pick_index_q;
  pick_source_e              pick_source_q;

  // Control record of each instance
  logic [NUM_GROUPS-1:0] ctrl_revoke;
  logic [NUM_GROUPS-1:0] ctrl_grant;
  logic [NUM_GROUPS-1:0] held_grant;

  logic [NUM_GROUPS-1:0][TOTAL_W-1:0] amount_more;

  for (genvar k = 0; k < NUM_GROUPS; k++) begin : g_ctrl
    assign amount_more[k] = TOTAL_W'(ctrl_held_i[k].amount) + 1'b1;
    assign ctrl_revoke[k] = ctrl_i[k].kind == CTRL_REVOKE;
    assign ctrl_grant[k] = ctrl_i[k].kind == CTRL_GRANT && ctrl_i[k].scope == SCOPE_DOMAIN;
    assign held_grant[k] = ctrl_held_i[k].kind == CTRL_GRANT &&
        ctrl_held_i[k].scope == SCOPE_DOMAIN;
  end

  // Loan bits of the landed unicast records
  // A lane lands on at most one domain of the input, so its loan bit is held once for the
  // lane and not in every domain that it can reach.
  logic [NUM_GROUPS-1:0][NUM_OUTPUTS-1:0] loan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loan_q <= '0;
    end else if (land_i) begin
      loan_q <= uc_loan_i;
    end
  end

  // Domain state
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    localparam int unsigned IncrementW = (d < MC_DOMAIN_BASE) ? 1 : MC_COUNT_W;

    logic [MC_COUNT_W-1:0] count;
    logic                  revoke;
    logic                  grant;
    logic                  held_grant_hit;
    logic [   LIMIT_W-1:0] held_amount;
    logic [IncrementW-1:0] increment_q;
    logic [   TOTAL_W-1:0] grant_operand;

    if (d < MC_DOMAIN_BASE) begin : g_unicast
      localparam int unsigned K = d / UcPerGroup;
      localparam int unsigned O = (d / NUM_SUBPORTS) % NUM_OUTPUTS;
      localparam int unsigned S = d % NUM_SUBPORTS;

      logic domain_match;
      logic output_match;
      logic loan_counted;

      assign count = MC_COUNT_W'(uc_hit_i[K][O] && uc_subport_i[K][O] == SUBPORT_W'(S));

      assign output_match = !ctrl_i[K].mc && ctrl_i[K].output_index == OUTPUT_W'(O);
      assign domain_match = output_match && ctrl_row_hit_i[K] &&
          ctrl_i[K].subport == SUBPORT_W'(S);

      always_comb begin
        unique case (ctrl_i[K].scope)
          SCOPE_DOMAIN: revoke = ctrl_revoke[K] && domain_match;
          SCOPE_OUTPUT: revoke = ctrl_revoke[K] && output_match;
          SCOPE_INPUT:  revoke = ctrl_revoke[K] && ctrl_row_hit_i[K];
          default:      revoke = 1'b0;
        endcase
      end

      assign grant = ctrl_grant[K] && domain_match;

      assign held_grant_hit = held_grant[K] && !ctrl_held_i[K].mc &&
          ctrl_held_i[K].output_index == OUTPUT_W'(O) && ctrl_row_hit_held_i[K] &&
          ctrl_held_i[K].subport == SUBPORT_W'(S);
      assign held_amount = ctrl_held_i[K].amount;

      // A loan adds its second credit through the grant operand, with the amount plus one
      // when a grant lands with it. The add then keeps one operand and a carry-in, as
      // without sharing.
      assign loan_counted = increment_q[0] && loan_q[K][O];

      always_comb begin
        if (held_grant_hit) begin
          grant_operand = loan_counted ? amount_more[K] : TOTAL_W'(held_amount);
        end else begin
          grant_operand = TOTAL_W'(loan_counted);
        end
      end
    end else begin : g_multicast
      localparam int unsigned K = d - MC_DOMAIN_BASE;

      logic domain_match;

      assign count = mc_count_i[K];
      assign domain_match = ctrl_i[K].mc && ctrl_row_hit_i[K];

      always_comb begin
        unique case (ctrl_i[K].scope)
          SCOPE_DOMAIN: revoke = ctrl_revoke[K] && domain_match;
          SCOPE_INPUT:  revoke = ctrl_revoke[K] && ctrl_row_hit_i[K];
          default:      revoke = 1'b0;
        endcase
      end

      assign grant = ctrl_grant[K] && domain_match;

      assign held_grant_hit = held_grant[K] && ctrl_held_i[K].mc && ctrl_row_hit_held_i[K];
      assign held_amount = ctrl_held_i[K].amount;

      // Multicast records carry no loan
      assign grant_operand = held_grant_hit ? TOTAL_W'(held_amount) : '0;
    end

    // Landing and pick effects
    // The credit records of a slot see the frozen flag from before its control record, so
    // a departure in the slot of a revoke counts and one in the slot of a grant is absorbed.
    // The increment they make is held, and the total adds it with the grant at the next phase 0.
    // A unicast increment is one, and a multicast one is the row's count of copies.
    logic [   TOTAL_W-1:0] total_q;
    logic                  frozen_q;
    logic [  REPEAT_W-1:0] repeats_q;
    logic                  changed_q;
    logic                  frozen_next;

    assign frozen_next = revoke || (frozen_q && !grant);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        increment_q <= '0;
      end else if (land_i) begin
        increment_q <= frozen_q ? '0 : IncrementW'(count);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        total_q <= '0;
      end else if (add_i) begin
        total_q <= total_q + TOTAL_W'(increment_q) + grant_operand;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        frozen_q  <= 1'b1;
        repeats_q <= REPEAT_W'(REVOKE_REPEATS);
        changed_q <= 1'b0;
      end else if (land_i) begin
        frozen_q <= frozen_next;
        if (revoke) begin
          repeats_q <= REPEAT_W'(REVOKE_REPEATS);
        end else if (grant) begin
          repeats_q <= '0;
        end
        if (grant || (!frozen_q && count != '0)) begin
          changed_q <= 1'b1;
        end
      end else if (picked[d]) begin
        changed_q <= 1'b0;
        if (pick_source_q == PICK_REVOKE) begin
          repeats_q <= repeats_q - 1'b1;
        end
      end
    end

    assign total[d] = total_q;
    assign frozen[d] = frozen_q;
    assign revoke_req[d] = frozen_q && repeats_q != '0;
    assign changed_req[d] = changed_q && !frozen_q;
    assign picked[d] = read_i && 32'(pick_index_q) == d;
    assign grant_hit[d] = grant;
  end

  // Round robins
  logic [DOMAIN_INDEX_W-1:0] refresh_pointer_q;
  logic                      revoke_valid;
  logic [DOMAIN_INDEX_W-1:0] revoke_index;
  logic                      changed_valid;
  logic [DOMAIN_INDEX_W-1:0] changed_index;

  rdg_icrd_rr #(
    .N(NUM_DOMAINS)
  ) u_revoke_rr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (revoke_req),
    .update_i(read_i && pick_source_q == PICK_REVOKE),
    .grant_i (pick_index_q),
    .valid_o (revoke_valid),
    .index_o (revoke_index)
  );

  rdg_icrd_rr #(
    .N(NUM_DOMAINS)
  ) u_changed_rr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (changed_req),
    .update_i(read_i && pick_source_q == PICK_CHANGED),
    .grant_i (pick_index_q),
    .valid_o (changed_valid),
    .index_o (changed_index)
  );

  // Pick at phase 0
  pick_source_e              pick_source;
  logic [DOMAIN_INDEX_W-1:0] pick_index;

  always_comb begin
    if (refresh_turn_i) begin
      pick_source = PICK_REFRESH;
      pick_index  = refresh_pointer_q;
    end else if (revoke_valid) begin
      pick_source = PICK_REVOKE;
      pick_index  = revoke_index;
    end else if (changed_valid) begin
      pick_source = PICK_CHANGED;
      pick_index  = changed_index;
    end else begin
      pick_source = PICK_REFRESH;
      pick_index  = refresh_pointer_q;
    end
  end

  function automatic logic [DOMAIN_INDEX_W-1:0] next_domain(logic [DOMAIN_INDEX_W-1:0] index);
    return (32'(index) == NUM_DOMAINS - 1) ? '0 : index + 1'b1;
  endfunction

  // Read at phase 1
  // The tables are padded to the index range, so that no read passes their end. The pick
  // index is below NUM_DOMAINS all the same, because both round robins and the refresh
  // pointer stay below it (asserted below), so the padded entries are never read.
  logic [(1 << DOMAIN_INDEX_W)-1:0][TOTAL_W-1:0] total_padded;
  logic [(1 << DOMAIN_INDEX_W)-1:0]              frozen_padded;
  logic [(1 << DOMAIN_INDEX_W)-1:0]              revoke_req_padded;

  assign total_padded = ((1 << DOMAIN_INDEX_W) * TOTAL_W)'(total);
  assign frozen_padded = (1 << DOMAIN_INDEX_W)'(frozen);
  assign revoke_req_padded = (1 << DOMAIN_INDEX_W)'(revoke_req);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_index_q      <= '0;
      pick_source_q     <= PICK_REFRESH;
      refresh_pointer_q <= '0;
      credit_update_o   <= '0;
    end else if (pick_i) begin
      pick_index_q  <= pick_index;
      pick_source_q <= pick_source;
    end else if (read_i) begin
      credit_update_o.revoke <= frozen_padded[pick_index_q];
      credit_update_o.domain <= DOMAIN_FIELD_W'(pick_index_q);
      credit_update_o.total  <= total_padded[pick_index_q];
      if (pick_source_q == PICK_REFRESH) begin
        refresh_pointer_q <= next_domain(refresh_pointer_q);
      end
    end
  end

  // Assertions
  `RDG_ASSERT(a_pick_in_range, read_i |-> 32'(pick_index_q) < NUM_DOMAINS, clk_i, rst_ni)
  `RDG_ASSERT(a_phases_apart, !(land_i && (pick_i || read_i)) && !(pick_i && read_i),
              clk_i, rst_ni)
  `RDG_ASSERT(a_add_before_read, !(add_i && (land_i || read_i)), clk_i, rst_ni)
  `RDG_ASSERT(a_revoke_pick_has_repeats,
              read_i && pick_source_q == PICK_REVOKE |-> revoke_req_padded[pick_index_q], clk_i,
              rst_ni)
  `RDG_ASSERT(a_revoke_index_in_range, revoke_valid |-> 32'(revoke_index) < NUM_DOMAINS, clk_i,
              rst_ni)
  `RDG_ASSERT(a_changed_index_in_range, changed_valid |-> 32'(changed_index) < NUM_DOMAINS,
              clk_i, rst_ni)
  `RDG_ASSERT(a_refresh_pointer_in_range, 32'(refresh_pointer_q) < NUM_DOMAINS, clk_i, rst_ni)
  `RDG_ASSERT(a_one_grant_per_instance, land_i |-> $countones(grant_hit) <= NUM_GROUPS,
              clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_update_known, credit_update_o, clk_i, rst_ni)

endmodule
