// Multicast pool properties of one tracked row
//
// A reference copy of the fan-out bits of every address of row track_row_i follows the
// allocations, departures and reinits as the specification states them. The formal harness
// picks the row freely and the testbench binds one copy per row. Each property comes twice:
// a one-expression assertion for the proof (FORMAL) and concurrent SVA for the simulator.

module rdg_mcam_props
  import rdg_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic       [SLOT_CYCLES-1:0]             phase_i,
    input logic                                     aligned_i,
    input arrival_t   [ NUM_INPUTS-1:0]             arrival_i,
    input logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence_i,
    input logic       [ NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_i,
    input dequeue_t   [NUM_OUTPUTS-1:0]             dequeue_i,
    input logic       [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_i,
    input mc_alloc_t  [ NUM_INPUTS-1:0]             mc_alloc_i,
    input violation_t [ NUM_INPUTS-1:0]             violation_i,
    input mc_record_t [NUM_OUTPUTS-1:0]             mc_release_i,
    input logic       [    INPUT_W-1:0]             track_row_i
);

  localparam int unsigned LastPhase = SLOT_CYCLES - 1;
  localparam int unsigned RecordW = $clog2(NUM_OUTPUTS + 1);
  localparam int unsigned OwedW = $clog2(MC_AREA_MAX + 1) + 2;

  logic step;
  assign step = aligned_i && phase_i[LastPhase];

  // Reference fan-out bits: the arrival's copies without fenced or reinitialized
  // crosspoints, cleared by departures and reinits of the same phase 7
  logic [MC_AREA_MAX-1:0][NUM_OUTPUTS-1:0] bits_q, bits_d;
  logic [NUM_OUTPUTS-1:0] copies;
  logic [MC_AREA_MAX-1:0] live_before;
  logic [MC_AREA_MAX-1:0] live_after;
  logic [OwedW-1:0] emptied;
  logic [OwedW-1:0] live_count;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_copies
    assign copies[o] = arrival_i[track_row_i].fanout[o] && !fence_i[o][track_row_i]
                    && !reinit_i[o][track_row_i];
  end

  always_comb begin
    bits_d = bits_q;
    if (step) begin
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        if (dequeue_i[o].valid && dequeue_i[o].cell_type == CELL_MULTICAST
            && dequeue_i[o].row == track_row_i && 32'(dequeue_i[o].addr) < MC_AREA_MAX) begin
          bits_d[dequeue_i[o].addr][o] = 1'b0;
        end
        if (reinit_i[o][track_row_i]) begin
          for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) bits_d[addr][o] = 1'b0;
        end
      end
    end
    emptied = '0;
    live_count = '0;
    for (int unsigned addr = 0; addr < MC_AREA_MAX; addr++) begin
      live_before[addr] = |bits_q[addr];
      live_after[addr] = |bits_d[addr];
      emptied = emptied + OwedW'(live_before[addr] && !live_after[addr]);
      live_count = live_count + OwedW'(live_before[addr]);
    end
    if (mc_alloc_i[track_row_i].valid && 32'(mc_alloc_i[track_row_i].addr) < MC_AREA_MAX) begin
      bits_d[mc_alloc_i[track_row_i].addr] = copies;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bits_q <= '0;
    else bits_q <= bits_d;
  end

  // Release records owed to the row: addresses emptied, less records seen. A departure's
  // record can come at phase 4 of its own slot, before the bits clear, so the count is
  // judged at the end of phase 7.
  logic [RecordW-1:0] records;
  logic signed [OwedW:0] owed_q;
  logic signed [OwedW:0] owed_next;

  always_comb begin
    records = '0;
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      records = records + RecordW'(mc_release_i[o].valid && mc_release_i[o].row == track_row_i);
    end
  end

  assign owed_next = owed_q + (OwedW + 1)'(emptied) - (OwedW + 1)'(records);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owed_q <= '0;
    else owed_q <= owed_next;
  end

  // Pool full at the allocation, for the violation one clock later
  logic full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) full_q <= 1'b0;
    else full_q <= live_count >= OwedW'(mc_area_i[track_row_i]);
  end

  // Properties
  logic alloc_free;
  logic violation_full;
  logic record_owed;

  assign alloc_free = !(mc_alloc_i[track_row_i].valid
                        && (COUNT_W'(mc_alloc_i[track_row_i].addr) >= mc_area_i[track_row_i]
                            || live_before[mc_alloc_i[track_row_i].addr[$clog2(MC_AREA_MAX)-1:0]]));
  assign violation_full = !(violation_i[track_row_i].valid && !full_q);
  assign record_owed = !(step && owed_next < 0);

`ifdef FORMAL
  a_alloc_free : assert property (@(posedge clk_i) !rst_ni || alloc_free);
  a_violation_full : assert property (@(posedge clk_i) !rst_ni || violation_full);
`ifndef FORMAL_POOL_ONLY
  a_record_owed : assert property (@(posedge clk_i) !rst_ni || record_owed);
`endif
`else
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mc_alloc_i[track_row_i].valid |-> alloc_free)
  else $error("row %0d: address %0d allocated while live or outside the area", track_row_i,
              mc_alloc_i[track_row_i].addr);
  a_violation_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   violation_i[track_row_i].valid |-> full_q)
  else $error("row %0d: pool empty while an address of the area was free", track_row_i);
  a_record_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step |-> owed_next >= 0)
  else $error("row %0d: more release records than emptied addresses", track_row_i);
`endif

endmodule
