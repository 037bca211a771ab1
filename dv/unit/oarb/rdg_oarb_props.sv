// Service bound of one row in one crosspoint context of the output arbiter
//
// We count the decisions of the context that the tracked row loses in a row, from its last win
// or from the first decision under the current eligible set and weights, and compare the count
// with B = ceil(W / w_x) + floor(2 (n - 1) W / w_x) of the decision's own set. A clear and a
// decision that read a context parity error start the count again, as the specification
// states. The parity flag comes in the clock after the decision, so the count is updated there.

module rdg_oarb_props
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic       [SLOT_CYCLES-1:0]                phase_i,
    input logic                                        aligned_i,
    input port_mode_e                                  subport_mode_i,
    input logic       [ NUM_INPUTS-1:0][XP_QUEUES-1:0] nonempty_i,
    input logic       [ NUM_INPUTS-1:0]                fence_i,
    input logic       [  NUM_AREAS-1:0]                area_credit_i,
    input logic       [ NUM_INPUTS-1:0][ WEIGHT_W-1:0] weight_i,
    input logic                                        flush_i,
    input logic                                        clear_i,
    input logic                                        context_parity_i,
    input decision_t                                   decision_i,
    input logic       [    INPUT_W-1:0]                track_row_i,
    input logic       [     DEST_W-1:0]                track_dest_i,
    input logic       [    CLASS_W-1:0]                track_class_i
);

  localparam int unsigned CountW = 16;
  localparam int unsigned RowCountW = $clog2(NUM_INPUTS + 1);

  // Eligible rows of the tracked context and the weights, as the phase 0 sample takes them
  logic [NUM_INPUTS-1:0] eligible;
  logic dest_open;
  logic [NUM_INPUTS-1:0] eligible_q;
  logic [NUM_INPUTS-1:0][WEIGHT_W-1:0] weight_q;

  assign dest_open = (area_credit_i[track_dest_i] || flush_i) &&
      (track_dest_i == '0 || 32'(track_dest_i) == MC_DEST || subport_mode_i == MODE_SUBPORT);

  for (genvar row = 0; row < NUM_INPUTS; row++) begin : g_eligible
    assign eligible[row] = nonempty_i[row][32'(track_dest_i)*NUM_CLASSES+32'(track_class_i)] &&
        !fence_i[row] && dest_open;
  end

  always_ff @(posedge clk_i) begin
    if (aligned_i && phase_i[PH_DECIDE_START]) begin
      eligible_q <= eligible;
      weight_q <= weight_i;
    end
  end

  // Bound of the sampled set
  logic [CountW-1:0] weight_sum;
  logic [CountW-1:0] own_weight;
  logic [RowCountW-1:0] row_count;
  logic [CountW-1:0] bound;

  always_comb begin
    weight_sum = '0;
    row_count = '0;
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      if (eligible_q[row]) begin
        weight_sum = weight_sum + CountW'(weight_q[row]);
        row_count = row_count + 1'b1;
      end
    end
    own_weight = CountW'(weight_q[track_row_i]);
    bound = '1;
    if (own_weight != '0 && row_count != '0) begin
      bound = (weight_sum + own_weight - 1'b1) / own_weight +
          (CountW'(2) * CountW'(row_count - 1'b1) * weight_sum) / own_weight;
    end
  end

  // Decision of the tracked context
  logic watched;

  assign watched = decision_i.valid && phase_i[PH_DECISION] && decision_i.cls == track_class_i &&
      (32'(track_dest_i) == MC_DEST ? decision_i.cell_type == CELL_MULTICAST :
       decision_i.cell_type == CELL_UNICAST && 32'(decision_i.subport) == 32'(track_dest_i));

  // Losses in a row, updated in the clock after the decision
  logic pending_q;
  logic won_q;
  logic clear_seen_q;
  logic started_q;
  logic [NUM_INPUTS-1:0] last_eligible_q;
  logic [NUM_INPUTS-1:0][WEIGHT_W-1:0] last_weight_q;
  logic [CountW-1:0] pending_bound_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] bound_q;
  logic restart;

  assign restart = !started_q || clear_seen_q || context_parity_i ||
      eligible_q != last_eligible_q || weight_q != last_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      won_q <= 1'b0;
      clear_seen_q <= 1'b0;
      started_q <= 1'b0;
      last_eligible_q <= '0;
      last_weight_q <= '0;
      pending_bound_q <= '0;
      count_q <= '0;
      bound_q <= '0;
    end else begin
      pending_q <= watched;
      if (watched) begin
        won_q <= decision_i.row == track_row_i;
        pending_bound_q <= bound;
      end
      if (clear_i) clear_seen_q <= 1'b1;

      if (pending_q) begin
        clear_seen_q <= clear_i;
        started_q <= eligible_q[track_row_i];
        last_eligible_q <= eligible_q;
        last_weight_q <= weight_q;
        bound_q <= pending_bound_q;
        if (!eligible_q[track_row_i] || won_q) count_q <= '0;
        else if (restart) count_q <= CountW'(1);
        else if (count_q != '1) count_q <= count_q + 1'b1;
      end
    end
  end

  // Properties
  logic within_bound;

  assign within_bound = count_q <= bound_q;

`ifdef FORMAL
  a_within_bound : assert property (@(posedge clk_i) !rst_ni || within_bound);

  c_wait_three : cover property (@(posedge clk_i) rst_ni && count_q == CountW'(3));
  c_served_after_wait :
  cover property (@(posedge clk_i) rst_ni && pending_q && won_q && count_q >= CountW'(2));
  c_restart_losing :
  cover property (@(posedge clk_i) rst_ni && pending_q && !won_q && started_q && restart &&
                                   eligible_q[track_row_i] && count_q >= CountW'(2));
`else
  a_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |=> within_bound)
  else $error("row %0d lost %0d decisions of context %0d in a row, bound %0d", track_row_i,
              count_q, 32'(track_dest_i) * NUM_CLASSES + 32'(track_class_i), bound_q);
`endif

endmodule
