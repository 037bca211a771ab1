// Proof harness of the multicast address manager: free arrivals, fences and reinits. No
// copy departs: the departures now reach the pool through the arbiter's pick, the queue
// bank's head copies and the decision, which this harness does not model yet, so only
// reinits empty addresses here.

module formal_mcam
  import rdg_pkg::*;
(
    input logic                                     clk_i,
    input arrival_t   [ NUM_INPUTS-1:0]             arrival_i,
    input logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence_i,
    input logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;

  // Reset in the first clock only, then aligned from phase 1, as after the first strobe
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = !first_q;

  logic [PHASE_W-1:0] phase_count_q;
  logic [SLOT_CYCLES-1:0] phase;

  always_ff @(posedge clk_i) phase_count_q <= first_q ? PHASE_W'(1) : phase_count_q + PHASE_W'(1);
  assign phase = SLOT_CYCLES'(1) << phase_count_q;

  // Settings held for the whole run
  logic [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area;
  logic [INPUT_W-1:0] track_row;

  always_ff @(posedge clk_i) begin
    mc_area <= mc_area;
    track_row <= track_row;
  end

  mc_alloc_t [NUM_INPUTS-1:0] mc_alloc;
  violation_t [NUM_INPUTS-1:0] violation;
  mc_record_t [NUM_OUTPUTS-1:0] mc_release;

  rdg_mcam u_mcam (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .aligned_i      (1'b1),
      .arrival_i      (arrival_i),
      .fence_i        (fence_i),
      .mc_area_i      (mc_area),
      .pick_i         ('0),
      .mc_head_i      ('0),
      .decision_i     ('0),
      .dequeue_i      ('0),
      .reinit_i       (reinit_i),
      .occ_query_i    ('0),
      .immediate_i    ('0),
      .mc_alloc_o     (mc_alloc),
      .violation_o    (violation),
      .fence_release_o(),
      .reinit_release_o(),
      .records_pending_o(),
      .fence_drop_o   (),
      .mc_release_o   (mc_release),
      .mc_occupancy_o ()
  );

  rdg_mcam_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .aligned_i   (1'b1),
      .arrival_i   (arrival_i),
      .fence_i     (fence_i),
      .mc_area_i   (mc_area),
      .dequeue_i   ('0),
      .reinit_i    (reinit_i),
      .mc_alloc_i  (mc_alloc),
      .violation_i (violation),
      .mc_release_i(mc_release),
      .track_row_i (track_row)
  );

  // Reachability: a full pool, more allocations than addresses, and a release record of a
  // reinit
  logic [3:0] allocations_q;
  logic record_here;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      allocations_q <= '0;
    end else begin
      if (mc_alloc[track_row].valid && allocations_q != '1) allocations_q <= allocations_q + 4'd1;
    end
  end

  assign record_here = (mc_release[0].valid && mc_release[0].row == track_row)
                    || (mc_release[1].valid && mc_release[1].row == track_row);

  c_violation : cover property (@(posedge clk_i)
                                rst_n && violation[track_row].valid && mc_area[track_row] != '0);
  c_reuse : cover property (@(posedge clk_i) rst_n && 32'(allocations_q) > 32'(mc_area[track_row])
                                             && mc_area[track_row] > 1);
  c_reinit_record : cover property (@(posedge clk_i) rst_n && record_here);

  always_comb begin
    assume (phase[LastPhase] || reinit_i == '0);
    for (int unsigned row = 0; row < NUM_INPUTS; row++) begin
      assume (mc_area[row] <= COUNT_W'(MC_AREA_MAX));
    end
  end

endmodule
