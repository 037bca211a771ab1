// Token buckets of one output against the arithmetic of the specification
//
// We keep our own count T and flag of every bucket, updated at the end of phase 4 from the
// settings and the decision of the slot, and check the shaper's T' and conformance against them.
// The count bound is stated against the depth of the update that made the count: a depth change
// at phase 0 keeps T, and only the next update clamps it. Without the shaper's outputs
// (Observed = 0) the module checks the decisions of an arbiter against its own buckets.

module rdg_oarb_shaper_props
  import rdg_pkg::*;
#(
    parameter bit Observed = 1'b1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic       [SLOT_CYCLES-1:0]                phase_i,
    input logic                                        aligned_i,
    input port_mode_e                                  subport_mode_i,
    input shape_cfg_t [NUM_BUCKETS-1:0]                cfg_i,
    input decision_t                                   decision_i,
    input logic       [NUM_BUCKETS-1:0]                conform_i,
    input logic       [NUM_BUCKETS-1:0][TOKEN_W-1:0]   tokens_i
);

  // Two spare bits, so a count that leaves its range shows instead of wrapping
  localparam int unsigned CountW = TOKEN_W + 2;
  localparam logic [CountW-1:0] Cell = CountW'(1) << TOKEN_FRAC_W;

  logic [NUM_BUCKETS-1:0][CountW-1:0] count_q;
  logic [NUM_BUCKETS-1:0] flag_q;
  logic [NUM_BUCKETS-1:0][SHAPE_DEPTH_W-1:0] update_depth_q;

  // Effective settings, T' and conformance
  logic [NUM_BUCKETS-1:0][SHAPE_DEPTH_W-1:0] depth;
  logic [NUM_BUCKETS-1:0][CountW-1:0] rate;
  logic [NUM_BUCKETS-1:0][CountW-1:0] full;
  logic [NUM_BUCKETS-1:0][CountW-1:0] held;
  logic [NUM_BUCKETS-1:0] conform;
  logic [NUM_BUCKETS-1:0] charged;
  logic [NUM_BUCKETS-1:0][CountW-1:0] taken;
  logic [NUM_BUCKETS-1:0][CountW-1:0] next_count;
  logic [NUM_BUCKETS-1:0][SHAPE_DEPTH_W-1:0] bound_depth;
  logic [NUM_BUCKETS-1:0][CountW-1:0] bound;
  logic update;
  logic sample;

  assign update = aligned_i && phase_i[PH_DECISION];
  assign sample = aligned_i && phase_i[PH_DECIDE_START];

  always_comb begin
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      depth[bucket] = (cfg_i[bucket].depth == '0) ? SHAPE_DEPTH_W'(1) : cfg_i[bucket].depth;
      rate[bucket] = (cfg_i[bucket].rate == '0) ? CountW'(1) : CountW'(cfg_i[bucket].rate);
      full[bucket] = CountW'(depth[bucket]) << TOKEN_FRAC_W;
      held[bucket] = flag_q[bucket] ? count_q[bucket] : full[bucket];
      conform[bucket] = !cfg_i[bucket].enable || held[bucket] >= Cell;

      charged[bucket] = decision_i.valid && !decision_i.discard &&
          (bucket == PORT_BUCKET || (subport_mode_i == MODE_SUBPORT &&
                                     decision_i.cell_type == CELL_UNICAST &&
                                     32'(decision_i.subport) + 1 == bucket));
      taken[bucket] = held[bucket] - (charged[bucket] ? Cell : '0);
      next_count[bucket] = ((taken[bucket] < full[bucket]) ? taken[bucket] : full[bucket]) +
          rate[bucket];

      bound_depth[bucket] = flag_q[bucket] ? update_depth_q[bucket] : depth[bucket];
      bound[bucket] = (CountW'(bound_depth[bucket]) + CountW'(1)) << TOKEN_FRAC_W;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      flag_q <= '0;
      update_depth_q <= '0;
    end else if (update) begin
      for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        flag_q[bucket] <= cfg_i[bucket].enable;
        if (cfg_i[bucket].enable) begin
          count_q[bucket] <= next_count[bucket];
          update_depth_q[bucket] <= depth[bucket];
        end
      end
    end
  end

  // Checks, one bit per bucket
  logic [NUM_BUCKETS-1:0] charge_ok;
  logic [NUM_BUCKETS-1:0] model_in_bound;
  logic [NUM_BUCKETS-1:0] tokens_in_bound;
  logic [NUM_BUCKETS-1:0] tokens_match;
  logic [NUM_BUCKETS-1:0] conform_match;

  always_comb begin
    for (int unsigned bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      charge_ok[bucket] = !update || !charged[bucket] || conform[bucket];
      model_in_bound[bucket] = held[bucket] <= bound[bucket];
      tokens_in_bound[bucket] = !Observed || CountW'(tokens_i[bucket]) <= bound[bucket];
      tokens_match[bucket] = !Observed || !(sample || update) ||
          CountW'(tokens_i[bucket]) == held[bucket];
      conform_match[bucket] = !Observed || !sample || conform_i[bucket] == conform[bucket];
    end
  end

`ifdef FORMAL
  a_charge_conforming : assert property (@(posedge clk_i) !rst_ni || &charge_ok);
  a_model_in_bound : assert property (@(posedge clk_i) !rst_ni || &model_in_bound);
  a_tokens_in_bound : assert property (@(posedge clk_i) !rst_ni || &tokens_in_bound);
  a_tokens_match : assert property (@(posedge clk_i) !rst_ni || &tokens_match);
  a_conform_match : assert property (@(posedge clk_i) !rst_ni || &conform_match);

  c_bucket_empty :
  cover property (@(posedge clk_i) rst_ni && sample && cfg_i[PORT_BUCKET].enable &&
                                   !conform[PORT_BUCKET]);
  c_clamped :
  cover property (@(posedge clk_i) rst_ni && update && flag_q[PORT_BUCKET] &&
                                   taken[PORT_BUCKET] > full[PORT_BUCKET]);
  c_subport_charged :
  cover property (@(posedge clk_i) rst_ni && update && charged[NUM_BUCKETS-1] &&
                                   held[NUM_BUCKETS-1] < 2 * Cell);
`else
  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_bucket
    a_charge_conforming :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     update && charged[bucket] |-> conform[bucket])
    else $error("bucket %0d charged a cell while it held %0d/65536", bucket, held[bucket]);

    a_model_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) model_in_bound[bucket])
    else $error("bucket %0d model count %0d above %0d", bucket, held[bucket], bound[bucket]);

    if (Observed) begin : g_observed
      a_tokens_in_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) tokens_in_bound[bucket])
      else $error("bucket %0d count %0d above %0d", bucket, tokens_i[bucket], bound[bucket]);

      a_tokens_match :
      assert property (@(posedge clk_i) disable iff (!rst_ni) sample || update |->
                       CountW'(tokens_i[bucket]) == held[bucket])
      else $error("bucket %0d count %0d, model %0d", bucket, tokens_i[bucket], held[bucket]);

      a_conform_match :
      assert property (@(posedge clk_i) disable iff (!rst_ni) sample |->
                       conform_i[bucket] == conform[bucket])
      else $error("bucket %0d conformance %b at the sample, model %b", bucket, conform_i[bucket],
                  conform[bucket]);
    end
  end
`endif

endmodule
