// Grant walker
//
// A port enable (or a sub-port mode or multicast area that makes more domains live) starts a
// wait of DRAIN_TIME slots. After it we grant every live domain of this instance's crosspoints
// that has no grant yet, one control record per slot. The search runs over the slot: rows
// with a pending domain at phase 0, the first such row in phase 1, the first domain of that
// row in phase 2, and the record with its limit in phase 3, valid during phase 4.

`include "rdg_assert.svh"

module rdg_icrd_grant
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic         [SLOT_CYCLES-1:0]         phase_i,
  input  logic                                   aligned_i,
  input  logic                                   init_done_i,
  input  logic         [ NUM_INPUTS-1:0]         input_enable_i,
  input  logic         [NUM_OUTPUTS-1:0]         output_enable_i,
  input  logic         [NUM_OUTPUTS-1:0]         subport_mode_i,
  input  logic         [ NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_i,
  input  logic         [NUM_OUTPUTS-1:0][LIMIT_W-1:0] uc_limit_i,
  input  logic         [ NUM_INPUTS-1:0][LIMIT_W-1:0] mc_limit_i,
  input  logic         [DRAIN_TIME_W-1:0]        drain_time_i,
  output ctrl_record_t                           ctrl_o,
  output logic         [ NUM_INPUTS-1:0][NUM_OUTPUTS*NUM_SUBPORTS:0] granted_o,
  output logic                                   grant_busy_o
);

  // Outputs of the common search and decode blocks that we do not need stay open.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned RowDomains = NUM_OUTPUTS * NUM_SUBPORTS + 1;
  localparam int unsigned RowDomainW = $clog2(RowDomains);
  localparam int unsigned McBit = NUM_OUTPUTS * NUM_SUBPORTS;
  localparam int unsigned CompareW = (COUNT_W > LIMIT_W) ? COUNT_W : LIMIT_W;

  // Live and pending domains
  // The enables are registered on entry, and their rising edges restart the wait.
  logic [ NUM_INPUTS-1:0] input_live_q;
  logic [NUM_OUTPUTS-1:0] output_live_q;
  logic [NUM_OUTPUTS-1:0] subport_mode_q;
  logic [ NUM_INPUTS-1:0] mc_nonzero_q;
  logic [ NUM_INPUTS-1:0] input_live_seen_q;
  logic [NUM_OUTPUTS-1:0] output_live_seen_q;
  logic [NUM_OUTPUTS-1:0] subport_mode_seen_q;
  logic [ NUM_INPUTS-1:0] mc_nonzero_seen_q;
  logic [ NUM_INPUTS-1:0] mc_nonzero;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_mc_nonzero
    assign mc_nonzero[i] = mc_area_i[i] != '0;
  end

  logic [NUM_INPUTS-1:0][RowDomains-1:0] live;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] granted_q;
  logic [NUM_INPUTS-1:0][RowDomains-1:0] pending;
  logic [NUM_INPUTS-1:0]                 row_pending;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_row
    for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_output
      for (genvar s = 0; s < NUM_SUBPORTS; s++) begin : g_subport
        assign live[i][o*NUM_SUBPORTS+s] = input_live_q[i] && output_live_q[o] &&
            (s == 0 || subport_mode_q[o]);
      end
    end
    assign live[i][McBit] = input_live_q[i] && mc_nonzero_q[i];
    assign pending[i] = live[i] & ~granted_q[i];
    assign row_pending[i] = |pending[i];
  end

  logic                    enable_event;
  logic [DRAIN_TIME_W-1:0] wait_q;
  logic [DRAIN_TIME_W-1:0] wait_less;
  logic                    tick_q;
  logic                    walk;

  // The wait counts slot boundaries from the first slot after the enable. The tick is
  // phase 7 registered, so the phase port never reaches the decrement, and an enable in
  // the clock of a tick wins over it.
  assign wait_less = wait_q - 1'b1;

  assign enable_event = |(input_live_q & ~input_live_seen_q) ||
      |(output_live_q & ~output_live_seen_q) || |(subport_mode_q & ~subport_mode_seen_q) ||
      |(mc_nonzero_q & ~mc_nonzero_seen_q);
  assign walk = aligned_i && wait_q == '0 && !enable_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_live_q        <= '0;
      output_live_q       <= '0;
      subport_mode_q      <= '0;
      mc_nonzero_q        <= '0;
      input_live_seen_q   <= '0;
      output_live_seen_q  <= '0;
      subport_mode_seen_q <= '0;
      mc_nonzero_seen_q   <= '0;
      wait_q              <= '0;
      tick_q              <= 1'b0;
    end else begin
      tick_q              <= aligned_i && phase_i[SLOT_CYCLES-1];
      input_live_q        <= init_done_i ? input_enable_i : '0;
      output_live_q       <= init_done_i ? output_enable_i : '0;
      subport_mode_q      <= subport_mode_i;
      mc_nonzero_q        <= mc_nonzero;
      input_live_seen_q   <= input_live_q;
      output_live_seen_q  <= output_live_q;
      subport_mode_seen_q <= subport_mode_q;
      mc_nonzero_seen_q   <= mc_nonzero_q;
      if (enable_event) begin
        wait_q <= drain_time_i;
      end else if (tick_q && wait_q != '0) begin
        wait_q <= wait_less;
      end
    end
  end

  // Phase 0: rows with pending domains
  logic [NUM_INPUTS-1:0] row_pending_q;

  // Phase 1: first row and its domains
  logic                  row_found;
  logic [INPUT_W-1:0]    row_first;
  logic                  row_valid_q;
  logic [INPUT_W-1:0]    row_q;
  logic [RowDomains-1:0] candidates_q;

  rdg_find_first #(
    .N(NUM_INPUTS)
  ) u_row (
    .in_i    (row_pending_q),
    .valid_o (row_found),
    .onehot_o(),
    .index_o (row_first)
  );

  // Phase 2: first domain of the row
  logic                  domain_found;
  logic [RowDomainW-1:0] domain_first;
  logic                  domain_valid_q;
  logic [RowDomainW-1:0] domain_q;

  rdg_find_first #(
    .N(RowDomains)
  ) u_domain (
    .in_i    (candidates_q),
    .valid_o (domain_found),
    .onehot_o(),
    .index_o (domain_first)
  );

  // Phase 3: limit and record
  logic                 issue;
  logic                 domain_mc;
  logic [OUTPUT_W-1:0]  domain_output;
  logic [SUBPORT_W-1:0] domain_subport;
  logic [CompareW-1:0]  area;
  logic [CompareW-1:0]  limit_cap;
  logic [CompareW-1:0]  limit_cfg;
  logic [LIMIT_W-1:0]   limit;
  ctrl_record_t         ctrl_q;

  assign domain_mc = 32'(domain_q) == McBit;
  assign domain_output = OUTPUT_W'(domain_q >> SUBPORT_W);
  assign domain_subport = domain_q[SUBPORT_W-1:0];
  // The row is padded to the index range, so that no read passes its end.
  logic [(1 << RowDomainW)-1:0] row_pending_bits;

  assign row_pending_bits = (1 << RowDomainW)'(pending[row_q]);
  assign issue = phase_i[3] && walk && domain_valid_q && row_pending_bits[domain_q];

  assign area = CompareW'(area_size(port_mode_e'(subport_mode_q[domain_output]),
                                    mc_area_i[row_q]));

  always_comb begin
    if (domain_mc) begin
      limit_cap = CompareW'(mc_area_i[row_q]);
      limit_cfg = CompareW'(mc_limit_i[row_q]);
    end else begin
      limit_cap = area;
      limit_cfg = CompareW'(uc_limit_i[domain_output]);
    end
    limit = LIMIT_W'((limit_cfg < limit_cap) ? limit_cfg : limit_cap);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pending_q  <= '0;
      row_valid_q    <= 1'b0;
      row_q          <= '0;
      candidates_q   <= '0;
      domain_valid_q <= 1'b0;
      domain_q       <= '0;
      ctrl_q         <= '0;
    end else begin
      if (phase_i[0]) begin
        row_pending_q <= walk ? row_pending : '0;
      end
      if (phase_i[1]) begin
        row_valid_q  <= row_found;
        row_q        <= row_first;
        candidates_q <= row_found ? pending[row_first] : '0;
      end
      if (phase_i[2]) begin
        domain_valid_q <= row_valid_q && domain_found;
        domain_q       <= domain_first;
      end
      if (issue) begin
        ctrl_q.kind         <= CTRL_GRANT;
        ctrl_q.scope        <= SCOPE_DOMAIN;
        ctrl_q.mc           <= domain_mc;
        ctrl_q.row          <= row_q;
        ctrl_q.output_index <= domain_mc ? '0 : domain_output;
        ctrl_q.subport      <= domain_mc ? '0 : domain_subport;
        ctrl_q.amount       <= limit;
      end else if (phase_i[PH_DECISION]) begin
        ctrl_q <= '0;
      end
    end
  end

  assign ctrl_o = ctrl_q;

  // Granted flags
  // A domain that stops being live loses its grant, so the next enable grants it again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
        for (int unsigned d = 0; d < RowDomains; d++) begin
          granted_q[i][d] <= live[i][d] &&
              (granted_q[i][d] || (issue && row_q == INPUT_W'(i) && domain_q == RowDomainW'(d)));
        end
      end
    end
  end

  assign granted_o = granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_busy_o <= 1'b0;
    end else begin
      grant_busy_o <= wait_q != '0 || |row_pending;
    end
  end

  // Assertions
  `RDG_ASSERT(a_ctrl_only_in_phase, ctrl_o.kind != CTRL_NONE |-> phase_i[PH_DECISION],
              clk_i, rst_ni)
  `RDG_ASSERT(a_grant_limit_positive, ctrl_o.kind == CTRL_GRANT |-> ctrl_o.amount != '0,
              clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_ctrl_known, ctrl_o, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_four_subports, NUM_SUBPORTS == 1 << SUBPORT_W)

  // verilator lint_on PINCONNECTEMPTY

endmodule
