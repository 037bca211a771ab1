// Direct tests of the register-file macro models

module regfile_check #(
    parameter int unsigned KIND = 0
);

  localparam int unsigned Words = (KIND == 0) ? 128 : (KIND == 1) ? 64 : 32;
  localparam int unsigned Bits = (KIND == 2) ? 46 : 64;
  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned RandomOps = 4000;

  logic                        clk;
  logic                        ren;
  logic        [AddrWidth-1:0] raddr;
  logic        [     Bits-1:0] rdata;
  logic                        wen;
  logic        [AddrWidth-1:0] waddr;
  logic        [     Bits-1:0] wdata;
  logic        [     Bits-1:0] wmask;

  int unsigned                 errors;
  bit                          done;
  logic        [     Bits-1:0] model  [Words];
  bit                          known  [Words];

  if (KIND == 0) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (ren),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (wen),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask)
    );
  end else if (KIND == 1) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (ren),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (wen),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask)
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .ren_in   (ren),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (wen),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask)
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [Bits-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  task automatic fail(input string what);
    errors++;
    rdg_unit_check_pkg::fail($sformatf("%0dx%0d: %s", Words, Bits, what));
  endtask

  // Present inputs at the falling edge and step to the next one
  task automatic cycle(input bit do_read, input int unsigned ra, input bit do_write,
                       input int unsigned wa, input logic [Bits-1:0] wd, input logic [Bits-1:0] wm);
    ren   = do_read;
    raddr = AddrWidth'(ra);
    wen   = do_write;
    waddr = AddrWidth'(wa);
    wdata = wd;
    wmask = wm;
    @(negedge clk);
  endtask

  task automatic expect_word(input logic [Bits-1:0] value, input string what);
    if (rdata !== value) begin
      fail($sformatf("%s: read %h, expected %h", what, rdata, value));
    end
  endtask

  task automatic directed();
    logic [Bits-1:0] first;
    logic [Bits-1:0] second;
    logic [Bits-1:0] mask;
    int unsigned a;
    int unsigned b;

    a = Words - 3;
    b = 5;
    first = random_word();
    second = random_word();
    mask = random_word();

    // Full writes, then the read data changes only after the read clock edge
    cycle(1'b0, 0, 1'b1, a, first, '1);
    cycle(1'b0, 0, 1'b1, b, second, '1);
    cycle(1'b1, b, 1'b0, 0, '0, '0);
    expect_word(second, "read after full write");
    ren   = 1'b1;
    raddr = AddrWidth'(a);
    @(posedge clk);
    if (rdata !== second) begin
      fail("read data changed before the read edge");
    end
    #1;
    expect_word(first, "read just after the read edge");
    @(negedge clk);

    // No read enable
    cycle(1'b0, 0, 1'b0, 0, '0, '0);
    if (rdata !== 'x) begin
      fail("read data not X after a cycle with the read enable low");
    end

    // Masked write keeps the bits outside the mask
    cycle(1'b0, 0, 1'b1, a, second, mask);
    cycle(1'b1, a, 1'b0, 0, '0, '0);
    expect_word((second & mask) | (first & ~mask), "read after masked write");

    // Write enable low writes nothing, whatever the mask
    cycle(1'b0, 0, 1'b0, a, random_word(), '1);
    cycle(1'b1, a, 1'b0, 0, '0, '0);
    expect_word((second & mask) | (first & ~mask), "read after write with enable low");

    // Read and write of different words in one cycle
    cycle(1'b1, a, 1'b1, b, first, '1);
    expect_word((second & mask) | (first & ~mask), "read beside a write");
    cycle(1'b1, b, 1'b0, 0, '0, '0);
    expect_word(first, "read of the word written beside a read");

    // Collision gives X in every bit, yet the write lands
    cycle(1'b1, a, 1'b1, a, second, '1);
    if (rdata !== {Bits{1'bx}}) begin
      fail($sformatf("collision read %h, expected all X", rdata));
    end
    cycle(1'b1, a, 1'b0, 0, '0, '0);
    expect_word(second, "read after a collision");

    // Collision with an empty mask is X too
    cycle(1'b1, b, 1'b1, b, second, '0);
    if (rdata !== {Bits{1'bx}}) begin
      fail("collision with an empty mask not X");
    end
    cycle(1'b1, b, 1'b0, 0, '0, '0);
    expect_word(first, "read after a collision with an empty mask");

    // Unknown mask bit makes that bit unknown
    cycle(1'b0, 0, 1'b1, b, second, Bits'(1'bx) << 3);
    cycle(1'b1, b, 1'b0, 0, '0, '0);
    if (rdata[3] !== 1'bx || rdata[2:0] !== first[2:0] || rdata[Bits-1:4] !== first[Bits-1:4]) begin
      fail($sformatf("write with unknown mask bit 3 read %h", rdata));
    end
  endtask

  // Random traffic over every word against a plain array
  task automatic random_traffic();
    logic [Bits-1:0] expect_data;
    bit expect_read;
    int unsigned ra;
    int unsigned wa;
    bit do_read;
    bit do_write;
    logic [Bits-1:0] wd;
    logic [Bits-1:0] wm;

    for (int word = 0; word < Words; word++) begin
      wd = random_word();
      cycle(1'b0, 0, 1'b1, word, wd, '1);
      model[word] = wd;
      known[word] = 1'b1;
    end
    for (int op = 0; op < RandomOps; op++) begin
      do_read = $urandom_range(0, 3) != 0;
      do_write = $urandom_range(0, 1) != 0;
      ra = $urandom_range(0, Words - 1);
      wa = $urandom_range(0, Words - 1);
      if (do_read && do_write && ra == wa) begin
        wa = (wa + 1) % Words;
      end
      wd = random_word();
      wm = random_word();
      expect_read = do_read;
      expect_data = model[ra];
      if (do_write) begin
        model[wa] = (wd & wm) | (model[wa] & ~wm);
      end
      cycle(do_read, ra, do_write, wa, wd, wm);
      if (expect_read) begin
        expect_word(expect_data, $sformatf("random read of word %0d", ra));
      end
    end
  endtask

  initial begin
    errors = 0;
    done = 1'b0;
    ren = 1'b0;
    wen = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    wmask = '0;
    @(negedge clk);
    directed();
    random_traffic();
    done = 1'b1;
  end

endmodule

module tb_regfile;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned Kinds = 3;
  localparam int unsigned WatchdogTime = 1000000;

  logic [Kinds-1:0] done;
  int unsigned errors[Kinds];

  for (genvar kind = 0; kind < Kinds; kind++) begin : g_kind
    regfile_check #(.KIND(kind)) u_check ();
    assign done[kind]   = u_check.done;
    assign errors[kind] = u_check.errors;
  end

  initial begin
    #(WatchdogTime);
    $fatal(1, "watchdog: no end by time %0d", WatchdogTime);
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = errors[0] + errors[1] + errors[2];
    $display("macro models: %0d errors", total);
    report_result();
    $finish;
  end

endmodule
