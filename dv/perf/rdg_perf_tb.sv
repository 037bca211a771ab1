// Chip testbench at full size for the performance runs

module rdg_perf_tb;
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

  apb_ready: assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
    bus.psel && bus.penable |-> bus.pready)
    else $error("pready low in an APB access phase");

  initial begin
    rdg_perf_test_pkg::rdg_perf_test perf_test;
    string name;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "perf_latency";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("error_limit=%d", error_print_limit));
    $display("seed %0d", seed);
    perf_test = new(bus, seed);
    perf_test.run(name);
  end
endmodule
