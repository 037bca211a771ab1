// Chip-level testbench: four instances at the chip-test size

module rdg_chip_tb;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  rdg_chip_if bus (.clk(clk));

  rdg_chip dut (
    .clk_i(clk),
    .rst_ni(bus.rst_n),
    .slot_sync_i(bus.slot_sync),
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
  apb_ready: assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
    bus.psel && bus.penable |-> bus.pready)
    else $error("pready low in an APB access phase");

  irq_known: assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
    !$isunknown(bus.irq))
    else $error("irq_o unknown");

  retrieve_with_header: assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
    bus.retrieve_cmd[0].valid |-> bus.egress_valid[0])
    else $error("retrieve command of port 0 without item valid");

  // Tests of the review cases, the class scheduler and the drain sequencer have their own packages
  initial begin
    rdg_chip_test_pkg::rdg_chip_test chip_test;
    rdg_review_test_pkg::rdg_review_test review_test;
    rdg_class_test_pkg::rdg_class_test class_test;
    rdg_drain_test_pkg::rdg_drain_test drain_test;
    string name;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "chip_uc_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("error_limit=%d", error_print_limit));
    $display("seed %0d", seed);
    if (name.substr(0, 6) == "review_") begin
      review_test = new(bus, seed);
      review_test.run(name);
    end else if (name.substr(0, 5) == "drain_") begin
      drain_test = new(bus, seed);
      drain_test.run(name);
    end else if (name.substr(0, 5) == "class_") begin
      class_test = new(bus, seed);
      class_test.run(name);
    end else begin
      chip_test = new(bus, seed);
      chip_test.run(name);
    end
  end
endmodule
