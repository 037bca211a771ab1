// Sharing state of the four crosspoints of one queue bank
//
// Each unicast domain holds its allocation, its lend and take-back flags and the granted,
// arrival and mark bits of recall. Allocations, granted, arrival and mark bits change at the
// end of the aligned phase 7 clock, from the slot's apply resets, grant, revoke, departure,
// arrivals and look. The flags follow at the end of the next phase 1: two evaluators take
// the departing and the granted crosspoint, and a crosspoint of an apply reset gets its
// flags in closed form, since all its allocations are G then.

`include "rdg_assert.svh"

module rdg_qm_share
  import rdg_pkg::*;
#(
    parameter int unsigned BANK_GROUP   = 0,
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic         [SLOT_CYCLES-1:0]                             phase_i,
    input  logic                                                       active_i,
    input  logic                                                       share_i,
    input  logic         [SHARE_SHIFT_W-1:0]                           shift_i,
    input  logic         [LIMIT_W-1:0]                                 limit_i,
    input  logic         [BANK_ROWS-1:0][COUNT_W-1:0]                  unicast_size_i,
    input  logic         [BANK_ROWS-1:0][ALLOC_W-1:0]                  guarantee_i,
    input  logic         [BANK_ROWS-1:0]                               change_i,
    input  logic         [BANK_ROWS-1:0]                               reinit_i,
    // The bank takes only the kind, scope and domain of the control record
    // verilator lint_off UNUSEDSIGNAL
    input  ctrl_record_t                                               ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                       depart_i,
    input  logic         [BANK_ROW_W-1:0]                              depart_row_i,
    input  logic         [SUBPORT_W-1:0]                               depart_subport_i,
    input  logic                                                       depart_lend_i,
    input  logic                                                       depart_take_i,
    input  logic         [BANK_ROWS-1:0]                               arrive_i,
    input  logic         [BANK_ROWS-1:0][SUBPORT_W-1:0]                arrive_subport_i,
    input  logic         [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_count_i,
    input  logic         [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0] area_next_i,
    input  logic                                                       look_i,
    output logic         [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][ALLOC_W-1:0] alloc_o,
    output share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              share_flags_o,
    output logic         [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_mark_o,
    output logic         [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]              recall_clear_o
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Signed width of the pool and threshold: four allocations, shifted by up to 3
  localparam int unsigned EvalWidth = ALLOC_W + 2 + (1 << SHARE_SHIFT_W) + 1;
  localparam int unsigned CountWidth = (COUNT_W > ALLOC_W) ? COUNT_W : ALLOC_W;

  // An allocation lies between 1 and XP_DEPTH, so it is stored less one in the width of an
  // address, which saves a flop per domain
  localparam int unsigned StoreWidth = $clog2(XP_DEPTH);

  typedef logic [NUM_SUBPORTS-1:0][ALLOC_W-1:0] row_alloc_t;
  typedef share_flags_t [NUM_SUBPORTS-1:0] row_flags_t;

  // Flags of one crosspoint from its allocations
  function automatic row_flags_t evaluate(row_alloc_t allocation, logic [COUNT_W-1:0] unicast,
                                          logic [ALLOC_W-1:0] guarantee,
                                          logic [LIMIT_W-1:0] limit,
                                          logic [SHARE_SHIFT_W-1:0] shift);
    row_flags_t flags;
    logic signed [EvalWidth-1:0] pool;
    logic signed [EvalWidth-1:0] threshold;
    logic signed [EvalWidth-1:0] value;
    pool = EvalWidth'(unicast);
    for (int index = 0; index < NUM_SUBPORTS; index++) begin
      pool = pool - EvalWidth'(allocation[index]);
    end
    threshold = EvalWidth'(guarantee) + (pool <<< shift);
    for (int index = 0; index < NUM_SUBPORTS; index++) begin
      value = EvalWidth'(allocation[index]);
      flags[index].lend = value < threshold && allocation[index] < ALLOC_W'(limit)
                       && pool >= EvalWidth'(1);
      flags[index].take = value > threshold && allocation[index] > guarantee;
    end
    return flags;
  endfunction

  logic alloc_clock;
  assign alloc_clock = phase_i[LastPhase] && active_i;

  // Control record of the slot, taken at phase 4 and used at phase 7
  logic                  grant_q;
  logic                  revoke_q;
  ctrl_scope_e           scope_q;
  logic [BANK_ROW_W-1:0] ctrl_row_q;
  logic [SUBPORT_W-1:0]  ctrl_subport_q;
  logic                  ctrl_unicast_q;
  logic                  ctrl_row_here;
  logic                  ctrl_column_here;

  assign ctrl_row_here = 32'(ctrl_i.row >> BANK_ROW_W) == BANK_GROUP;
  assign ctrl_column_here = 32'(ctrl_i.output_index) == OUTPUT_INDEX;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q        <= 1'b0;
      revoke_q       <= 1'b0;
      scope_q        <= SCOPE_DOMAIN;
      ctrl_row_q     <= '0;
      ctrl_subport_q <= '0;
      ctrl_unicast_q <= 1'b0;
    end else if (phase_i[4]) begin
      grant_q <= active_i && ctrl_i.kind == CTRL_GRANT && ctrl_i.scope == SCOPE_DOMAIN
              && !ctrl_i.mc && ctrl_row_here && ctrl_column_here;
      revoke_q <= active_i && ctrl_i.kind == CTRL_REVOKE;
      scope_q <= ctrl_i.scope;
      ctrl_row_q <= ctrl_i.row[BANK_ROW_W-1:0];
      ctrl_subport_q <= ctrl_i.subport;
      // Match of the row and column that the scope names
      case (ctrl_i.scope)
        SCOPE_DOMAIN: ctrl_unicast_q <= !ctrl_i.mc && ctrl_row_here && ctrl_column_here;
        SCOPE_OUTPUT: ctrl_unicast_q <= ctrl_column_here;
        default:      ctrl_unicast_q <= ctrl_row_here;
      endcase
    end
  end

  // Domains that the slot's revoke covers
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] revoked;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] granted_now;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] departing;

  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        logic row_match;
        logic sub_match;
        row_match = ctrl_row_q == BANK_ROW_W'(row);
        sub_match = ctrl_subport_q == SUBPORT_W'(sub);
        case (scope_q)
          SCOPE_DOMAIN: revoked[row][sub] = revoke_q && ctrl_unicast_q && row_match && sub_match;
          SCOPE_OUTPUT: revoked[row][sub] = revoke_q && ctrl_unicast_q;
          SCOPE_INPUT:  revoked[row][sub] = revoke_q && ctrl_unicast_q && row_match;
          default:      revoked[row][sub] = 1'b0;
        endcase
        granted_now[row][sub] = grant_q && row_match && sub_match;
        departing[row][sub] = depart_i && depart_row_i == BANK_ROW_W'(row)
                           && depart_subport_i == SUBPORT_W'(sub);
      end
    end
  end

  // Settings changed since the last phase 7. A change seen in a phase 7 clock itself
  // applies at the next one, because the bank's copies of the settings are new only then.
  logic [BANK_ROWS-1:0] pending_q, pending_d;
  logic [BANK_ROWS-1:0] apply;

  assign apply = {BANK_ROWS{alloc_clock}} & (reinit_i | pending_q);
  assign pending_d = (pending_q & ~{BANK_ROWS{alloc_clock}}) | change_i;

  // Allocations and recall bits
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][ALLOC_W-1:0] alloc, alloc_d;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][StoreWidth-1:0] stored_q;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] granted_q, granted_d;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] arrival_q, arrival_d;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] mark_q, mark_d;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] arrived;
  logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] cleared;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_alloc
    for (genvar sub = 0; sub < NUM_SUBPORTS; sub++) begin : g_domain
      assign alloc[row][sub] = ALLOC_W'(stored_q[row][sub]) + ALLOC_W'(1);
    end
  end

  // Allocation: apply reset, else grant, else departure. The look takes the state at the
  // end of the slot.
  always_comb begin
    alloc_d   = alloc;
    granted_d = granted_q;
    arrival_d = arrival_q;
    mark_d    = mark_q;
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
        logic [CountWidth-1:0] remaining;
        logic                  clear;
        logic                  idle;
        arrived[row][sub] = alloc_clock && arrive_i[row]
                         && arrive_subport_i[row] == SUBPORT_W'(sub);
        remaining = CountWidth'(area_count_i[row][sub]) - CountWidth'(departing[row][sub]);

        if (apply[row]) begin
          alloc_d[row][sub] = guarantee_i[row];
        end else if (alloc_clock && share_i && granted_now[row][sub]) begin
          alloc_d[row][sub] = (remaining > CountWidth'(guarantee_i[row]))
                            ? ALLOC_W'(remaining) : guarantee_i[row];
        end else if (alloc_clock && share_i && departing[row][sub] && depart_lend_i) begin
          alloc_d[row][sub] = alloc[row][sub] + ALLOC_W'(1);
        end else if (alloc_clock && share_i && departing[row][sub] && depart_take_i) begin
          alloc_d[row][sub] = alloc[row][sub] - ALLOC_W'(1);
        end

        if (alloc_clock && revoked[row][sub]) granted_d[row][sub] = 1'b0;
        if (alloc_clock && granted_now[row][sub]) granted_d[row][sub] = 1'b1;

        clear = revoked[row][sub] || arrived[row][sub];
        cleared[row][sub] = alloc_clock && mark_q[row][sub] && clear;
        idle = share_i && granted_d[row][sub] && alloc_d[row][sub] > guarantee_i[row]
            && area_next_i[row][sub] == '0 && !arrival_q[row][sub] && !arrived[row][sub];
        if (alloc_clock) begin
          mark_d[row][sub] = (mark_q[row][sub] && !clear) || (look_i && idle);
          arrival_d[row][sub] = !look_i && (arrival_q[row][sub] || arrived[row][sub]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      stored_q  <= '0;
      granted_q <= '0;
      arrival_q <= '0;
      mark_q    <= '0;
    end else begin
      pending_q <= pending_d;
      for (int row = 0; row < BANK_ROWS; row++) begin
        for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
          stored_q[row][sub] <= StoreWidth'(alloc_d[row][sub] - ALLOC_W'(1));
        end
      end
      granted_q <= granted_d;
      arrival_q <= arrival_d;
      mark_q    <= mark_d;
    end
  end

  assign alloc_o = alloc;
  assign recall_mark_o = mark_q;
  // A look never sets a mark that the same clock clears: a revoke leaves the domain not
  // granted and an arrival sets the arrival bit. The clear therefore needs none of the
  // look's compares.
  assign recall_clear_o = cleared;

  // Crosspoints to evaluate at the next phase 1. The departure's row and the control
  // record's row stay in their phase 4 registers until then.
  logic                 eval_depart_q;
  logic                 eval_grant_q;
  logic [BANK_ROWS-1:0] eval_apply_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_depart_q <= 1'b0;
      eval_grant_q  <= 1'b0;
      eval_apply_q  <= '0;
    end else if (alloc_clock) begin
      eval_depart_q <= depart_i;
      eval_grant_q  <= grant_q;
      eval_apply_q  <= apply;
    end else if (phase_i[1]) begin
      eval_depart_q <= 1'b0;
      eval_grant_q  <= 1'b0;
      eval_apply_q  <= '0;
    end
  end

  // Evaluators and flags
  row_flags_t depart_flags;
  row_flags_t grant_flags;
  share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0] flags_q, flags_d;

  assign depart_flags = evaluate(alloc[depart_row_i], unicast_size_i[depart_row_i],
                                 guarantee_i[depart_row_i], limit_i, shift_i);
  assign grant_flags = evaluate(alloc[ctrl_row_q], unicast_size_i[ctrl_row_q],
                                guarantee_i[ctrl_row_q], limit_i, shift_i);

  always_comb begin
    flags_d = flags_q;
    if (phase_i[1]) begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        if (eval_depart_q && depart_row_i == BANK_ROW_W'(row)) begin
          flags_d[row] = share_i ? depart_flags : '0;
        end
        if (eval_grant_q && ctrl_row_q == BANK_ROW_W'(row)) begin
          flags_d[row] = share_i ? grant_flags : '0;
        end
        // Every allocation at G: lend while the pool is not empty and G is below the limit
        if (eval_apply_q[row]) begin
          for (int sub = 0; sub < NUM_SUBPORTS; sub++) begin
            flags_d[row][sub].lend = share_i
                && unicast_size_i[row] > COUNT_W'({guarantee_i[row], 2'b00})
                && guarantee_i[row] < ALLOC_W'(limit_i);
            flags_d[row][sub].take = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q <= flags_d;
    end
  end

  assign share_flags_o = flags_q;

  // Invariants at sharing crosspoints whose settings are settled
  logic boundary;
  logic flags_settled;

  assign boundary = phase_i[0] && active_i && share_i;
  assign flags_settled = (|phase_i[LastPhase:2]) && active_i && share_i;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_check
    logic [EvalWidth-1:0] total;
    logic                 settled;
    always_comb begin
      total = '0;
      for (int sub = 0; sub < NUM_SUBPORTS; sub++) total = total + EvalWidth'(alloc[row][sub]);
    end
    assign settled = !pending_q[row];

    `RDG_ASSERT(a_pool_not_negative,
                boundary && settled |-> total <= EvalWidth'(unicast_size_i[row]), clk_i, rst_ni)
    `RDG_ASSERT(a_flags_fresh,
                flags_settled && settled |-> flags_q[row] == evaluate(
                    alloc[row], unicast_size_i[row], guarantee_i[row], limit_i, shift_i),
                clk_i, rst_ni)

    for (genvar sub = 0; sub < NUM_SUBPORTS; sub++) begin : g_domain
      `RDG_ASSERT(a_alloc_bounds,
                  boundary && settled |-> alloc[row][sub] >= guarantee_i[row]
                  && alloc[row][sub] <= ALLOC_W'(limit_i), clk_i, rst_ni)
      `RDG_ASSERT(a_area_within_alloc,
                  boundary && settled |-> CountWidth'(area_count_i[row][sub])
                  <= CountWidth'(alloc[row][sub]), clk_i, rst_ni)
      `RDG_ASSERT(a_alloc_stored,
                  alloc_clock |-> alloc_d[row][sub] >= ALLOC_W'(1)
                  && alloc_d[row][sub] <= ALLOC_W'(XP_DEPTH), clk_i, rst_ni)
      `RDG_ASSERT(a_one_flag, !(flags_q[row][sub].lend && flags_q[row][sub].take), clk_i, rst_ni)
      `RDG_ASSERT(a_mark_granted, mark_q[row][sub] |-> granted_q[row][sub], clk_i, rst_ni)
      // Grants and applies leave marks alone. Each follows a revoke of its domains, which
      // has cleared the mark already, and a grant or apply leaves A = G or cells queued,
      // so the look of its slot sets no mark either.
      `RDG_ASSERT(a_grant_apply_unmarked,
                  alloc_clock && (granted_now[row][sub] || apply[row]) |-> !mark_q[row][sub],
                  clk_i, rst_ni)
      `RDG_COVER(c_loan, alloc_clock && share_i && departing[row][sub] && depart_lend_i, clk_i,
                 rst_ni)
      `RDG_COVER(c_take, alloc_clock && share_i && departing[row][sub] && depart_take_i, clk_i,
                 rst_ni)
      `RDG_COVER(c_mark, !mark_q[row][sub] && mark_d[row][sub], clk_i, rst_ni)
    end
  end

  `RDG_ASSERT(a_flags_at_phase1, !phase_i[1] |-> flags_d == flags_q, clk_i, rst_ni)
  `RDG_ASSERT(a_marks_at_phase7, !alloc_clock |-> mark_d == mark_q, clk_i, rst_ni)
  `RDG_ASSERT(a_clear_exact, cleared == (mark_q & ~mark_d), clk_i, rst_ni)
  `RDG_ASSERT(a_look_at_phase7, look_i |-> phase_i[LastPhase], clk_i, rst_ni)
  `RDG_ASSERT(a_one_departure_flag, alloc_clock && depart_i && share_i |-> !(depart_lend_i && depart_take_i), clk_i, rst_ni)

endmodule
