// Round-robin arbiter, find-first and popcount against reference loops

module arb_check #(
    parameter int unsigned N = 8,
    parameter int unsigned RANDOM_VECTORS = 3000
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned CountWidth = $clog2(N + 1);
  localparam bit Exhaustive = N <= 8;

  logic        [         N-1:0] req;
  logic        [IndexWidth-1:0] pointer;
  logic                         arb_valid;
  logic        [         N-1:0] grant;
  logic        [IndexWidth-1:0] grant_index;
  logic                         first_valid;
  logic        [         N-1:0] first_onehot;
  logic        [IndexWidth-1:0] first_index;
  logic        [CountWidth-1:0] count;

  int unsigned                  errors;
  int unsigned                  cases;
  bit                           done;

  rdg_rr_arb #(
      .N(N)
  ) u_arb (
      .req_i        (req),
      .pointer_i    (pointer),
      .valid_o      (arb_valid),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  rdg_find_first #(
      .N(N)
  ) u_first (
      .in_i    (req),
      .valid_o (first_valid),
      .onehot_o(first_onehot),
      .index_o (first_index)
  );

  rdg_popcount #(
      .N(N)
  ) u_count (
      .in_i   (req),
      .count_o(count)
  );

  function automatic logic [N-1:0] random_req();
    logic [N-1:0] value;
    value = '0;
    case ($urandom_range(
        0, 4
    ))
      0: value[$urandom_range(0, N-1)] = 1'b1;
      1: begin
        value[$urandom_range(0, N-1)] = 1'b1;
        value[$urandom_range(0, N-1)] = 1'b1;
      end
      2: value = '1;
      default: begin
        for (int chunk = 0; chunk < N; chunk += 32) begin
          value = (value << 32) | N'($urandom());
        end
        if ($urandom_range(0, 1) == 0) begin
          for (int chunk = 0; chunk < N; chunk += 32) begin
            value &= (value << 32) | N'($urandom());
          end
        end
      end
    endcase
    return value;
  endfunction

  task automatic fail(input string text);
    errors++;
    rdg_unit_check_pkg::fail(text);
  endtask

  task automatic check(input logic [N-1:0] value, input int unsigned start);
    int expect_arb;
    int expect_first;
    int unsigned expect_count;
    int unsigned scan;

    req = value;
    pointer = IndexWidth'(start);
    expect_arb = -1;
    expect_first = -1;
    expect_count = 0;

    // A pointer past the last request line starts the search at 0
    scan = (start < N) ? start : 0;
    for (int unsigned k = 0; k < N; k++) begin
      if (expect_arb < 0 && value[(scan+k)%N]) begin
        expect_arb = (scan + k) % N;
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (value[i]) begin
        expect_first = i;
        expect_count++;
      end
    end
    #1;
    cases++;

    if (arb_valid !== (expect_arb >= 0)
        || (expect_arb >= 0 && (grant !== (N'(1) << expect_arb) || grant_index !== expect_arb))
        || (expect_arb < 0 && grant !== '0)) begin
      fail($sformatf(
           "rr N %0d req %h pointer %0d: valid %b grant %h index %0d, expected %0d",
           N,
           value,
           start,
           arb_valid,
           grant,
           grant_index,
           expect_arb
           ));
    end
    if (first_valid !== (expect_first >= 0)
        || (expect_first >= 0 && (first_onehot !== (N'(1) << expect_first)
                                  || first_index !== expect_first))
        || (expect_first < 0 && first_onehot !== '0)) begin
      fail($sformatf(
           "find-first N %0d in %h: valid %b onehot %h index %0d, expected %0d",
           N,
           value,
           first_valid,
           first_onehot,
           first_index,
           expect_first
           ));
    end
    if (count !== expect_count) begin
      fail($sformatf("popcount N %0d in %h: %0d, expected %0d", N, value, count, expect_count));
    end
  endtask

  initial begin
    errors = 0;
    cases  = 0;
    done   = 1'b0;
    if (Exhaustive) begin
      for (int unsigned value = 0; value < (1 << N); value++) begin
        for (int unsigned start = 0; start < (1 << IndexWidth); start++) begin
          check(N'(value), start);
        end
      end
    end else begin
      for (int unsigned i = 0; i < RANDOM_VECTORS; i++) begin
        check(random_req(), $urandom_range(0, N - 1));
      end
      for (int unsigned start = 0; start < N; start++) begin
        check('1, start);
        check(N'(1) << start, (start + N - 1) % N);
        check(N'(1) << start, (start + 1) % N);
      end
    end
    $display("arbiters N %0d: %0d cases, %0d errors", N, cases, errors);
    done = 1'b1;
  end

endmodule

module tb_arb;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned Sizes = 12;
  localparam int unsigned SizeList[Sizes] = '{1, 2, 3, 4, 5, 6, 7, 8, 16, 64, 100, 260};
  localparam int unsigned WatchdogTime = 10000000;

  logic [Sizes-1:0] done;
  int unsigned errors[Sizes];

  for (genvar s = 0; s < Sizes; s++) begin : g_size
    arb_check #(.N(SizeList[s])) u_check ();
    assign done[s]   = u_check.done;
    assign errors[s] = u_check.errors;
  end

  initial begin
    #(WatchdogTime);
    $fatal(1, "watchdog: no end by time %0d", WatchdogTime);
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int s = 0; s < Sizes; s++) begin
      total += errors[s];
    end
    $display("arbiters: %0d errors", total);
    report_result();
    $finish;
  end

endmodule
