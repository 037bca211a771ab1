// Random and directed test of one RAM wrapper configuration against an associative-array model

module rdg_ram_1r1w_test #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned FIELD_WIDTH = WIDTH,
    parameter bit MACRO = 1'b0,
    parameter int unsigned CYCLES = 20000,
    // Expected mapping: macro kind (0: 128x64, 1: 64x64, 2: 32x46, 3: flops) and tile counts
    parameter int unsigned EXPECT_KIND = 3,
    parameter int unsigned EXPECT_DEPTH_TILES = 1,
    parameter int unsigned EXPECT_WIDTH_TILES = 1
);

  import rdg_unit_check_pkg::fail;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned NumFields = WIDTH / FIELD_WIDTH;
  localparam int unsigned WatchdogCycles = 4 * CYCLES + 10000;
  localparam int unsigned HotWords = 3;

  logic                 clk;
  logic                 rst_n;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;
  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;
  logic [NumFields-1:0] wr_mask;

  rdg_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .FIELD_WIDTH(FIELD_WIDTH),
      .MACRO      (MACRO)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
  );

  // Reference model
  logic [WIDTH-1:0] model_data[int];
  logic [NumFields-1:0] model_written[int];

  int unsigned reads_checked;
  int unsigned forwards_checked;
  int unsigned cycle;
  bit expect_valid;
  logic [WIDTH-1:0] expect_data;
  int unsigned expect_addr;
  logic [AddrWidth-1:0] hot[HotWords];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  function automatic logic [WIDTH-1:0] bit_mask(input logic [NumFields-1:0] mask);
    logic [WIDTH-1:0] bits;
    for (int field = 0; field < NumFields; field++) begin
      bits[field*FIELD_WIDTH+:FIELD_WIDTH] = {FIELD_WIDTH{mask[field]}};
    end
    return bits;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic bit fully_written(input int unsigned addr);
    return model_written.exists(addr) && (&model_written[addr]);
  endfunction

  // Drive one cycle at the falling edge, predict the read, then check it a cycle later
  task automatic step(input bit do_read, input int unsigned raddr, input bit do_write,
                      input int unsigned waddr, input logic [WIDTH-1:0] wdata,
                      input logic [NumFields-1:0] wmask);
    logic [WIDTH-1:0] old_word;
    logic [NumFields-1:0] old_written;
    logic [WIDTH-1:0] wbits;

    rd_en = do_read;
    rd_addr = AddrWidth'(raddr);
    wr_en = do_write;
    wr_addr = AddrWidth'(waddr);
    wr_data = wdata;
    wr_mask = wmask;
    wbits = bit_mask(wmask);

    expect_valid = 1'b0;
    if (do_read) begin
      old_word = model_data.exists(raddr) ? model_data[raddr] : 'x;
      expect_data = old_word;
      if (do_write && waddr == raddr) begin
        expect_data = (wdata & wbits) | (old_word & ~wbits);
        forwards_checked++;
      end
      expect_valid = 1'b1;
      expect_addr  = raddr;
    end

    if (do_write) begin
      old_word = model_data.exists(waddr) ? model_data[waddr] : '0;
      old_written = model_written.exists(waddr) ? model_written[waddr] : '0;
      model_data[waddr] = (wdata & wbits) | (old_word & ~wbits);
      model_written[waddr] = old_written | wmask;
    end

    @(posedge clk);
    #1;
    if (expect_valid) begin
      reads_checked++;
      if ($isunknown(rd_data) || rd_data !== expect_data) begin
        fail($sformatf(
             "read of word %0d returned %h, expected %h", expect_addr, rd_data, expect_data));
      end
    end
    @(negedge clk);
  endtask

  task automatic idle();
    step(1'b0, 0, 1'b0, 0, '0, '0);
  endtask

  // Random address, often one of a few hot words so that reads and writes meet
  function automatic int unsigned pick_addr();
    if ($urandom_range(0, 1) == 0) begin
      return hot[$urandom_range(0, HotWords-1)];
    end
    return $urandom_range(0, DEPTH - 1);
  endfunction

  function automatic logic [NumFields-1:0] pick_mask();
    case ($urandom_range(
        0, 3
    ))
      0: return '1;
      1: return NumFields'(1) << $urandom_range(0, NumFields - 1);
      default: return NumFields'($urandom());
    endcase
  endfunction

  // Reads go only to words that are whole after this cycle's write
  task automatic random_step(input int unsigned write_percent, input int unsigned read_percent);
    bit do_write;
    bit do_read;
    int unsigned waddr;
    int unsigned raddr;
    logic [NumFields-1:0] wmask;
    logic [NumFields-1:0] after;

    do_write = $urandom_range(0, 99) < write_percent;
    waddr = pick_addr();
    wmask = pick_mask();
    do_read = $urandom_range(0, 99) < read_percent;
    raddr = ($urandom_range(0, 3) == 0 && do_write) ? waddr : pick_addr();
    after = model_written.exists(raddr) ? model_written[raddr] : '0;
    if (do_write && waddr == raddr) begin
      after = after | wmask;
    end
    if (!(&after)) begin
      do_read = 1'b0;
    end
    step(do_read, raddr, do_write, waddr, random_word(), wmask);
  endtask

  task automatic fill_all();
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      step(addr > 0, addr - 1, 1'b1, addr, random_word(), '1);
    end
  endtask

  task automatic apply_reset();
    // Reset lands between edges, in the middle of a write and a read
    #2 rst_n = 1'b0;
    model_data.delete();
    model_written.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    #2 rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic directed();
    logic [WIDTH-1:0] word;
    int unsigned a;
    int unsigned b;

    a = hot[0];
    b = hot[1];
    step(1'b0, 0, 1'b1, b, random_word(), '1);

    // Read in the cycle after a write, then in the same cycle
    step(1'b0, 0, 1'b1, a, random_word(), '1);
    step(1'b1, a, 1'b0, 0, '0, '0);
    step(1'b1, a, 1'b1, a, random_word(), '1);

    // Same-cycle partial writes, one field at a time, read every cycle
    for (int field = 0; field < NumFields; field++) begin
      step(1'b1, a, 1'b1, a, random_word(), NumFields'(1) << field);
    end

    // Back-to-back writes to one word while another is read, and the reverse
    for (int i = 0; i < 6; i++) begin
      step(1'b1, b, 1'b1, a, random_word(), pick_mask());
    end
    step(1'b0, 0, 1'b1, b, random_word(), '1);
    for (int i = 0; i < 6; i++) begin
      step(1'b1, a, 1'b1, b, random_word(), pick_mask());
      step(1'b1, b, 1'b1, a, random_word(), pick_mask());
    end

    // Held write followed by a write elsewhere, then an empty mask
    step(1'b1, a, 1'b1, a, random_word(), pick_mask());
    step(1'b1, a, 1'b1, b, random_word(), '1);
    step(1'b1, a, 1'b0, 0, '0, '0);
    step(1'b1, a, 1'b1, a, random_word(), '0);
    idle();
    step(1'b1, b, 1'b0, 0, '0, '0);
  endtask

  task automatic check_mapping();
    int unsigned kind;
    kind = u_dut.UseMacro ? u_dut.MacroKind : 3;
    if (kind != EXPECT_KIND || (u_dut.UseMacro && (u_dut.DepthTiles != EXPECT_DEPTH_TILES
        || u_dut.WidthTiles != EXPECT_WIDTH_TILES))) begin
      fail($sformatf(
           "mapped to kind %0d, %0d x %0d tiles, expected kind %0d, %0d x %0d",
           kind,
           u_dut.DepthTiles,
           u_dut.WidthTiles,
           EXPECT_KIND,
           EXPECT_DEPTH_TILES,
           EXPECT_WIDTH_TILES
           ));
    end
  endtask

  initial begin
    cycle = 0;
    reads_checked = 0;
    forwards_checked = 0;
    rst_n = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    for (int i = 0; i < HotWords; i++) begin
      hot[i] = AddrWidth'($urandom_range(0, DEPTH - 1));
    end
    if (DEPTH >= HotWords) begin
      for (int i = 0; i < HotWords; i++) begin
        hot[i] = AddrWidth'((i * DEPTH) / HotWords);
      end
    end
    check_mapping();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Access in the first cycle after reset
    step(1'b1, hot[0], 1'b1, hot[0], random_word(), '1);

    directed();
    fill_all();
    for (int i = 0; i < CYCLES / 2; i++) begin
      random_step(60, 70);
    end

    // Reset in mid-traffic, then a write and read in the first cycle after it
    wr_en = 1'b1;
    rd_en = 1'b1;
    apply_reset();
    step(1'b1, hot[1], 1'b1, hot[1], random_word(), '1);
    directed();
    for (int i = 0; i < CYCLES / 2; i++) begin
      random_step($urandom_range(10, 100), $urandom_range(10, 100));
    end
    idle();

    if (reads_checked < CYCLES / 4 || forwards_checked < 10) begin
      fail($sformatf("too little checked: %0d reads, %0d forwards", reads_checked, forwards_checked
           ));
    end
    $display("ram %0dx%0d field %0d macro %0d: %0d reads checked, %0d same-cycle, %0d errors",
             DEPTH, WIDTH, FIELD_WIDTH, MACRO, reads_checked, forwards_checked,
             rdg_unit_check_pkg::errors);
    report_result();
    $finish;
  end

endmodule
