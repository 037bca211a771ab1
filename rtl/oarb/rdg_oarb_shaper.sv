// Token buckets of one output
//
// Each bucket holds a token count with 16 fraction bits and a flag that tells whether it was
// enabled at its last update, and conforms while it is disabled or holds a whole token. Once per
// aligned slot, at the end of phase 4, an enabled bucket becomes min(T' - c, D) + R, where c is
// the charge of the slot's decision. We clamp both charge cases in the clock before, and the
// update edge adds the rate to both and selects one.

`include "rdg_assert.svh"

module rdg_oarb_shaper
  import rdg_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic       [SLOT_CYCLES-1:0]              phase_i,
    input  logic                                      aligned_i,
    input  port_mode_e                                subport_mode_i,
    input  shape_cfg_t [NUM_BUCKETS-1:0]              cfg_i,
    // Row and class do not matter to the buckets
    // verilator lint_off UNUSEDSIGNAL
    input  decision_t                                 decision_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [NUM_BUCKETS-1:0]              conform_o,
    output logic       [NUM_BUCKETS-1:0][TOKEN_W-1:0] tokens_o
);

  localparam int unsigned CELL = 1 << TOKEN_FRAC_W;

  typedef logic [TOKEN_W-1:0] token_t;

  logic   [NUM_BUCKETS-1:0][SHAPE_DEPTH_W-1:0] depth;
  logic   [NUM_BUCKETS-1:0][ SHAPE_RATE_W-1:0] rate;
  token_t [NUM_BUCKETS-1:0]                    depth_tokens;
  token_t [NUM_BUCKETS-1:0]                    held;
  logic   [NUM_BUCKETS-1:0]                    charge;
  logic                                        update;

  token_t [NUM_BUCKETS-1:0]                    kept_q;
  token_t [NUM_BUCKETS-1:0]                    spent_q;
  logic   [NUM_BUCKETS-1:0][ SHAPE_RATE_W-1:0] rate_q;
  token_t [NUM_BUCKETS-1:0]                    kept_sum;
  token_t [NUM_BUCKETS-1:0]                    spent_sum;
  token_t [NUM_BUCKETS-1:0]                    tokens_d;
  token_t [NUM_BUCKETS-1:0]                    tokens_q;
  logic   [NUM_BUCKETS-1:0]                    enabled_q;

  // Effective settings
  always_comb begin
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      depth[bucket] = (cfg_i[bucket].depth == '0) ? SHAPE_DEPTH_W'(1) : cfg_i[bucket].depth;
      rate[bucket] = (cfg_i[bucket].rate == '0) ? SHAPE_RATE_W'(1) : cfg_i[bucket].rate;
      depth_tokens[bucket] = {TOKEN_INT_W'(depth[bucket]), TOKEN_FRAC_W'(0)};
    end
  end

  // Count held
  // A bucket that was disabled at its last update counts as full.
  always_comb begin
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      held[bucket] = enabled_q[bucket] ? tokens_q[bucket] : depth_tokens[bucket];
      conform_o[bucket] = !cfg_i[bucket].enable || !enabled_q[bucket] ||
          (tokens_q[bucket][TOKEN_W-1:TOKEN_FRAC_W] != '0);
    end
  end

  assign tokens_o = held;

  // Clamp of both charge cases
  // The count and the settings hold from phase 0 to the update, so these registers are
  // current from phase 1 on, and they hold through waiting clocks. A count below one cell makes
  // a spent value that wraps, and it is never used, because such a bucket does not conform and
  // is not charged.
  always_ff @(posedge clk_i) begin
    if (|phase_i) begin
      for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        rate_q[bucket] <= rate[bucket];
        if (held[bucket][TOKEN_W-1:TOKEN_FRAC_W] >= TOKEN_INT_W'(depth[bucket])) begin
          kept_q[bucket] <= depth_tokens[bucket];
        end else begin
          kept_q[bucket] <= held[bucket];
        end
        if (held[bucket][TOKEN_W-1:TOKEN_FRAC_W] > TOKEN_INT_W'(depth[bucket])) begin
          spent_q[bucket] <= depth_tokens[bucket];
        end else begin
          spent_q[bucket] <= held[bucket] - token_t'(CELL);
        end
      end
    end
  end

  // Charge of the decision
  assign update = aligned_i & phase_i[PH_DECISION];

  always_comb begin
    charge[PORT_BUCKET] = decision_i.valid && !decision_i.discard;
    for (int unsigned subport = 0; subport < NUM_SUBPORTS; subport++) begin
      charge[1+subport] = decision_i.valid && !decision_i.discard &&
          decision_i.cell_type == CELL_UNICAST && decision_i.subport == SUBPORT_W'(subport) &&
          subport_mode_i == MODE_SUBPORT;
    end
  end

  // Refill
  // Both cases are added before the select, because the charge comes late from the mode.
  always_comb begin
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      kept_sum[bucket]  = kept_q[bucket] + token_t'(rate_q[bucket]);
      spent_sum[bucket] = spent_q[bucket] + token_t'(rate_q[bucket]);
      tokens_d[bucket]  = charge[bucket] ? spent_sum[bucket] : kept_sum[bucket];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q  <= '0;
      enabled_q <= '0;
    end else if (update) begin
      for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        if (cfg_i[bucket].enable) begin
          tokens_q[bucket] <= tokens_d[bucket];
        end
        enabled_q[bucket] <= cfg_i[bucket].enable;
      end
    end
  end

  // Update in one step, for the assertions
  function automatic int unsigned one_step(int unsigned count, logic spend, int unsigned limit,
                                           int unsigned refill);
    int unsigned left;
    left = spend ? count - CELL : count;
    return ((left < limit) ? left : limit) + refill;
  endfunction

  `RDG_ASSERT_INIT(a_buckets, NUM_BUCKETS == NUM_SUBPORTS + 1 && TOKEN_INT_W > SHAPE_DEPTH_W)
  `RDG_ASSERT_INIT(a_cell, SHAPE_RATE_MAX == CELL && PH_DECISION > PH_DECIDE_START)
  // Settings change only from the end of phase 7 to the start of phase 0, which keeps the clamp
  // registers current
  `RDG_ASSERT(a_cfg_stable,
              aligned_i && $past(aligned_i && |phase_i[SLOT_CYCLES-2:0]) |-> $stable(cfg_i),
              clk_i, rst_ni)
  `RDG_ASSERT(a_update_after_phase3, update |-> $past(phase_i[PH_DECISION-1]), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_conform_known, conform_o, clk_i, rst_ni)

  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_bucket_check
    `RDG_ASSERT(a_rate_range, cfg_i[bucket].rate <= SHAPE_RATE_W'(SHAPE_RATE_MAX), clk_i, rst_ni)
    // No underflow: a bucket is charged only while it holds a whole token
    `RDG_ASSERT(a_charge_whole,
                update && cfg_i[bucket].enable && charge[bucket] |-> held[bucket] >= token_t'(CELL),
                clk_i, rst_ni)
    `RDG_ASSERT(a_no_charge_discard, decision_i.discard |-> !charge[bucket], clk_i, rst_ni)
    // The count written never exceeds D + 1 cells of the depth it was written with. A later
    // depth decrease can leave it above the new bound until the next update clamps it.
    `RDG_ASSERT(a_written_bound,
                update && cfg_i[bucket].enable |->
                    tokens_d[bucket] <= token_t'((32'(depth[bucket]) + 1) * CELL),
                clk_i, rst_ni)
    `RDG_ASSERT(a_written_refill,
                update && cfg_i[bucket].enable |-> tokens_d[bucket] >= token_t'(rate[bucket]),
                clk_i, rst_ni)
    // The selected clamp equals the update taken in one step
    `RDG_ASSERT(a_written_exact,
                update && cfg_i[bucket].enable |-> 32'(tokens_d[bucket]) == one_step(
                    32'(held[bucket]), charge[bucket], 32'(depth_tokens[bucket]), 32'(rate[bucket])
                ),
                clk_i, rst_ni)
    `RDG_ASSERT(a_conform_rule,
                conform_o[bucket] == (!cfg_i[bucket].enable || held[bucket] >= token_t'(CELL)),
                clk_i, rst_ni)
  end

endmodule
