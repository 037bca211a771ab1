// SEC-DED encoder and decoder against a position-order model, every single and double error

module secded_check #(
    parameter int unsigned DATA_WIDTH = 8
);

  // Model: check bits r, the smallest with 2^r >= k + r + 1
  function automatic int unsigned model_check_width();
    int unsigned r;
    r = 1;
    while ((2 ** r) < DATA_WIDTH + r + 1) begin
      r++;
    end
    return r;
  endfunction

  localparam int unsigned CheckWidth = model_check_width();
  localparam int unsigned CodeWidth = DATA_WIDTH + CheckWidth + 1;
  localparam int unsigned LastPosition = DATA_WIDTH + CheckWidth;
  localparam int unsigned RandomWords = 12;

  `include "rdg_secded.svh"

  logic        [DATA_WIDTH-1:0] data;
  logic        [ CodeWidth-1:0] code;
  logic        [ CodeWidth-1:0] received;
  logic        [DATA_WIDTH-1:0] corrected;
  logic                         single_error;
  logic                         double_error;
  logic        [  CheckWidth:0] syndrome;

  int unsigned                  errors;
  int unsigned                  cases;
  bit                           done;

  // Hamming position of every code bit (0 for the overall parity bit)
  int unsigned                  position     [CodeWidth];

  rdg_secded_enc #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  rdg_secded_dec #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_dec (
      .code_i        (received),
      .data_o        (corrected),
      .single_error_o(single_error),
      .double_error_o(double_error),
      .syndrome_o    (syndrome)
  );

  task automatic fill_positions();
    int unsigned data_index;
    data_index = 0;
    for (int unsigned p = 1; p <= LastPosition; p++) begin
      if ((p & (p - 1)) == 0) begin
        position[DATA_WIDTH+$clog2(p)] = p;
      end else begin
        position[data_index] = p;
        data_index++;
      end
    end
    position[CodeWidth-1] = 0;
  endtask

  // Lay the word out by Hamming position, take each parity over its positions
  function automatic logic [CodeWidth-1:0] model_encode(input logic [DATA_WIDTH-1:0] value);
    logic [LastPosition:0] word;
    logic [CodeWidth-1:0] result;
    logic parity;
    word = '0;
    for (int unsigned i = 0; i < DATA_WIDTH; i++) begin
      word[position[i]] = value[i];
    end
    result = '0;
    result[DATA_WIDTH-1:0] = value;
    for (int unsigned j = 0; j < CheckWidth; j++) begin
      parity = 1'b0;
      for (int unsigned p = 1; p <= LastPosition; p++) begin
        if ((p >> j) & 1) begin
          parity ^= word[p];
        end
      end
      result[DATA_WIDTH+j] = parity;
    end
    result[CodeWidth-1] = ^result[CodeWidth-2:0];
    return result;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] random_data();
    logic [DATA_WIDTH-1:0] value;
    value = '0;
    for (int chunk = 0; chunk < DATA_WIDTH; chunk += 32) begin
      value = (value << 32) | DATA_WIDTH'($urandom());
    end
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    rdg_unit_check_pkg::fail($sformatf("width %0d data %h: %s", DATA_WIDTH, data, what));
  endtask

  task automatic check_word(input logic [DATA_WIDTH-1:0] value);
    logic [CodeWidth-1:0] expect_code;
    logic [CodeWidth-1:0] function_code;

    data = value;
    expect_code = model_encode(value);
    #1;
    if (code !== expect_code) begin
      fail($sformatf("encoder gave %h, model %h", code, expect_code));
    end
    function_code = CodeWidth'(rdg_secded_encode(64'(value), DATA_WIDTH));
    if (DATA_WIDTH <= 64 && function_code !== expect_code) begin
      fail($sformatf("encode function gave %h, model %h", function_code, expect_code));
    end

    // Clean word
    received = expect_code;
    #1;
    cases++;
    if (corrected !== value || single_error || double_error || syndrome != '0) begin
      fail("clean word flagged or changed");
    end

    // Every single error
    for (int unsigned a = 0; a < CodeWidth; a++) begin
      received = expect_code ^ (CodeWidth'(1) << a);
      #1;
      cases++;
      if (corrected !== value || single_error !== 1'b1 || double_error !== 1'b0) begin
        fail($sformatf(
             "single error at bit %0d: data %h single %b double %b",
             a,
             corrected,
             single_error,
             double_error
             ));
      end
      if (syndrome !== {1'b1, CheckWidth'(position[a])}) begin
        fail($sformatf(
             "single error at bit %0d: syndrome %h, expected position %0d", a, syndrome, position[a]
             ));
      end
    end

    // Every double error
    for (int unsigned a = 0; a < CodeWidth; a++) begin
      for (int unsigned b = a + 1; b < CodeWidth; b++) begin
        received = expect_code ^ (CodeWidth'(1) << a) ^ (CodeWidth'(1) << b);
        #1;
        cases++;
        if (single_error !== 1'b0 || double_error !== 1'b1 || syndrome[CheckWidth] !== 1'b0) begin
          fail($sformatf(
               "double error at bits %0d and %0d: single %b double %b",
               a,
               b,
               single_error,
               double_error
               ));
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    cases  = 0;
    done   = 1'b0;
    fill_positions();
    check_word('0);
    check_word('1);
    for (int unsigned i = 0; i < DATA_WIDTH; i++) begin
      check_word(DATA_WIDTH'(1) << i);
    end
    for (int unsigned i = 0; i < RandomWords; i++) begin
      check_word(random_data());
    end
    $display("secded width %0d (code %0d): %0d cases, %0d errors", DATA_WIDTH, CodeWidth, cases,
             errors);
    done = 1'b1;
  end

endmodule

module tb_secded;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned Widths = 8;
  localparam int unsigned WidthList[Widths] = '{5, 7, 9, 14, 16, 24, 40, 64};
  localparam int unsigned WatchdogTime = 100000000;

  logic [Widths-1:0] done;
  int unsigned errors[Widths];

  for (genvar w = 0; w < Widths; w++) begin : g_width
    secded_check #(.DATA_WIDTH(WidthList[w])) u_check ();
    assign done[w]   = u_check.done;
    assign errors[w] = u_check.errors;
  end

  initial begin
    #(WatchdogTime);
    $fatal(1, "watchdog: no end by time %0d", WatchdogTime);
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int w = 0; w < Widths; w++) begin
      total += errors[w];
    end
    $display("secded: %0d errors", total);
    report_result();
    $finish;
  end

endmodule
