// Error counting, checks and reference CRCs shared by the unit testbenches
package rdg_unit_check_pkg;

  // Error count of the test
  // The first report_limit errors are printed, and every one is counted.
  int unsigned errors = 0;
  int unsigned reports = 0;
  int unsigned report_limit = 20;

  function automatic void fail(string text);
    errors++;
    if (reports < report_limit) begin
      reports++;
      $error("%s", text);
    end
  endfunction

  function automatic void check_bit(string what, logic value, logic expected);
    if (value !== expected) fail($sformatf("%s is %b, expected %b", what, value, expected));
  endfunction

  function automatic void check_value(string what, logic [63:0] value, logic [63:0] expected);
    if (value !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, value, expected));
  endfunction

  // Closing line read by the test runner
  function automatic void report_result();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
  endfunction

  // Phase vector with the bit of one phase set
  function automatic logic [rdg_pkg::SLOT_CYCLES-1:0] phase_onehot(int unsigned index);
    return rdg_pkg::SLOT_CYCLES'(1) << index;
  endfunction

  // CRC-8 of a cell or egress header: x^8 + x^2 + x + 1, preset to all ones, over bits 31:8
  // most significant bit first
  function automatic logic [7:0] ref_crc8(logic [23:0] data);
    logic [7:0] crc;
    logic feedback;
    crc = 8'hff;
    for (int i = 23; i >= 0; i--) begin
      feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  // CRC-4 of an egress credit field: x^4 + x + 1, preset to all ones, over bits 15:4
  function automatic logic [3:0] ref_crc4(logic [11:0] data);
    logic [3:0] crc;
    logic feedback;
    crc = 4'hf;
    for (int i = 11; i >= 0; i--) begin
      feedback = crc[3] ^ data[i];
      crc = {crc[2:0], 1'b0};
      if (feedback) crc = crc ^ 4'h3;
    end
    return crc;
  endfunction

endpackage
