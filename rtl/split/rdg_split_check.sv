// CRC-16 check of PORT_EN and MC_AREA for the alive word

`include "rdg_assert.svh"

module rdg_split_check
  import rdg_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [SLOT_CYCLES-1:0]                   phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NUM_PORTS-1:0]                     port_en_i,
    input  logic [NUM_INPUTS-1:0][COUNT_W-1:0]       mc_area_i,
    output logic [SPLIT_CHECK_W-1:0]                 check_o
);

  localparam int unsigned StreamWidth = NUM_PORTS + NUM_INPUTS * SPLIT_AREA_W;
  localparam int unsigned ChunkWidth = StreamWidth / 2;

  // One CRC step over a chunk, bit by bit with the first bit at the top. It only
  // defines the check: the logic uses the masks below.
  function automatic logic [SPLIT_CHECK_W-1:0] crc_chunk(logic [SPLIT_CHECK_W-1:0] crc_in,
                                                         logic [ChunkWidth-1:0] data);
    logic [SPLIT_CHECK_W-1:0] crc;
    logic feedback;
    crc = crc_in;
    for (int i = ChunkWidth - 1; i >= 0; i--) begin
      feedback = crc[SPLIT_CHECK_W-1] ^ data[i];
      crc = {crc[SPLIT_CHECK_W-2:0], 1'b0};
      if (feedback) crc = crc ^ SPLIT_CHECK_POLY;
    end
    return crc;
  endfunction

  // The step is linear in the check and the data, so each check bit is the parity of
  // the data bits and check bits that reach it. These masks, found at elaboration, let
  // each bit be one balanced XOR tree in place of a chain as long as the chunk.
  typedef logic [SPLIT_CHECK_W-1:0][ChunkWidth-1:0] data_masks_t;
  typedef logic [SPLIT_CHECK_W-1:0][SPLIT_CHECK_W-1:0] check_masks_t;

  function automatic data_masks_t find_data_masks();
    data_masks_t masks;
    logic [SPLIT_CHECK_W-1:0] column;
    masks = '0;
    for (int k = 0; k < ChunkWidth; k++) begin
      column = crc_chunk('0, ChunkWidth'(1) << k);
      for (int j = 0; j < SPLIT_CHECK_W; j++) masks[j][k] = column[j];
    end
    return masks;
  endfunction

  function automatic check_masks_t find_check_masks();
    check_masks_t masks;
    logic [SPLIT_CHECK_W-1:0] column;
    masks = '0;
    for (int m = 0; m < SPLIT_CHECK_W; m++) begin
      column = crc_chunk(SPLIT_CHECK_W'(1) << m, '0);
      for (int j = 0; j < SPLIT_CHECK_W; j++) masks[j][m] = column[j];
    end
    return masks;
  endfunction

  localparam data_masks_t DataMasks = find_data_masks();
  localparam check_masks_t CheckMasks = find_check_masks();

  function automatic logic [SPLIT_CHECK_W-1:0] crc_fold(logic [SPLIT_CHECK_W-1:0] crc_in,
                                                        logic [ChunkWidth-1:0] data);
    logic [SPLIT_CHECK_W-1:0] crc;
    for (int j = 0; j < SPLIT_CHECK_W; j++) begin
      crc[j] = ^(data & DataMasks[j]) ^ ^(crc_in & CheckMasks[j]);
    end
    return crc;
  endfunction

  // Bit stream, first bit at the top
  logic [StreamWidth-1:0] stream;
  logic [NUM_INPUTS*SPLIT_AREA_W-1:0] areas;

  always_comb begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      areas[(NUM_INPUTS-1-i)*SPLIT_AREA_W+:SPLIT_AREA_W] = SPLIT_AREA_W'(mc_area_i[i]);
    end
  end

  assign stream = {port_en_i, areas};

  // The first half of the stream is folded in phase 1 and the second in phase 2, so the
  // check of the slot is ready for the alive word encoded in phase 3.
  logic [SPLIT_CHECK_W-1:0] partial_q;
  logic [SPLIT_CHECK_W-1:0] check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
      check_q   <= '0;
    end else begin
      if (phase_i[1]) partial_q <= crc_fold(SPLIT_CHECK_INIT, stream[StreamWidth-1-:ChunkWidth]);
      if (phase_i[2]) check_q <= crc_fold(partial_q, stream[ChunkWidth-1:0]);
    end
  end

  assign check_o = check_q;

  `RDG_ASSERT_INIT(a_stream_even, StreamWidth % 2 == 0)
  `RDG_ASSERT_INIT(a_area_fits, MC_AREA_MAX < (1 << SPLIT_AREA_W))

endmodule
