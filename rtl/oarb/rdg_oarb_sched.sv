// Class scheduler state of one output
//
// We keep the owed service M and the weighted value V per destination and class. The pick at
// phase 0 reads only the behind flags and a registered table of pairwise V comparisons, so the
// update of the decided destination is spread over the slot: select in phase 1, add in phase 2,
// clamp V in phase 3, compare in phase 4, and write at the end of phase 4 with the rest of the
// arbiter state. A class whose settings change has its M cut to zero at once.

`include "rdg_assert.svh"

module rdg_oarb_sched
  import rdg_pkg::*;
  import rdg_oarb_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [SLOT_CYCLES-1:0]                  phase_i,
    input  logic [  NUM_DESTS-1:0]                  dest_i,
    input  logic [  NUM_DESTS-1:0][NUM_CLASSES-1:0] eligible_i,
    input  logic [  NUM_DESTS-1:0][    CLASS_W-1:0] class_i,
    input  logic [  NUM_DESTS-1:0]                  weighted_i,
    input  logic [NUM_CLASSES-1:0]                  strict_i,
    input  logic [NUM_CLASSES-1:0][   MIN_BW_W-1:0] min_bw_i,
    input  logic                                    update_i,
    output logic [  NUM_DESTS-1:0][NUM_CLASSES-1:0] behind_o,
    output logic [  NUM_DESTS-1:0][  NUM_PAIRS-1:0] ahead_o
);

  localparam int unsigned OwedWideWidth = OWED_W + 1;
  localparam int unsigned ValueWideWidth = CLASS_VALUE_W + 1;
  localparam logic signed [OwedWideWidth-1:0] OwedFloor = OwedWideWidth'(OWED_FLOOR);
  localparam logic signed [OwedWideWidth-1:0] OwedCeiling = OwedWideWidth'(OWED_CEILING);
  localparam logic signed [ValueWideWidth-1:0] ValueMax = ValueWideWidth'(CLASS_VALUE_MAX);
  localparam logic signed [ValueWideWidth-1:0] ValueMin = ValueWideWidth'(CLASS_VALUE_MIN);

  owed_t                                              owed_q          [NUM_DESTS][NUM_CLASSES];
  class_value_t                                       value_q         [NUM_DESTS][NUM_CLASSES];
  logic         [  NUM_DESTS-1:0][     NUM_PAIRS-1:0] ahead_q;

  logic         [NUM_CLASSES-1:0][CLASS_WEIGHT_W-1:0] weight;
  owed_t        [NUM_CLASSES-1:0]                     chosen_owed;
  class_value_t [NUM_CLASSES-1:0]                     chosen_value;
  logic         [NUM_CLASSES-1:0]                     chosen_eligible;
  logic         [NUM_CLASSES-1:0]                     chosen_decided;
  logic                                               chosen_weighted;
  logic         [CLASS_SUM_W-1:0]                     weight_sum;

  owed_t        [NUM_CLASSES-1:0]                     owed_s1_q;
  class_value_t [NUM_CLASSES-1:0]                     value_s1_q;
  logic         [NUM_CLASSES-1:0]                     eligible_s1_q;
  logic         [NUM_CLASSES-1:0]                     decided_s1_q;
  logic                                               weighted_s1_q;
  logic         [CLASS_SUM_W-1:0]                     weight_sum_s1_q;

  owed_t        [NUM_CLASSES-1:0]                     next_owed;
  class_value_t [NUM_CLASSES-1:0]                     next_value;
  owed_t        [NUM_CLASSES-1:0]                     owed_s2_q;
  class_value_t [NUM_CLASSES-1:0]                     value_s2_q;
  logic         [NUM_CLASSES-1:0]                     eligible_s2_q;
  logic                                               weighted_s2_q;
  logic         [CLASS_SUM_W-1:0]                     weight_sum_s2_q;

  class_value_t [NUM_CLASSES-1:0]                     clamped_value;
  class_value_t [NUM_CLASSES-1:0]                     value_s3_q;

  logic         [  NUM_PAIRS-1:0]                     next_ahead;

  logic         [NUM_CLASSES-1:0]                     strict_q;
  logic         [NUM_CLASSES-1:0][      MIN_BW_W-1:0] min_bw_q;
  logic         [NUM_CLASSES-1:0]                     changed;

  // Settings change
  // A commit shows as new settings from the clock after phase 7, and the pick of phase 0 must
  // already see M at zero, so the changed classes mask the behind flags until the clamp is
  // written at the end of phase 0. Both hold through waiting clocks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_q <= '1;
      min_bw_q <= '0;
    end else if (|phase_i) begin
      strict_q <= strict_i;
      min_bw_q <= min_bw_i;
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      changed[cls] = (strict_i[cls] != strict_q[cls]) || (min_bw_i[cls] != min_bw_q[cls]);
    end
  end

  // Behind and the comparison table
  always_comb begin
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        behind_o[dest][cls] = $signed(owed_q[dest][cls]) > 0 && !changed[cls];
      end
    end
  end

  assign ahead_o = ahead_q;

  // Phase 1: values of the decided destination and the eligible weight sum
  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      weight[cls] = CLASS_WEIGHT_W'(min_bw_i[cls]) + CLASS_WEIGHT_W'(1);
    end
  end

  always_comb begin
    logic [CLASS_W-1:0] decided_index;
    chosen_owed     = '0;
    chosen_value    = '0;
    chosen_eligible = '0;
    chosen_weighted = 1'b0;
    decided_index   = '0;
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        chosen_owed[cls]  = chosen_owed[cls] | (dest_i[dest] ? owed_q[dest][cls] : '0);
        chosen_value[cls] = chosen_value[cls] | (dest_i[dest] ? value_q[dest][cls] : '0);
      end
      chosen_eligible = chosen_eligible | (dest_i[dest] ? eligible_i[dest] : '0);
      chosen_weighted = chosen_weighted | (dest_i[dest] & weighted_i[dest]);
      decided_index   = decided_index | (dest_i[dest] ? class_i[dest] : '0);
    end
    chosen_decided = '0;
    chosen_decided[decided_index] = 1'b1;
  end

  always_comb begin
    weight_sum = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      weight_sum = weight_sum + (chosen_eligible[cls] ? CLASS_SUM_W'(weight[cls]) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_i[1]) begin
      owed_s1_q       <= chosen_owed;
      value_s1_q      <= chosen_value;
      eligible_s1_q   <= chosen_eligible;
      decided_s1_q    <= chosen_decided;
      weighted_s1_q   <= chosen_weighted;
      weight_sum_s1_q <= weight_sum;
    end
  end

  // Phase 2: add and saturate
  always_comb begin
    logic signed [ OwedWideWidth-1:0] owed_wide;
    logic signed [ValueWideWidth-1:0] value_wide;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      owed_wide = OwedWideWidth'($signed(owed_s1_q[cls]));
      if (eligible_s1_q[cls]) begin
        owed_wide = owed_wide + OwedWideWidth'(min_bw_i[cls]);
      end
      if (decided_s1_q[cls]) begin
        owed_wide = owed_wide - OwedWideWidth'(CELL_UNITS);
      end
      if (owed_wide > OwedCeiling) begin
        next_owed[cls] = OWED_W'(OwedCeiling);
      end else if (owed_wide < OwedFloor) begin
        next_owed[cls] = OWED_W'(OwedFloor);
      end else begin
        next_owed[cls] = owed_wide[OWED_W-1:0];
      end

      value_wide = ValueWideWidth'($signed(value_s1_q[cls]));
      if (eligible_s1_q[cls]) begin
        value_wide = value_wide + ValueWideWidth'(weight[cls]);
      end
      if (decided_s1_q[cls]) begin
        value_wide = value_wide - ValueWideWidth'(weight_sum_s1_q);
      end
      if (!weighted_s1_q) begin
        next_value[cls] = value_s1_q[cls];
      end else if (value_wide > ValueMax) begin
        next_value[cls] = CLASS_VALUE_W'(ValueMax);
      end else if (value_wide < ValueMin) begin
        next_value[cls] = CLASS_VALUE_W'(ValueMin);
      end else begin
        next_value[cls] = value_wide[CLASS_VALUE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_i[2]) begin
      owed_s2_q       <= next_owed;
      value_s2_q      <= next_value;
      eligible_s2_q   <= eligible_s1_q;
      weighted_s2_q   <= weighted_s1_q;
      weight_sum_s2_q <= weight_sum_s1_q;
    end
  end

  // Phase 3: clamp V of the eligible classes after a weighted pick
  // The pick compares V before the class adds its weight, so in steady state V runs up to the
  // weight sum plus the class's own weight. The upper bound keeps that room, and a bound of the
  // sum alone would bias the shares.
  always_comb begin
    class_value_t floor;
    class_value_t ceiling;
    logic         limited;
    floor = -class_value_t'(weight_sum_s2_q);
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      ceiling = class_value_t'(weight_sum_s2_q) + class_value_t'(weight[cls]);
      limited = weighted_s2_q & eligible_s2_q[cls];
      if (limited && $signed(value_s2_q[cls]) > $signed(ceiling)) begin
        clamped_value[cls] = ceiling;
      end else if (limited && $signed(value_s2_q[cls]) < $signed(floor)) begin
        clamped_value[cls] = floor;
      end else begin
        clamped_value[cls] = value_s2_q[cls];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_i[3]) begin
      value_s3_q <= clamped_value;
    end
  end

  // Phase 4: pairwise compares, the lower class winning a tie
  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned a = 0; a < NUM_CLASSES; a++) begin
      for (int unsigned b = a + 1; b < NUM_CLASSES; b++) begin
        next_ahead[pair] = $signed(value_s3_q[a]) >= $signed(value_s3_q[b]);
        pair++;
      end
    end
  end

  // Write at the end of phase 4, and the commit clamp of M
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          owed_q[dest][cls]  <= '0;
          value_q[dest][cls] <= '0;
        end
      end
      ahead_q <= '1;
    end else begin
      for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          if (phase_i[PH_DECISION] && update_i && dest_i[dest]) begin
            owed_q[dest][cls]  <= owed_s2_q[cls];
            value_q[dest][cls] <= value_s3_q[cls];
          end else if (|phase_i && changed[cls] && $signed(owed_q[dest][cls]) > 0) begin
            owed_q[dest][cls] <= '0;
          end
        end
        if (phase_i[PH_DECISION] && update_i && dest_i[dest]) begin
          ahead_q[dest] <= next_ahead;
        end
      end
    end
  end

  `RDG_ASSERT_INIT(a_pairs, NUM_PAIRS == NUM_CLASSES * (NUM_CLASSES - 1) / 2 && PH_DECISION == 4)
  `RDG_ASSERT(a_dest_onehot, $onehot0(dest_i), clk_i, rst_ni)
  `RDG_ASSERT(a_update_dest, phase_i[PH_DECISION] && update_i |-> $onehot(dest_i), clk_i, rst_ni)
  `RDG_ASSERT(a_update_eligible,
              phase_i[PH_DECISION] && update_i |-> |(eligible_s1_q & decided_s1_q), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_write_known, {owed_s2_q, value_s3_q, next_ahead},
                       phase_i[PH_DECISION] && update_i, clk_i, rst_ni)
  // Settings change at the slot boundary, never while a decision is written
  `RDG_ASSERT(a_change_apart, phase_i[PH_DECISION] && update_i |-> changed == '0, clk_i, rst_ni)

endmodule
