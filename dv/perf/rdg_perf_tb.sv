// Chip testbench at full size for the performance runs

module rdg_perf_tb;
  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  typedef cell_header_t [NUM_INPUTS-1:0] header_row_t;
  typedef egress_header_t [NUM_PORTS-1:0] egress_row_t;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // The environment drives bus, the chip sits on pins
  rdg_chip_if bus (.clk(clk));
  rdg_chip_if pins (.clk(clk));
  rdg_plane_if plane ();

  rdg_chip_dut u_chip (.bus(pins));

  function automatic header_row_t merge_markers(header_row_t headers, header_row_t markers,
                                                logic [NUM_INPUTS-1:0] marker_valid);
    for (int row = 0; row < NUM_INPUTS; row++) if (marker_valid[row] === 1'b1) headers[row] = markers[row];
    return headers;
  endfunction

  // The environment's model knows no plane marker, so once markers run it
  // gets each idle header with its type bit clear and the CRC made again
  function automatic egress_row_t hide_drained(egress_row_t words, logic [NUM_PORTS-1:0] valid, logic hide);
    if (hide !== 1'b1) return words;
    for (int port = 0; port < NUM_PORTS; port++)
      if (valid[port] !== 1'b1 && words[port].cell_type === CELL_MULTICAST) begin
        words[port].cell_type = CELL_UNICAST;
        words[port] = seal_egress(words[port]);
      end
    return words;
  endfunction

  // Inputs
  assign pins.rst_n = bus.rst_n;
  assign pins.slot_sync = bus.slot_sync;
  assign pins.hdr_valid = bus.hdr_valid | plane.marker_valid;
  assign pins.hdr = merge_markers(bus.hdr, plane.marker, plane.marker_valid);
  assign pins.egress_field = bus.egress_field;
  assign pins.paddr = bus.paddr;
  assign pins.psel = bus.psel;
  assign pins.penable = bus.penable;
  assign pins.pwrite = bus.pwrite;
  assign pins.pwdata = bus.pwdata;
  assign pins.pstrb = bus.pstrb;
  assign pins.pprot = bus.pprot;

  // Outputs
  assign bus.store_cmd = pins.store_cmd;
  assign bus.retrieve_cmd = pins.retrieve_cmd;
  assign bus.egress_valid = pins.egress_valid;
  assign bus.egress_hdr = hide_drained(pins.egress_hdr, pins.egress_valid, plane.hide_drained);
  assign bus.prdata = pins.prdata;
  assign bus.pready = pins.pready;
  assign bus.pslverr = pins.pslverr;
  assign bus.irq = pins.irq;

  initial begin
    rdg_perf_test_pkg::rdg_perf_test perf_test;
    string name;
    longint unsigned seed;
    plane.marker_valid = '0;
    plane.marker = '0;
    plane.hide_drained = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "perf_latency";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("error_limit=%d", error_print_limit));
    $display("seed %0d", seed);
    perf_test = new(bus, seed);
    perf_test.pins = pins;
    perf_test.plane = plane;
    perf_test.run(name);
  end
endmodule
