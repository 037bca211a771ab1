// Chip-level testbench: four instances at the chip-test size

module rdg_chip_tb;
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
    rdg_chip_test_pkg::rdg_chip_test chip_test;
    rdg_review_test_pkg::rdg_review_test review_test;
    rdg_class_test_pkg::rdg_class_test class_test;
    rdg_drain_test_pkg::rdg_drain_test drain_test;
    rdg_mc_test_pkg::rdg_mc_test mc_test;
    rdg_cover_test_pkg::rdg_cover_test cover_test;
    rdg_shape_test_pkg::rdg_shape_test shape_test;
    string name;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "chip_uc_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("error_limit=%d", error_print_limit));
    $display("seed %0d", seed);
    if (rdg_shape_drain_test_pkg::owns(name)) rdg_shape_drain_test_pkg::run_test(bus, seed, name);
    if (rdg_mark_test_pkg::owns(name)) rdg_mark_test_pkg::run_test(bus, seed, name);
    if (rdg_mark_drain_test_pkg::owns(name)) rdg_mark_drain_test_pkg::run_test(bus, seed, name);
    if (rdg_strobe_test_pkg::owns(name)) rdg_strobe_test_pkg::run_test(bus, seed, name);
    if (rdg_share_test_pkg::owns(name)) rdg_share_test_pkg::run_test(bus, seed, name);
    if (rdg_plane_test_pkg::owns(name)) rdg_plane_test_pkg::run_test(bus, seed, name);
    if (rdg_walk_test_pkg::owns(name)) rdg_walk_test_pkg::run_test(bus, seed, name);
    if (rdg_shape_test_pkg::owns(name)) begin
      shape_test = new(bus, seed);
      shape_test.run(name);
    end else if (name.substr(0, 6) == "review_") begin
      review_test = new(bus, seed);
      review_test.run(name);
    end else if (name.substr(0, 5) == "drain_") begin
      drain_test = new(bus, seed);
      drain_test.run(name);
    end else if (name.substr(0, 2) == "mc_") begin
      mc_test = new(bus, seed);
      mc_test.run(name);
    end else if (name.substr(0, 5) == "cover_") begin
      cover_test = new(bus, seed);
      cover_test.run(name);
    end else if (name.substr(0, 5) == "class_") begin
      class_test = new(bus, seed);
      class_test.run(name);
    end else begin
      chip_test = new(bus, seed);
      chip_test.run(name);
    end
  end
endmodule
