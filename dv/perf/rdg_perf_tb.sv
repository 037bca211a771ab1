// Chip testbench at full size for the performance runs

module rdg_perf_tb;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  rdg_chip_if bus (.clk(clk));

  rdg_chip_dut u_chip (
    .bus(bus),
    .strobe(bus.slot_sync)
  );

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
