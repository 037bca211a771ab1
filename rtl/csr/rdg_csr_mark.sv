// Congestion marking settings and the counters of marked headers
//
// Software writes and reads the shadow MARK word of every output, stored as written with
// its byte strobes merged, and a commit copies all of them to their live copies in one
// clock, together with the other shadowed settings. Each output also counts the egress
// headers that its header builder sent with the mark.

`include "rdg_assert.svh"

module rdg_csr_mark
  import rdg_pkg::*;
  import rdg_csr_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        write_i,
    input  logic      [           15:2] write_addr_i,
    input  logic      [           15:2] read_addr_i,
    input  logic      [           31:0] wdata_i,
    input  logic      [            3:0] strb_i,
    input  logic                        commit_i,
    input  logic      [NUM_OUTPUTS-1:0] marked_i,
    output logic                        hit_o,
    output logic      [           31:0] rdata_o,
    output mark_cfg_t [NUM_OUTPUTS-1:0] mark_cfg_o
);

  // Decode
  // The decodes look at part of the address only.
  // verilator lint_off UNUSEDSIGNAL

  function automatic logic mark_hit(logic [15:2] a);
    return a[15:7] == REG_MARK[15:7] && 32'(a[6:2]) < NUM_OUTPUTS;
  endfunction

  function automatic logic marked_hit(logic [15:2] a);
    return a[15:6] == REG_CNT_MARKED[15:6] && 32'(a[5:2]) < NUM_OUTPUTS;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  logic                mark_write;
  logic                marked_write;
  logic [OUTPUT_W-1:0] write_output;
  logic [OUTPUT_W-1:0] read_output;

  assign mark_write = write_i && mark_hit(write_addr_i);
  assign marked_write = write_i && marked_hit(write_addr_i);
  assign write_output = word_output(write_addr_i);
  assign read_output = word_output(read_addr_i);
  assign hit_o = mark_hit(read_addr_i) || marked_hit(read_addr_i);

  // Settings
  mark_cfg_t [NUM_OUTPUTS-1:0] shadow_q;
  mark_cfg_t [NUM_OUTPUTS-1:0] live_q;
  logic      [NUM_OUTPUTS-1:0] select;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    assign select[o] = mark_write && write_output == OUTPUT_W'(o);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[o] <= '0;
        live_q[o]   <= '0;
      end else begin
        if (commit_i) begin
          live_q[o] <= shadow_q[o];
        end
        if (select[o]) begin
          shadow_q[o] <= merge(shadow_q[o], wdata_i, strb_i);
        end
      end
    end
  end

  assign mark_cfg_o = live_q;

  // Marked headers
  logic [NUM_OUTPUTS-1:0]                marked_q;
  logic [NUM_OUTPUTS-1:0]                count_clear;
  logic [NUM_OUTPUTS-1:0][COUNTER_W-1:0] count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
    end else begin
      marked_q <= marked_i;
    end
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_counter
    assign count_clear[o] = marked_write && write_output == OUTPUT_W'(o);

    rdg_csr_counter u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .inc_i  (COUNTER_INC_W'(marked_q[o])),
        .clear_i(count_clear[o]),
        .count_o(count[o])
    );
  end

  // Read
  always_comb begin
    rdata_o = '0;
    if (mark_hit(read_addr_i)) begin
      rdata_o = shadow_q[read_output];
    end else if (marked_hit(read_addr_i)) begin
      rdata_o = count[read_output];
    end
  end

  // Assertions
  `RDG_ASSERT(a_one_mark_written, $onehot0(select), clk_i, rst_ni)
  `RDG_ASSERT(a_live_only_on_commit, !commit_i |=> $stable(live_q), clk_i, rst_ni)
  `RDG_ASSERT(a_commit_copies_shadow, commit_i |=> live_q == $past(shadow_q), clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_mark_cfg_known, mark_cfg_o, clk_i, rst_ni)
  `RDG_COVER(c_mark_commit, commit_i && live_q != shadow_q, clk_i, rst_ni)
  `RDG_COVER(c_marked_count, marked_q != '0, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_mark_word, $bits(mark_cfg_t) == 32 && NUM_CLASSES == 8)
  `RDG_ASSERT_INIT(a_counters_in_table, NUM_OUTPUTS <= 16 && NUM_OUTPUTS == (1 << OUTPUT_W))
  `RDG_ASSERT_INIT(a_marks_below_fences, 32'(REG_MARK) + 4 * NUM_OUTPUTS <= 32'(REG_FENCE))

endmodule
