// Rate shaping settings and the counters of shaped slots
//
// Software writes and reads the shadow SHAPE word of every bucket, and a commit copies all
// of them to their live copies in one clock, together with the other shadowed settings. A
// write merges its byte strobes into the stored word before the rate is clamped, so a write
// of the low bytes alone over a stored rate of 65,536 stores 65,536 again. Each output also
// counts the slots that its arbiter reports as held back by the buckets alone.

`include "rdg_assert.svh"

module rdg_csr_shape
  import rdg_pkg::*;
  import rdg_csr_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          write_i,
    input  logic       [           15:2]                  write_addr_i,
    input  logic       [           15:2]                  read_addr_i,
    input  logic       [           31:0]                  wdata_i,
    input  logic       [            3:0]                  strb_i,
    input  logic                                          commit_i,
    input  logic       [NUM_OUTPUTS-1:0]                  shaped_i,
    output logic                                          hit_o,
    output logic       [           31:0]                  rdata_o,
    output shape_cfg_t [NUM_OUTPUTS-1:0][NUM_BUCKETS-1:0] shape_cfg_o
);

  localparam int unsigned BucketW = $clog2(NUM_BUCKETS);
  localparam int unsigned BucketSlots = 1 << BucketW;
  localparam int unsigned BlockWords = SHAPE_BLOCK_BYTES / 4;
  localparam int unsigned FirstBlock = 32'(REG_SHAPE) / SHAPE_BLOCK_BYTES;
  localparam int unsigned ShapeEnd = 32'(REG_SHAPE) + NUM_OUTPUTS * SHAPE_BLOCK_BYTES;
  localparam shape_cfg_t ShapeReset = '{
      enable: 1'b0,
      rate: SHAPE_RATE_W'(SHAPE_RATE_MAX),
      depth: SHAPE_DEPTH_W'(1)
  };

  // Decode
  // The decodes and field conversions look at part of their words only.
  // verilator lint_off UNUSEDSIGNAL

  function automatic logic shape_hit(logic [15:2] a);
    int unsigned block;
    block = 32'(a[15:5]);
    return block >= FirstBlock && block < FirstBlock + NUM_OUTPUTS && 32'(a[4:2]) < NUM_BUCKETS;
  endfunction

  function automatic logic [OUTPUT_W-1:0] shape_output(logic [15:2] a);
    return OUTPUT_W'(32'(a[15:5]) - FirstBlock);
  endfunction

  function automatic logic [BucketW-1:0] shape_bucket(logic [15:2] a);
    return a[BucketW+1:2];
  endfunction

  function automatic logic shaped_hit(logic [15:2] a);
    return a[15:7] == REG_CNT_SHAPED[15:7] && 32'(a[6:2]) < NUM_OUTPUTS;
  endfunction

  // Stored settings and their register word
  function automatic shape_word_t to_word(shape_cfg_t cfg);
    shape_word_t word;
    word        = '0;
    word.depth  = cfg.depth;
    word.enable = cfg.enable;
    word.rate   = cfg.rate;
    return word;
  endfunction

  function automatic shape_cfg_t from_word(shape_word_t word);
    shape_cfg_t cfg;
    cfg.enable = word.enable;
    cfg.depth  = word.depth;
    cfg.rate   = (32'(word.rate) > SHAPE_RATE_MAX) ? SHAPE_RATE_W'(SHAPE_RATE_MAX) : word.rate;
    return cfg;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  logic                shape_write;
  logic                shaped_write;
  logic [OUTPUT_W-1:0] write_output;
  logic [ BucketW-1:0] write_bucket;
  logic [OUTPUT_W-1:0] read_output;
  logic [ BucketW-1:0] read_bucket;
  logic [OUTPUT_W-1:0] read_counter;

  assign shape_write = write_i && shape_hit(write_addr_i);
  assign shaped_write = write_i && shaped_hit(write_addr_i);
  assign write_output = shape_output(write_addr_i);
  assign write_bucket = shape_bucket(write_addr_i);
  assign read_output = shape_output(read_addr_i);
  assign read_bucket = shape_bucket(read_addr_i);
  assign read_counter = word_output(read_addr_i);
  assign hit_o = shape_hit(read_addr_i) || shaped_hit(read_addr_i);

  // Buckets
  shape_cfg_t  [NUM_OUTPUTS-1:0][NUM_BUCKETS-1:0] shadow_q;
  shape_cfg_t  [NUM_OUTPUTS-1:0][NUM_BUCKETS-1:0] live_q;
  logic        [NUM_OUTPUTS-1:0][NUM_BUCKETS-1:0] select;
  shape_word_t [NUM_OUTPUTS-1:0][BucketSlots-1:0] shadow_words;

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_bucket
      assign select[o][b] = shape_write && write_output == OUTPUT_W'(o)
          && write_bucket == BucketW'(b);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shadow_q[o][b] <= ShapeReset;
          live_q[o][b]   <= ShapeReset;
        end else begin
          if (commit_i) begin
            live_q[o][b] <= shadow_q[o][b];
          end
          if (select[o][b]) begin
            shadow_q[o][b] <= from_word(merge(to_word(shadow_q[o][b]), wdata_i, strb_i));
          end
        end
      end

      assign shadow_words[o][b] = to_word(shadow_q[o][b]);

      `RDG_ASSERT(a_shadow_rate, 32'(shadow_q[o][b].rate) <= SHAPE_RATE_MAX, clk_i, rst_ni)
      `RDG_ASSERT(a_live_rate, 32'(live_q[o][b].rate) <= SHAPE_RATE_MAX, clk_i, rst_ni)
    end

    // Unmapped words of the block read zero.
    for (genvar b = NUM_BUCKETS; b < BucketSlots; b++) begin : g_unmapped
      assign shadow_words[o][b] = '0;
    end
  end

  assign shape_cfg_o = live_q;

  // Shaped slots
  logic [NUM_OUTPUTS-1:0]                shaped_q;
  logic [NUM_OUTPUTS-1:0]                count_clear;
  logic [NUM_OUTPUTS-1:0][COUNTER_W-1:0] count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shaped_q <= '0;
    end else begin
      shaped_q <= shaped_i;
    end
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_counter
    assign count_clear[o] = shaped_write && word_output(write_addr_i) == OUTPUT_W'(o);

    rdg_csr_counter u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .inc_i  (COUNTER_INC_W'(shaped_q[o])),
        .clear_i(count_clear[o]),
        .count_o(count[o])
    );
  end

  // Read
  always_comb begin
    rdata_o = '0;
    if (shape_hit(read_addr_i)) begin
      rdata_o = shadow_words[read_output][read_bucket];
    end else if (shaped_hit(read_addr_i)) begin
      rdata_o = count[read_counter];
    end
  end

  // Assertions
  `RDG_ASSERT(a_one_bucket_written, $onehot0(select), clk_i, rst_ni)
  `RDG_ASSERT(a_live_only_on_commit, !commit_i |=> $stable(live_q), clk_i, rst_ni)
  `RDG_ASSERT(a_commit_copies_shadow, commit_i |=> live_q == $past(shadow_q), clk_i, rst_ni)
  `RDG_ASSERT(a_write_hits_bucket,
              shape_write |-> 32'(write_output) < NUM_OUTPUTS && 32'(write_bucket) < NUM_BUCKETS,
              clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_shape_cfg_known, shape_cfg_o, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_buckets_in_block, NUM_BUCKETS <= BlockWords && $bits(shape_word_t) == 32)
  `RDG_ASSERT_INIT(a_blocks_aligned, 32'(REG_SHAPE) % SHAPE_BLOCK_BYTES == 0)
  `RDG_ASSERT_INIT(a_blocks_below_weights, ShapeEnd <= 32'(REG_WRR_WEIGHT))
  `RDG_ASSERT_INIT(a_counters_in_table,
                   32'(REG_CNT_SHAPED) + 4 * NUM_OUTPUTS <= 32'(REG_CNT_MARKED) &&
                   NUM_OUTPUTS == (1 << OUTPUT_W))
  `RDG_ASSERT_INIT(a_shape_reset, to_word(ShapeReset) == SHAPE_RESET)

endmodule
