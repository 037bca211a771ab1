// The four-instance chip on the pins of the testbench interface, with the pin checks

module rdg_chip_dut (
  rdg_chip_if bus,
  input logic strobe
);

  rdg_chip dut (
    .clk_i(bus.clk),
    .rst_ni(bus.rst_n),
    .slot_sync_i(strobe),
    .hdr_valid_i(bus.hdr_valid),
    .hdr_i(bus.hdr),
    .egress_field_i(bus.egress_field),
    .store_cmd_o(bus.store_cmd),
    .retrieve_cmd_o(bus.retrieve_cmd),
    .egress_valid_o(bus.egress_valid),
    .egress_hdr_o(bus.egress_hdr),
    .paddr_i(bus.paddr),
    .psel_i(bus.psel),
    .penable_i(bus.penable),
    .pwrite_i(bus.pwrite),
    .pwdata_i(bus.pwdata),
    .pstrb_i(bus.pstrb),
    .pprot_i(bus.pprot),
    .prdata_o(bus.prdata),
    .pready_o(bus.pready),
    .pslverr_o(bus.pslverr),
    .irq_o(bus.irq)
  );

  // Pin assertions
  apb_ready: assert property (@(posedge bus.clk) disable iff (bus.rst_n !== 1'b1)
    bus.psel && bus.penable |-> bus.pready)
    else $error("pready low in an APB access phase");

  irq_known: assert property (@(posedge bus.clk) disable iff (bus.rst_n !== 1'b1)
    !$isunknown(bus.irq))
    else $error("irq_o unknown");

  // Test plan: an access and a header in the first clock after a reset
  reset_first_apb: cover property (@(posedge bus.clk) $rose(bus.rst_n) && bus.psel && !bus.penable);
  reset_first_header: cover property (@(posedge bus.clk) $rose(bus.rst_n) && bus.hdr_valid != '0);

  retrieve_with_header: assert property (@(posedge bus.clk) disable iff (bus.rst_n !== 1'b1)
    bus.retrieve_cmd[0].valid |-> bus.egress_valid[0])
    else $error("retrieve command of port 0 without item valid");

endmodule
