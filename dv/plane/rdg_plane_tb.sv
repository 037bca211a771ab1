// Two-plane testbench: two chips at the chip-test size on one clock and one slot strobe

module rdg_plane_dut (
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

  apb_ready: assert property (@(posedge bus.clk) disable iff (bus.rst_n !== 1'b1)
    bus.psel && bus.penable |-> bus.pready)
    else $error("pready low in an APB access phase");

  irq_known: assert property (@(posedge bus.clk) disable iff (bus.rst_n !== 1'b1)
    !$isunknown(bus.irq))
    else $error("irq_o unknown");

endmodule

module rdg_plane_tb;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  rdg_chip_if bus_x (.clk(clk));
  rdg_chip_if bus_y (.clk(clk));

  // Plane Y takes the strobe that plane X's environment drives
  rdg_plane_dut u_plane_x (.bus(bus_x), .strobe(bus_x.slot_sync));
  rdg_plane_dut u_plane_y (.bus(bus_y), .strobe(bus_x.slot_sync));

  initial begin
    string name;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "plane2_switch20";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("error_limit=%d", error_print_limit));
    $display("seed %0d", seed);
    rdg_plane_pkg::run_test(bus_x, bus_y, seed, name);
  end
endmodule
