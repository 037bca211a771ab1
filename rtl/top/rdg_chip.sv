// Chip top: four instances, header broadcast and the flow-control exchange
//
// Every instance sees every header channel and the same slot strobe. Each
// exchange bus is registered once here, between phase 5 at the sender and
// phase 6 at the receivers, which is the fixed exchange latency of the
// specification.
module rdg_chip
  import rdg_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         slot_sync_i,
  input  logic            [NUM_INPUTS-1:0]             hdr_valid_i,
  input  cell_header_t    [NUM_INPUTS-1:0]             hdr_i,
  input  egress_field_t   [NUM_INPUTS-1:0]             egress_field_i,
  output store_cmd_t      [NUM_GROUPS*NUM_INPUTS-1:0]  store_cmd_o,
  output retrieve_cmd_t   [NUM_PORTS-1:0]              retrieve_cmd_o,
  output logic            [NUM_PORTS-1:0]              egress_valid_o,
  output egress_header_t  [NUM_PORTS-1:0]              egress_hdr_o,
  input  logic            [APB_CHIP_ADDR_W-1:0]        paddr_i,
  input  logic                                         psel_i,
  input  logic                                         penable_i,
  input  logic                                         pwrite_i,
  input  logic            [31:0]                       pwdata_i,
  input  logic            [3:0]                        pstrb_i,
  input  logic            [2:0]                        pprot_i,
  output logic            [31:0]                       prdata_o,
  output logic                                         pready_o,
  output logic                                         pslverr_o,
  output logic                                         irq_o
);

  xch_bus_t [NUM_GROUPS-1:0] xch_out;
  xch_bus_t [NUM_GROUPS-1:0] xch_q;
  logic [NUM_GROUPS-1:0] sel;
  logic [NUM_GROUPS-1:0][31:0] prdata;
  logic [NUM_GROUPS-1:0] pready;
  logic [NUM_GROUPS-1:0] pslverr;
  logic [NUM_GROUPS-1:0] irq;
  logic [GROUP_W-1:0] target;

  // Exchange pipeline stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xch_q <= '0;
    end else begin
      xch_q <= xch_out;
    end
  end

  // APB instance select
  assign target = paddr_i[APB_CHIP_ADDR_W-1 -: GROUP_W];

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sel[g] = psel_i && (target == GROUP_W'(g));
    end
  end

  assign prdata_o = prdata[target];
  assign pready_o = pready[target];
  assign pslverr_o = pslverr[target];
  assign irq_o = |irq;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_instance
    xch_bus_t [XCH_PEERS-1:0] peers;

    for (genvar j = 0; j < XCH_PEERS; j++) begin : gen_peer
      assign peers[j] = xch_q[(g + 1 + j) % NUM_GROUPS];
    end

    rdg_cicq u_cicq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .group_id_i    (GROUP_W'(g)),
      .slot_sync_i   (slot_sync_i),
      .hdr_valid_i   (hdr_valid_i),
      .hdr_i         (hdr_i),
      .egress_field_i(egress_field_i),
      .store_cmd_o   (store_cmd_o[g*NUM_INPUTS+:NUM_INPUTS]),
      .retrieve_cmd_o(retrieve_cmd_o[g*NUM_OUTPUTS+:NUM_OUTPUTS]),
      .egress_valid_o(egress_valid_o[g*NUM_OUTPUTS+:NUM_OUTPUTS]),
      .egress_hdr_o  (egress_hdr_o[g*NUM_OUTPUTS+:NUM_OUTPUTS]),
      .xch_o         (xch_out[g]),
      .xch_i         (peers),
      .paddr_i       (paddr_i[APB_ADDR_W-1:0]),
      .psel_i        (sel[g]),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata[g]),
      .pready_o      (pready[g]),
      .pslverr_o     (pslverr[g]),
      .irq_o         (irq[g])
    );
  end

endmodule
