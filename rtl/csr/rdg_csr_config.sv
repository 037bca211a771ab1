// Configuration registers: commit, port enables, sub-port modes, drain and refresh timing,
// scrub and error injection, recall period, the multicast and credit limit tables and the
// sharing settings.
//
// Port enables, sub-port modes and multicast areas normally change through the drain
// sequencer, whose applied setting arrives in phase 0 and goes straight to the live
// register. Software may only enable ports, change the mode of a disabled output and
// resize a disabled row directly; other direct writes to these bits are dropped. When an
// applied setting and a direct write meet in one clock, the write is taken last.

`include "rdg_assert.svh"

module rdg_csr_config
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
  import rdg_csr_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic       [         GROUP_W-1:0]                             group_id_i,
    // A commit acts at the end of phase 7 only.
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [     SLOT_CYCLES-1:0]                             phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                          aligned_i,
    input  logic                                                          init_done_i,
    // Register access
    input  logic                                                          write_i,
    input  logic       [                15:2]                             write_addr_i,
    input  logic       [                31:0]                             wdata_i,
    input  logic       [                 3:0]                             strb_i,
    input  logic       [                15:2]                             read_addr_i,
    output logic                                                          read_hit_o,
    output logic       [                31:0]                             read_data_o,
    // Events
    input  logic                                                          err_inject_done_i,
    input  drain_req_t                                                    drain_apply_i,
    // Configuration
    output logic                                                          commit_o,
    output logic       [      NUM_INPUTS-1:0]                             input_enable_o,
    output logic       [     NUM_OUTPUTS-1:0]                             output_enable_o,
    output logic       [     NUM_OUTPUTS-1:0]                             subport_mode_o,
    output logic       [REFRESH_PERIOD_W-1:0]                             refresh_period_o,
    output logic       [    DRAIN_TIME_W-1:0]                             drain_time_o,
    output logic       [                23:0]                             drain_timeout_o,
    output logic                                                          scrub_enable_o,
    output inject_t                                                       err_inject_o,
    output logic       [      NUM_INPUTS-1:0][  COUNT_W-1:0]              mc_area_o,
    output logic       [      NUM_INPUTS-1:0][  LIMIT_W-1:0]              mc_limit_o,
    output logic       [     NUM_OUTPUTS-1:0][  LIMIT_W-1:0]              uc_limit_o,
    output logic       [     NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0] eg_limit_o,
    output share_cfg_t [     NUM_OUTPUTS-1:0]                             share_cfg_o,
    output logic       [     NUM_OUTPUTS-1:0]                             share_pending_o,
    output logic       [   RECALL_IDLE_W-1:0]                             recall_idle_o,
    output logic                                                          recall_idle_write_o
);

  function automatic logic write_to(logic [15:2] target);
    return write_i && write_addr_i == target;
  endfunction

  // Registers
  logic                        commit_q;
  logic [       NUM_PORTS-1:0] port_enable_q;
  logic [     NUM_OUTPUTS-1:0] subport_mode_q;
  logic [REFRESH_PERIOD_W-1:0] refresh_period_q;
  logic [    DRAIN_TIME_W-1:0] drain_time_q;
  logic [                23:0] drain_timeout_q;
  logic                        scrub_enable_q;
  logic [                31:0] err_inject_q;
  logic [   RECALL_IDLE_W-1:0] recall_idle_q;
  logic [                15:0] refresh_merged;
  logic [                63:0] port_word;

  assign refresh_merged = 16'(merge(32'(refresh_period_q), wdata_i, strb_i));
  assign port_word = 64'(port_enable_q);

  // Applied settings
  logic                apply_mode;
  logic                apply_resize;
  logic                apply_enable;
  logic [ GROUP_W-1:0] apply_group;
  logic [OUTPUT_W-1:0] apply_output;
  logic [ COUNT_W-1:0] apply_area;

  assign apply_mode = drain_apply_i.valid && drain_apply_i.op == DRAIN_MODE;
  assign apply_resize = drain_apply_i.valid && drain_apply_i.op == DRAIN_RESIZE;
  assign apply_enable = drain_apply_i.valid && drain_apply_i.op == DRAIN_ENABLE;
  assign apply_group = drain_apply_i.port[PORT_W-1:OUTPUT_W];
  assign apply_output = drain_apply_i.port[OUTPUT_W-1:0];
  assign apply_area = (32'(drain_apply_i.value) > MC_AREA_MAX) ? COUNT_W'(MC_AREA_MAX)
                                                              : COUNT_W'(drain_apply_i.value);

  // Enables of the outputs of this group, before init gating
  logic [ NUM_GROUPS-1:0][NUM_OUTPUTS-1:0] group_enable;
  logic [NUM_OUTPUTS-1:0]                  own_enable;

  assign group_enable = port_enable_q;
  assign own_enable   = group_enable[group_id_i];

  // Port enables: an applied setting sets or clears one bit, a write only sets bits
  logic [         63:0] port_set;
  logic [NUM_PORTS-1:0] port_enable_d;

  always_comb begin
    port_set = '0;
    if (write_to(REG_PORT_EN_LO[15:2])) begin
      port_set[31:0] = merge('0, wdata_i, strb_i);
    end
    if (write_to(REG_PORT_EN_HI[15:2])) begin
      port_set[63:32] = merge('0, wdata_i, strb_i);
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_enable_d[p] = port_enable_q[p];
      if (apply_enable && drain_apply_i.port == PORT_W'(p)) begin
        port_enable_d[p] = drain_apply_i.value[0];
      end
      port_enable_d[p] = port_enable_d[p] | port_set[p];
    end
  end

  // Sub-port modes: a write changes disabled outputs only
  logic [NUM_OUTPUTS-1:0] mode_written;
  logic [NUM_OUTPUTS-1:0] subport_mode_d;

  assign mode_written = NUM_OUTPUTS'(merge(32'(subport_mode_q), wdata_i, strb_i));

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      subport_mode_d[o] = subport_mode_q[o];
      if (apply_mode && apply_group == group_id_i && apply_output == OUTPUT_W'(o)) begin
        subport_mode_d[o] = drain_apply_i.value[0];
      end
      if (write_to(REG_SUBPORT_MODE[15:2]) && !own_enable[o]) begin
        subport_mode_d[o] = mode_written[o];
      end
    end
  end

  // Global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q         <= 1'b0;
      port_enable_q    <= '0;
      subport_mode_q   <= '0;
      refresh_period_q <= REFRESH_PERIOD_RESET;
      drain_time_q     <= DRAIN_TIME_RESET;
      drain_timeout_q  <= DRAIN_TIMEOUT_RESET;
      scrub_enable_q   <= 1'b1;
      err_inject_q     <= '0;
      recall_idle_q    <= '0;
    end else begin
      // A commit written in a phase 7 clock waits for the next boundary
      if (write_to(REG_COMMIT[15:2]) && strb_i[0] && wdata_i[0]) begin
        commit_q <= 1'b1;
      end else if (commit_o) begin
        commit_q <= 1'b0;
      end

      port_enable_q  <= port_enable_d;
      subport_mode_q <= subport_mode_d;

      if (write_to(REG_REFRESH_PERIOD[15:2])) begin
        refresh_period_q <= (refresh_merged == '0) ? 16'd1 : refresh_merged;
      end
      if (write_to(REG_DRAIN_TIME[15:2])) begin
        drain_time_q <= DRAIN_TIME_W'(merge(32'(drain_time_q), wdata_i, strb_i));
      end
      if (write_to(REG_DRAIN_TIMEOUT[15:2])) begin
        drain_timeout_q <= 24'(merge(32'(drain_timeout_q), wdata_i, strb_i));
      end
      if (write_to(REG_SCRUB_CTRL[15:2]) && strb_i[0]) begin
        scrub_enable_q <= wdata_i[0];
      end
      if (write_to(REG_RECALL_IDLE[15:2])) begin
        recall_idle_q <= RECALL_IDLE_W'(merge(32'(recall_idle_q), wdata_i, strb_i));
      end
      if (write_to(REG_ERR_INJECT[15:2])) begin
        err_inject_q <= merge(err_inject_q, wdata_i, strb_i) & ERR_INJECT_MASK;
      end else if (err_inject_done_i) begin
        err_inject_q <= '0;
      end
    end
  end

  assign commit_o = commit_q && aligned_i && phase_i[SLOT_CYCLES-1];

  // Row tables
  logic [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_q;
  logic [NUM_INPUTS-1:0][LIMIT_W-1:0] mc_limit_q;
  logic                               area_write;
  logic                               limit_write;
  logic [   INPUT_W-1:0]              write_row;
  logic [   COUNT_W-1:0]              written_area;

  assign area_write = write_i && row_hit(write_addr_i, REG_MC_AREA) && strb_i[0];
  assign limit_write = write_i && row_hit(write_addr_i, REG_MC_LIMIT);
  assign write_row = row_index(write_addr_i);
  assign written_area = (32'(wdata_i[6:0]) > MC_AREA_MAX) ? COUNT_W'(MC_AREA_MAX)
                                                          : COUNT_W'(wdata_i[6:0]);

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_row
    logic select_area;
    logic select_limit;
    logic select_apply;

    // A direct write of the area or limit of an enabled row is dropped, and an area above
    // the largest one is clamped to it. A limit lowered under live credits could not be
    // granted back without a credit violation.
    assign select_area  = area_write && write_row == INPUT_W'(i) && !port_enable_q[i];
    assign select_limit = limit_write && write_row == INPUT_W'(i) && !port_enable_q[i];
    assign select_apply = apply_resize && drain_apply_i.port == PORT_W'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mc_area_q[i]  <= '0;
        mc_limit_q[i] <= 8'd1;
      end else begin
        if (select_area) begin
          mc_area_q[i] <= written_area;
        end else if (select_apply) begin
          mc_area_q[i] <= apply_area;
        end
        if (select_limit) begin
          mc_limit_q[i] <= limit_byte(mc_limit_q[i], wdata_i[7:0], strb_i[0]);
        end
      end
    end
  end

  // Output tables
  logic [NUM_OUTPUTS-1:0][  LIMIT_W-1:0]              uc_limit_q;
  logic [NUM_OUTPUTS-1:0][NUM_AREAS-1:0][LIMIT_W-1:0] eg_limit_q;
  logic                                               uc_write;
  logic                                               eg_write;
  logic [   OUTPUT_W-1:0]                             write_output;
  logic [   OUTPUT_W-1:0]                             write_pair;

  assign uc_write = write_i && uc_limit_hit(write_addr_i);
  assign eg_write = write_i && pair_hit(write_addr_i, REG_EG_LIMIT);
  assign write_output = word_output(write_addr_i);
  assign write_pair = pair_output(write_addr_i);

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
    logic select_uc;
    logic select_eg_low;
    logic select_eg_high;

    assign select_uc = uc_write && write_output == OUTPUT_W'(o) && !own_enable[o];
    assign select_eg_low = eg_write && write_pair == OUTPUT_W'(o) && !write_addr_i[2];
    assign select_eg_high = eg_write && write_pair == OUTPUT_W'(o) && write_addr_i[2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        uc_limit_q[o] <= 8'd1;
        eg_limit_q[o] <= {NUM_AREAS{8'd1}};
      end else begin
        if (select_uc) begin
          uc_limit_q[o] <= limit_byte(uc_limit_q[o], wdata_i[7:0], strb_i[0]);
        end
        if (select_eg_low) begin
          for (int unsigned a = 0; a < NUM_SUBPORTS; a++) begin
            eg_limit_q[o][a] <= limit_byte(eg_limit_q[o][a], wdata_i[a*8+:8], strb_i[a]);
          end
        end
        if (select_eg_high) begin
          eg_limit_q[o][MC_AREA_INDEX] <=
              limit_byte(eg_limit_q[o][MC_AREA_INDEX], wdata_i[7:0], strb_i[0]);
        end
      end
    end
  end

  // Sharing settings
  // SHARE_LIVE takes SHARE at the apply of a mode change of the output, which the drain
  // sequencer sends also when only the sharing settings differ, and follows SHARE while
  // the output is disabled. A SHARE write in the clock of an apply stays pending.
  share_cfg_t [NUM_OUTPUTS-1:0] share_q;
  share_cfg_t [NUM_OUTPUTS-1:0] share_live_q;
  logic                         share_write;

  assign share_write = write_i && output_hit(write_addr_i, REG_SHARE);

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_share
    logic       select_share;
    logic       select_apply;
    share_cfg_t share_d;

    assign select_share = share_write && write_output == OUTPUT_W'(o);
    assign select_apply = apply_mode && apply_group == group_id_i &&
        apply_output == OUTPUT_W'(o);
    assign share_d = select_share ? share_store(share_q[o], wdata_i, strb_i) : share_q[o];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_q[o]      <= SHARE_RESET;
        share_live_q[o] <= SHARE_RESET;
      end else begin
        share_q[o] <= share_d;
        if (!own_enable[o]) begin
          share_live_q[o] <= share_d;
        end else if (select_apply) begin
          share_live_q[o] <= share_q[o];
        end
      end
    end

    assign share_pending_o[o] = share_q[o] != share_live_q[o];
  end

  assign share_cfg_o = share_live_q;
  assign recall_idle_o = recall_idle_q;
  assign recall_idle_write_o = write_to(REG_RECALL_IDLE[15:2]);

  // Read
  logic [ INPUT_W-1:0] read_row;
  logic [OUTPUT_W-1:0] read_output;
  logic [OUTPUT_W-1:0] read_pair;

  assign read_row = row_index(read_addr_i);
  assign read_output = word_output(read_addr_i);
  assign read_pair = pair_output(read_addr_i);

  // The words are disjoint, so the read is an OR of the selected words.
  always_comb begin
    read_hit_o  = 1'b0;
    read_data_o = '0;
    if (read_addr_i == REG_COMMIT[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(commit_q);
    end
    if (read_addr_i == REG_PORT_EN_LO[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | port_word[31:0];
    end
    if (read_addr_i == REG_PORT_EN_HI[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | port_word[63:32];
    end
    if (read_addr_i == REG_SUBPORT_MODE[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(subport_mode_q);
    end
    if (read_addr_i == REG_REFRESH_PERIOD[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(refresh_period_q);
    end
    if (read_addr_i == REG_DRAIN_TIME[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(drain_time_q);
    end
    if (read_addr_i == REG_DRAIN_TIMEOUT[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(drain_timeout_q);
    end
    if (read_addr_i == REG_SCRUB_CTRL[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(scrub_enable_q);
    end
    if (read_addr_i == REG_ERR_INJECT[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | err_inject_q;
    end
    if (read_addr_i == REG_RECALL_IDLE[15:2]) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(recall_idle_q);
    end
    if (output_hit(read_addr_i, REG_SHARE)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | share_word(share_q[read_output]);
    end
    if (output_hit(read_addr_i, REG_SHARE_LIVE)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | share_word(share_live_q[read_output]);
    end
    if (row_hit(read_addr_i, REG_MC_AREA)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(mc_area_q[read_row]);
    end
    if (row_hit(read_addr_i, REG_MC_LIMIT)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(mc_limit_q[read_row]);
    end
    if (uc_limit_hit(read_addr_i)) begin
      read_hit_o  = 1'b1;
      read_data_o = read_data_o | 32'(uc_limit_q[read_output]);
    end
    if (pair_hit(read_addr_i, REG_EG_LIMIT)) begin
      read_hit_o = 1'b1;
      read_data_o = read_data_o | (read_addr_i[2] ? 32'(eg_limit_q[read_pair][MC_AREA_INDEX])
                                                  : 32'(eg_limit_q[read_pair][NUM_SUBPORTS-1:0]));
    end
  end

  // Configuration outputs
  // Port enables written during the init sweep act when it ends.
  assign input_enable_o = init_done_i ? port_enable_q[NUM_INPUTS-1:0] : '0;
  assign output_enable_o = init_done_i ? own_enable : '0;
  assign subport_mode_o = subport_mode_q;
  assign refresh_period_o = refresh_period_q;
  assign drain_time_o = drain_time_q;
  assign drain_timeout_o = drain_timeout_q;
  assign scrub_enable_o = scrub_enable_q;
  assign err_inject_o = '{
          arm: err_inject_q[0],
          pointer_ram: err_inject_q[1],
          double_error: err_inject_q[2],
          context_ram: err_inject_q[3],
          bank: err_inject_q[15:8],
          bit_index: err_inject_q[23:16]
      };
  assign mc_area_o = mc_area_q;
  assign mc_limit_o = mc_limit_q;
  assign uc_limit_o = uc_limit_q;
  assign eg_limit_o = eg_limit_q;

  // Assertions
  // The drain sequencer applies in phase 0 only, and only settings that a DRAIN_REQ
  // write could carry: the area was checked against MC_AREA_MAX when it was queued, a
  // resize names a row of this instance and a mode change an output of this group.
  `RDG_ASSERT(a_apply_area, apply_resize |-> 32'(drain_apply_i.value) <= MC_AREA_MAX, clk_i, rst_ni)
  `RDG_ASSERT(a_apply_row, apply_resize |-> 32'(drain_apply_i.port) < NUM_INPUTS, clk_i, rst_ni)
  `RDG_ASSERT(a_apply_owned, apply_mode |-> apply_group == group_id_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_apply_valid_known, drain_apply_i.valid, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_port_groups, NUM_PORTS == NUM_GROUPS * NUM_OUTPUTS)
  `RDG_ASSERT_INIT(a_share_fields, GUARANTEE_W <= 6 && GUARANTEE_MAX >= 1 && NUM_OUTPUTS <= 16)
  `RDG_ASSERT_INIT(a_port_fields, PORT_W == OUTPUT_W + GROUP_W && NUM_GROUPS == (1 << GROUP_W))
  `RDG_ASSERT_INIT(a_table_sizes, NUM_INPUTS == (1 << INPUT_W) && NUM_OUTPUTS == (1 << OUTPUT_W))
  `RDG_ASSERT_INIT(a_port_bits, NUM_PORTS <= 64 && NUM_INPUTS <= NUM_PORTS && MC_AREA_MAX < 128)

endmodule
