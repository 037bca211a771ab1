// Flow-control exchange
//
// Every record of this slot gets its own SEC-DED code and leaves on xch_o during phase 5.
// The three peer buses, registered once by the chip top, are sampled in phase 6, and each
// record is corrected or, on a double error, dropped. The own records are delayed so that
// all four sources reach the coalescer together during phase 7.

`include "rdg_assert.svh"

module rdg_fcx
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic [SLOT_CYCLES-1:0]              phase_i,
  input  logic                                aligned_i,
  input  xch_records_t                        records_i,
  output xch_bus_t                            xch_o,
  input  xch_bus_t     [XCH_PEERS-1:0]        xch_i,
  output xch_records_t [NUM_GROUPS-1:0]       records_o,
  output logic         [XCH_ERROR_W-1:0]      single_error_o,
  output logic         [XCH_ERROR_W-1:0]      double_error_o
);

  // Outputs of the common search and decode blocks that we do not need stay open.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned ImmPadW = IMM_CHUNKS * IMM_CHUNK_W;
  localparam int unsigned ErrorBits = XCH_PEERS * XCH_RECORDS;

  logic send;
  logic receive;

  assign send = aligned_i && phase_i[PH_XCH_OUT-1];
  assign receive = aligned_i && phase_i[PH_XCH_IN];

  // Encode
  xch_bus_t           encoded;
  logic [ImmPadW-1:0] immediate_out;

  assign immediate_out = ImmPadW'(records_i.immediate);

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_encode_lane
    rdg_secded_enc #(
      .DATA_WIDTH(UC_RECORD_W)
    ) u_uc_enc (
      .data_i(records_i.uc[o]),
      .code_o(encoded.uc[o])
    );

    // A multicast record's valid bit is found late in the clock, so the record is coded
    // as valid ahead and the bit selects it or the idle code of zeros at the end.
    mc_record_t                       mc_valid_record;
    logic [$bits(encoded.mc[o])-1:0] mc_code;

    assign mc_valid_record = '{valid: 1'b1, row: records_i.mc[o].row};

    rdg_secded_enc #(
      .DATA_WIDTH(MC_RECORD_W)
    ) u_mc_enc (
      .data_i(mc_valid_record),
      .code_o(mc_code)
    );

    assign encoded.mc[o] = records_i.mc[o].valid ? mc_code : '0;
  end

  for (genvar c = 0; c < IMM_CHUNKS; c++) begin : g_encode_immediate
    rdg_secded_enc #(
      .DATA_WIDTH(IMM_CHUNK_W)
    ) u_imm_enc (
      .data_i(immediate_out[c*IMM_CHUNK_W+:IMM_CHUNK_W]),
      .code_o(encoded.immediate[c])
    );
  end

  rdg_secded_enc #(
    .DATA_WIDTH(CTRL_RECORD_W)
  ) u_ctrl_enc (
    .data_i(records_i.ctrl),
    .code_o(encoded.ctrl)
  );

  // Outgoing bus and own records
  // An all-zero bus is a valid code of idle records, so the bus rests at zero.
  xch_bus_t     xch_q;
  xch_records_t own_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xch_q <= '0;
      own_q <= '0;
    end else begin
      xch_q <= send ? encoded : '0;
      if (send) begin
        own_q <= records_i;
      end
    end
  end

  assign xch_o = xch_q;

  // Decode
  xch_records_t [XCH_PEERS-1:0]                  decoded;
  logic         [XCH_PEERS-1:0][XCH_RECORDS-1:0] single_error;
  logic         [XCH_PEERS-1:0][XCH_RECORDS-1:0] double_error;

  for (genvar p = 0; p < XCH_PEERS; p++) begin : g_peer
    logic [ImmPadW-1:0] immediate_in;

    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_decode_lane
      uc_record_t uc_data;
      mc_record_t mc_data;

      rdg_secded_dec #(
        .DATA_WIDTH(UC_RECORD_W)
      ) u_uc_dec (
        .code_i        (xch_i[p].uc[o]),
        .data_o        (uc_data),
        .single_error_o(single_error[p][o]),
        .double_error_o(double_error[p][o]),
        .syndrome_o    ()
      );

      rdg_secded_dec #(
        .DATA_WIDTH(MC_RECORD_W)
      ) u_mc_dec (
        .code_i        (xch_i[p].mc[o]),
        .data_o        (mc_data),
        .single_error_o(single_error[p][NUM_OUTPUTS+o]),
        .double_error_o(double_error[p][NUM_OUTPUTS+o]),
        .syndrome_o    ()
      );

      assign decoded[p].uc[o] = double_error[p][o] ? '0 : uc_data;
      assign decoded[p].mc[o] = double_error[p][NUM_OUTPUTS+o] ? '0 : mc_data;
    end

    for (genvar c = 0; c < IMM_CHUNKS; c++) begin : g_decode_immediate
      localparam int unsigned Index = 2 * NUM_OUTPUTS + c;
      logic [IMM_CHUNK_W-1:0] chunk;

      rdg_secded_dec #(
        .DATA_WIDTH(IMM_CHUNK_W)
      ) u_imm_dec (
        .code_i        (xch_i[p].immediate[c]),
        .data_o        (chunk),
        .single_error_o(single_error[p][Index]),
        .double_error_o(double_error[p][Index]),
        .syndrome_o    ()
      );

      assign immediate_in[c*IMM_CHUNK_W+:IMM_CHUNK_W] = double_error[p][Index] ? '0 : chunk;
    end

    assign decoded[p].immediate = immediate_in[NUM_INPUTS-1:0];

    ctrl_record_t ctrl_data;

    rdg_secded_dec #(
      .DATA_WIDTH(CTRL_RECORD_W)
    ) u_ctrl_dec (
      .code_i        (xch_i[p].ctrl),
      .data_o        (ctrl_data),
      .single_error_o(single_error[p][XCH_RECORDS-1]),
      .double_error_o(double_error[p][XCH_RECORDS-1]),
      .syndrome_o    ()
    );

    assign decoded[p].ctrl = double_error[p][XCH_RECORDS-1] ? '0 : ctrl_data;
  end

  // Records to the coalescer
  logic [ErrorBits-1:0] single_q;
  logic [ErrorBits-1:0] double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_o <= '0;
      single_q  <= '0;
      double_q  <= '0;
    end else begin
      single_q <= receive ? single_error : '0;
      double_q <= receive ? double_error : '0;
      if (receive) begin
        records_o[0] <= own_q;
        for (int unsigned p = 0; p < XCH_PEERS; p++) begin
          records_o[p+1] <= decoded[p];
        end
      end else if (!aligned_i) begin
        records_o <= '0;
      end
    end
  end

  // Error counts, one clock after the records
  logic [XCH_ERROR_W-1:0] single_count;
  logic [XCH_ERROR_W-1:0] double_count;

  rdg_popcount #(
    .N(ErrorBits)
  ) u_single_count (
    .in_i   (single_q),
    .count_o(single_count)
  );

  rdg_popcount #(
    .N(ErrorBits)
  ) u_double_count (
    .in_i   (double_q),
    .count_o(double_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_error_o <= '0;
      double_error_o <= '0;
    end else begin
      single_error_o <= single_count;
      double_error_o <= double_count;
    end
  end

  // Assertions
  `RDG_ASSERT(a_xch_idle_outside_phase,
              !phase_i[PH_XCH_OUT] |-> xch_o == '0, clk_i, rst_ni)
  `RDG_ASSERT(a_xch_idle_unaligned, !aligned_i |=> xch_o == '0, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_xch_o_known, xch_o, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_xch_i_known, xch_i, receive, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_errors_known, {single_error_o, double_error_o}, clk_i, rst_ni)

  // verilator lint_on PINCONNECTEMPTY

endmodule
