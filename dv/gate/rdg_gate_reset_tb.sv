// Reset from unknown state: four netlist instances leave reset with known control outputs
//
// Every register and memory starts at x. The reset is held for a few clocks,
// then released with idle inputs, and the slot strobe starts later. The
// interface specification (Reset, and Clock, reset and slot) says that every
// valid output is low under reset and until the first slot strobe, and that
// the interrupt status is clear, so those values are checked as well as the
// absence of x on every control output.

module rdg_gate_reset_tb;
  import rdg_pkg::*;

  localparam int unsigned ResetClocks = 8;
  localparam int unsigned UnalignedClocks = 24;
  // The init sweep takes XP_DEPTH + 8 clocks, and a few slots follow it.
  localparam int unsigned AlignedSlots = (XP_DEPTH + 8) / 8 + 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slot_sync = 1'b0;
  logic [NUM_INPUTS-1:0] hdr_valid = '0;
  cell_header_t [NUM_INPUTS-1:0] hdr = '0;
  egress_field_t [NUM_INPUTS-1:0] egress_field = '0;
  logic [APB_CHIP_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;

  store_cmd_t [NUM_GROUPS*NUM_INPUTS-1:0] store_cmd;
  retrieve_cmd_t [NUM_PORTS-1:0] retrieve_cmd;
  logic [NUM_PORTS-1:0] egress_valid;
  egress_header_t [NUM_PORTS-1:0] egress_hdr;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int unsigned errors = 0;
  int unsigned checked = 0;

  always #1 clk = ~clk;

  rdg_chip dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .slot_sync_i(slot_sync),
    .hdr_valid_i(hdr_valid),
    .hdr_i(hdr),
    .egress_field_i(egress_field),
    .store_cmd_o(store_cmd),
    .retrieve_cmd_o(retrieve_cmd),
    .egress_valid_o(egress_valid),
    .egress_hdr_o(egress_hdr),
    .paddr_i(paddr),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .pwdata_i(pwdata),
    .pstrb_i(pstrb),
    .pprot_i(pprot),
    .prdata_o(prdata),
    .pready_o(pready),
    .pslverr_o(pslverr),
    .irq_o(irq)
  );

  // Control outputs
  function automatic logic [NUM_GROUPS*NUM_INPUTS + 2*NUM_PORTS + 2 : 0] controls();
    logic [NUM_GROUPS*NUM_INPUTS-1:0] store_valid;
    logic [NUM_PORTS-1:0] retrieve_valid;
    for (int i = 0; i < NUM_GROUPS * NUM_INPUTS; i++) store_valid[i] = store_cmd[i].valid;
    for (int p = 0; p < NUM_PORTS; p++) retrieve_valid[p] = retrieve_cmd[p].valid;
    return {store_valid, retrieve_valid, egress_valid, pready, pslverr, irq};
  endfunction

  function automatic logic [NUM_GROUPS*NUM_INPUTS + 2*NUM_PORTS - 1 : 0] valids();
    logic [NUM_GROUPS*NUM_INPUTS + 2*NUM_PORTS + 2 : 0] all = controls();
    return all[NUM_GROUPS*NUM_INPUTS + 2*NUM_PORTS + 2 : 3];
  endfunction

  task automatic check(string when, bit valids_low);
    checked++;
    if ($isunknown(controls())) begin
      errors++;
      $error("%s: unknown control output, store valid %b retrieve valid %b egress valid %b pready %b pslverr %b irq %b",
             when, valids()[NUM_GROUPS*NUM_INPUTS + 2*NUM_PORTS - 1 -: NUM_GROUPS*NUM_INPUTS],
             valids()[2*NUM_PORTS-1 -: NUM_PORTS], egress_valid, pready, pslverr, irq);
    end else if (valids_low && valids() != '0) begin
      errors++;
      $error("%s: a valid output is high", when);
    end else if (valids_low && irq !== 1'b0) begin
      errors++;
      $error("%s: irq_o is high", when);
    end
  endtask

  // Outputs are checked at the falling edge, where they have settled and
  // before the inputs change.
  initial begin
    // Reset from unknown state
    repeat (ResetClocks) begin
      @(negedge clk);
      check("under reset", 1'b1);
    end
    rst_n = 1'b1;

    // Out of reset, before the first slot strobe
    repeat (UnalignedClocks) begin
      @(negedge clk);
      check("unaligned", 1'b1);
    end

    // Aligned slots through the init sweep
    for (int slot = 0; slot < AlignedSlots; slot++) begin
      for (int phase = 0; phase < 8; phase++) begin
        slot_sync = (phase == 0);
        @(negedge clk);
        check($sformatf("slot %0d phase %0d", slot, phase), 1'b0);
      end
    end

    $display("%0d clocks checked, %0d with errors", checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end
endmodule
