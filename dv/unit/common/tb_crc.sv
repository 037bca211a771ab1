// CRC-8 and CRC-4 against polynomial long division and the worked examples

module crc_check #(
    parameter int unsigned CRC_WIDTH = 8,
    parameter int unsigned DATA_WIDTH = 24,
    parameter int unsigned POLY = 'h07,
    parameter int unsigned INIT = 'hff,
    parameter int unsigned RANDOM_WORDS = 20000
);

  logic [DATA_WIDTH-1:0] data;
  logic [CRC_WIDTH-1:0] crc;

  int unsigned errors;
  int unsigned cases;
  bit done;

  if (CRC_WIDTH == 8) begin : g_crc8
    rdg_crc8 #(
        .DATA_WIDTH(DATA_WIDTH)
    ) u_crc (
        .data_i(data),
        .crc_o (crc)
    );
  end else begin : g_crc4
    rdg_crc4 #(
        .DATA_WIDTH(DATA_WIDTH)
    ) u_crc (
        .data_i(data),
        .crc_o (crc)
    );
  end

  // Remainder of (data with INIT added to its leading bits) * x^CRC_WIDTH by the generator
  function automatic logic [CRC_WIDTH-1:0] model_crc(input logic [DATA_WIDTH-1:0] value);
    logic [DATA_WIDTH+CRC_WIDTH-1:0] dividend;
    logic [DATA_WIDTH+CRC_WIDTH-1:0] generator;
    dividend = {value ^ (DATA_WIDTH'(INIT) << (DATA_WIDTH - CRC_WIDTH)), CRC_WIDTH'(0)};
    for (int i = DATA_WIDTH + CRC_WIDTH - 1; i >= CRC_WIDTH; i--) begin
      if (dividend[i]) begin
        generator = (DATA_WIDTH + CRC_WIDTH)'((1 << CRC_WIDTH) | POLY) << (i - CRC_WIDTH);
        dividend ^= generator;
      end
    end
    return dividend[CRC_WIDTH-1:0];
  endfunction

  task automatic fail(input string text);
    errors++;
    rdg_unit_check_pkg::fail(text);
  endtask

  function automatic logic [DATA_WIDTH-1:0] random_data();
    logic [DATA_WIDTH-1:0] value;
    value = '0;
    for (int chunk = 0; chunk < DATA_WIDTH; chunk += 32) begin
      value = (value << 32) | DATA_WIDTH'($urandom());
    end
    return value;
  endfunction

  task automatic check(input logic [DATA_WIDTH-1:0] value);
    logic [CRC_WIDTH-1:0] expect_crc;
    data = value;
    expect_crc = model_crc(value);
    #1;
    cases++;
    if (crc !== expect_crc) begin
      fail($sformatf(
           "crc%0d of %0d bits %h: got %h, expected %h",
           CRC_WIDTH,
           DATA_WIDTH,
           value,
           crc,
           expect_crc
           ));
    end
  endtask

  task automatic check_example(input logic [DATA_WIDTH-1:0] value,
                               input logic [CRC_WIDTH-1:0] expect_crc);
    data = value;
    #1;
    cases++;
    if (crc !== expect_crc || model_crc(value) !== expect_crc) begin
      fail($sformatf(
           "crc%0d example %h: got %h, model %h, expected %h",
           CRC_WIDTH,
           value,
           crc,
           model_crc(
               value
           ),
           expect_crc
           ));
    end
  endtask

  initial begin
    errors = 0;
    cases  = 0;
    done   = 1'b0;
    if (DATA_WIDTH <= 16) begin
      for (int unsigned value = 0; value < (1 << DATA_WIDTH); value++) begin
        check(DATA_WIDTH'(value));
      end
    end else begin
      check('0);
      check('1);
      for (int unsigned i = 0; i < DATA_WIDTH; i++) begin
        check(DATA_WIDTH'(1) << i);
      end
      for (int unsigned i = 0; i < RANDOM_WORDS; i++) begin
        check(random_data());
      end
    end

    // Worked examples, computed apart from this testbench
    if (CRC_WIDTH == 8 && DATA_WIDTH == 24) begin
      check_example(DATA_WIDTH'('h123456), CRC_WIDTH'('h57));
      check_example(DATA_WIDTH'('h000000), CRC_WIDTH'('h2b));
      check_example(DATA_WIDTH'('hc0ffee), CRC_WIDTH'('hf5));
    end
    if (CRC_WIDTH == 4 && DATA_WIDTH == 12) begin
      check_example(DATA_WIDTH'('h123), CRC_WIDTH'('ha));
      check_example(DATA_WIDTH'('hfff), CRC_WIDTH'('h4));
    end
    $display("crc%0d over %0d bits: %0d cases, %0d errors", CRC_WIDTH, DATA_WIDTH, cases, errors);
    done = 1'b1;
  end

endmodule

module tb_crc;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned Checks = 5;
  localparam int unsigned WatchdogTime = 10000000;

  logic [Checks-1:0] done;
  int unsigned errors[Checks];

  crc_check #(
      .CRC_WIDTH(8),
      .DATA_WIDTH(24),
      .POLY('h07),
      .INIT('hff)
  ) u_crc8_24 ();
  crc_check #(
      .CRC_WIDTH(8),
      .DATA_WIDTH(8),
      .POLY('h07),
      .INIT('hff)
  ) u_crc8_8 ();
  crc_check #(
      .CRC_WIDTH(8),
      .DATA_WIDTH(40),
      .POLY('h07),
      .INIT('hff)
  ) u_crc8_40 ();
  crc_check #(
      .CRC_WIDTH(4),
      .DATA_WIDTH(12),
      .POLY('h3),
      .INIT('hf)
  ) u_crc4_12 ();
  crc_check #(
      .CRC_WIDTH(4),
      .DATA_WIDTH(16),
      .POLY('h3),
      .INIT('hf)
  ) u_crc4_16 ();

  assign done = {u_crc8_24.done, u_crc8_8.done, u_crc8_40.done, u_crc4_12.done, u_crc4_16.done};
  assign errors = '{
          u_crc8_24.errors,
          u_crc8_8.errors,
          u_crc8_40.errors,
          u_crc4_12.errors,
          u_crc4_16.errors
      };

  initial begin
    #(WatchdogTime);
    $fatal(1, "watchdog: no end by time %0d", WatchdogTime);
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int i = 0; i < Checks; i++) begin
      total += errors[i];
    end
    $display("crc: %0d errors", total);
    report_result();
    $finish;
  end

endmodule
