// Two-plane testbench: two chips at the chip-test size on one clock and one slot strobe

module rdg_plane_tb;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  rdg_chip_if bus_x (.clk(clk));
  rdg_chip_if bus_y (.clk(clk));

  // Plane Y takes the strobe that plane X's environment drives
  rdg_chip_dut u_plane_x (
    .bus(bus_x),
    .strobe(bus_x.slot_sync)
  );

  rdg_chip_dut u_plane_y (
    .bus(bus_y),
    .strobe(bus_x.slot_sync)
  );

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
