// Slot timer and flow-control exchange
// The records leave the harness only in phase 7, the clock whose end the coalescer reads.
module eq_harness
  import rdg_pkg::*;
  import rdg_icrd_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                slot_sync_i,
  input  xch_records_t                        records_i,
  output xch_bus_t                            xch_o,
  input  xch_bus_t     [XCH_PEERS-1:0]        xch_i,
  output xch_records_t [NUM_GROUPS-1:0]       landed_o,
  output logic         [XCH_ERROR_W-1:0]      single_error_o,
  output logic         [XCH_ERROR_W-1:0]      double_error_o
);
  logic [SLOT_CYCLES-1:0] phase;
  logic aligned;
  xch_records_t [NUM_GROUPS-1:0] records;

  rdg_slot_timer u_timer (
    .clk_i(clk_i), .rst_ni(rst_ni), .slot_sync_i(slot_sync_i),
    .phase_o(phase), .aligned_o(aligned), .phase_error_o()
  );

  rdg_fcx u_unit (
    .clk_i(clk_i), .rst_ni(rst_ni), .phase_i(phase), .aligned_i(aligned),
    .records_i(records_i), .xch_o(xch_o), .xch_i(xch_i), .records_o(records),
    .single_error_o(single_error_o), .double_error_o(double_error_o)
  );

  assign landed_o = phase[PH_RECORD] ? records : '0;
endmodule
