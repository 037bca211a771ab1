// One-read one-write RAM with a synchronous read and a write mask per field. Arrays over
// 4,096 bits, and every array with MACRO set, are tiled from the PDK's register-file macros
// (fewest instances first, then fewest wasted bits), and smaller ones become flops.
//
// A read and a write of one address in the same cycle return the new bits of the enabled
// fields and the old bits of the others. The macro leaves that collision undefined, so on the
// macro path a one-entry write buffer holds a write back while its word is being read, and
// the read data is merged with the buffer.

`include "rdg_assert.svh"

module rdg_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned FIELD_WIDTH = WIDTH,
    parameter bit MACRO = 1'b0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned NumFields = WIDTH / FIELD_WIDTH
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    WIDTH-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    WIDTH-1:0] wr_data_i,
    input  logic [NumFields-1:0] wr_mask_i
);

  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = MACRO || (DEPTH * WIDTH > FlopLimitBits);

  // Macro choice (0: 128x64, 1: 64x64, 2: 32x46)
  localparam int unsigned Count0 = ((DEPTH + 127) / 128) * ((WIDTH + 63) / 64);
  localparam int unsigned Count1 = ((DEPTH + 63) / 64) * ((WIDTH + 63) / 64);
  localparam int unsigned Count2 = ((DEPTH + 31) / 32) * ((WIDTH + 45) / 46);
  localparam int unsigned Waste0 = Count0 * 128 * 64 - DEPTH * WIDTH;
  localparam int unsigned Waste1 = Count1 * 64 * 64 - DEPTH * WIDTH;
  localparam int unsigned Waste2 = Count2 * 32 * 46 - DEPTH * WIDTH;
  localparam bit Pick1Over0 = (Count1 < Count0) || (Count1 == Count0 && Waste1 < Waste0);
  localparam int unsigned CountA = Pick1Over0 ? Count1 : Count0;
  localparam int unsigned WasteA = Pick1Over0 ? Waste1 : Waste0;
  localparam bit Pick2 = (Count2 < CountA) || (Count2 == CountA && Waste2 < WasteA);
  localparam int unsigned MacroKind = Pick2 ? 2 : (Pick1Over0 ? 1 : 0);

  localparam int unsigned MacroWords = (MacroKind == 0) ? 128 : (MacroKind == 1) ? 64 : 32;
  localparam int unsigned MacroBits = (MacroKind == 2) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam int unsigned DepthTiles = (DEPTH + MacroWords - 1) / MacroWords;
  localparam int unsigned WidthTiles = (WIDTH + MacroBits - 1) / MacroBits;
  localparam int unsigned TileSelWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
  localparam int unsigned TiledAddrWidth = MacroAddrWidth + TileSelWidth;
  localparam int unsigned PaddedWidth = WidthTiles * MacroBits;
  localparam int unsigned ReadPartBits = 16;
  localparam int unsigned ReadParts = (WIDTH + ReadPartBits - 1) / ReadPartBits;

  // Field mask expanded to bits
  logic [WIDTH-1:0] wr_bit_mask;
  always_comb begin
    for (int field = 0; field < NumFields; field++) begin
      wr_bit_mask[field*FIELD_WIDTH+:FIELD_WIDTH] = {FIELD_WIDTH{wr_mask_i[field]}};
    end
  end

  logic [WIDTH-1:0] array_rd_data;

  if (UseMacro) begin : g_macro

    // Write buffer
    logic                 pending_valid_d;
    logic                 pending_valid_q;
    logic [AddrWidth-1:0] pending_addr_d;
    logic [AddrWidth-1:0] pending_addr_q;
    logic [    WIDTH-1:0] pending_data_d;
    logic [    WIDTH-1:0] pending_data_q;
    logic [NumFields-1:0] pending_mask_d;
    logic [NumFields-1:0] pending_mask_q;

    logic                 rd_hits_pending;
    logic                 wr_hits_pending;
    logic                 wr_hits_rd;
    logic [    WIDTH-1:0] merged_data;
    logic [NumFields-1:0] merged_mask;

    logic                 macro_wr_en;
    logic [AddrWidth-1:0] macro_wr_addr;
    logic [    WIDTH-1:0] macro_wr_data;
    logic [NumFields-1:0] macro_wr_mask;

    assign rd_hits_pending = rd_en_i && pending_valid_q && (rd_addr_i == pending_addr_q);
    assign wr_hits_pending = wr_en_i && pending_valid_q && (wr_addr_i == pending_addr_q);
    assign wr_hits_rd = wr_en_i && rd_en_i && (wr_addr_i == rd_addr_i);

    assign merged_data = (wr_data_i & wr_bit_mask) | (pending_data_q & ~wr_bit_mask);
    assign merged_mask = pending_mask_q | wr_mask_i;

    always_comb begin
      pending_valid_d = pending_valid_q;
      pending_addr_d = pending_addr_q;
      pending_data_d = pending_data_q;
      pending_mask_d = pending_mask_q;
      macro_wr_en = 1'b0;
      macro_wr_addr = pending_addr_q;
      macro_wr_data = pending_data_q;
      macro_wr_mask = pending_mask_q;

      if (wr_hits_pending) begin
        // Same word as the buffer: merge, and keep it while that word is read
        if (rd_hits_pending) begin
          pending_data_d = merged_data;
          pending_mask_d = merged_mask;
        end else begin
          macro_wr_en = 1'b1;
          macro_wr_data = merged_data;
          macro_wr_mask = merged_mask;
          pending_valid_d = 1'b0;
        end
      end else if (wr_en_i && (rd_hits_pending || !(pending_valid_q || wr_hits_rd))) begin
        // Straight to the macro, since its address is not the one read
        macro_wr_en   = 1'b1;
        macro_wr_addr = wr_addr_i;
        macro_wr_data = wr_data_i;
        macro_wr_mask = wr_mask_i;
      end else if (wr_en_i) begin
        // Drain the buffer and take the new write in its place
        macro_wr_en = pending_valid_q;
        pending_valid_d = 1'b1;
        pending_addr_d = wr_addr_i;
        pending_data_d = wr_data_i;
        pending_mask_d = wr_mask_i;
      end else if (pending_valid_q && !rd_hits_pending) begin
        macro_wr_en = 1'b1;
        pending_valid_d = 1'b0;
      end
    end

    // A reset drops a buffered write. That word then counts as unwritten, and nothing may
    // read it before writing it again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_valid_q <= 1'b0;
      end else begin
        pending_valid_q <= pending_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      pending_addr_q <= pending_addr_d;
      pending_data_q <= pending_data_d;
      pending_mask_q <= pending_mask_d;
    end

    // Tile addressing
    logic [TiledAddrWidth-1:0] rd_tiled_addr;
    logic [TiledAddrWidth-1:0] wr_tiled_addr;
    logic [  TileSelWidth-1:0] rd_tile;
    logic [  TileSelWidth-1:0] wr_tile;
    logic [MacroAddrWidth-1:0] rd_word;
    logic [MacroAddrWidth-1:0] wr_word;
    logic [   PaddedWidth-1:0] wr_padded_data;
    logic [   PaddedWidth-1:0] wr_padded_mask;
    logic [         WIDTH-1:0] macro_wr_bit_mask;

    always_comb begin
      for (int field = 0; field < NumFields; field++) begin
        macro_wr_bit_mask[field*FIELD_WIDTH+:FIELD_WIDTH] = {FIELD_WIDTH{macro_wr_mask[field]}};
      end
    end

    assign rd_tiled_addr = TiledAddrWidth'(rd_addr_i);
    assign wr_tiled_addr = TiledAddrWidth'(macro_wr_addr);
    assign rd_tile = rd_tiled_addr[TiledAddrWidth-1-:TileSelWidth];
    assign wr_tile = wr_tiled_addr[TiledAddrWidth-1-:TileSelWidth];
    assign rd_word = rd_tiled_addr[MacroAddrWidth-1:0];
    assign wr_word = wr_tiled_addr[MacroAddrWidth-1:0];
    assign wr_padded_data = PaddedWidth'(macro_wr_data);
    assign wr_padded_mask = PaddedWidth'(macro_wr_bit_mask);

    logic [ DepthTiles-1:0] tile_rd_en;
    logic [ DepthTiles-1:0] tile_wr_en;
    logic [PaddedWidth-1:0] tile_rd_data[1<<TileSelWidth];

    for (genvar tile = 0; tile < DepthTiles; tile++) begin : g_depth
      assign tile_rd_en[tile] = rd_en_i && (rd_tile == TileSelWidth'(tile));
      assign tile_wr_en[tile] = macro_wr_en && (wr_tile == TileSelWidth'(tile));

      for (genvar slice = 0; slice < WidthTiles; slice++) begin : g_width
        logic [MacroBits-1:0] slice_rd_data;
        logic [MacroBits-1:0] slice_wr_data;
        logic [MacroBits-1:0] slice_wr_mask;

        assign slice_wr_data = wr_padded_data[slice*MacroBits+:MacroBits];
        assign slice_wr_mask = wr_padded_mask[slice*MacroBits+:MacroBits];
        assign tile_rd_data[tile][slice*MacroBits+:MacroBits] = slice_rd_data;

        if (MacroKind == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_rd_en[tile]),
              .raddr_in (rd_word),
              .rdata_out(slice_rd_data),
              .wclk     (clk_i),
              .wen_in   (tile_wr_en[tile]),
              .waddr_in (wr_word),
              .wdata_in (slice_wr_data),
              .wmask_in (slice_wr_mask)
          );
        end else if (MacroKind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_rd_en[tile]),
              .raddr_in (rd_word),
              .rdata_out(slice_rd_data),
              .wclk     (clk_i),
              .wen_in   (tile_wr_en[tile]),
              .waddr_in (wr_word),
              .wdata_in (slice_wr_data),
              .wmask_in (slice_wr_mask)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_rd_en[tile]),
              .raddr_in (rd_word),
              .rdata_out(slice_rd_data),
              .wclk     (clk_i),
              .wen_in   (tile_wr_en[tile]),
              .waddr_in (wr_word),
              .wdata_in (slice_wr_data),
              .wmask_in (slice_wr_mask)
          );
        end
      end
    end

    // Tile select
    // Deeper arrays keep one select register for every ReadPartBits bits of the word, because
    // a single one drove the whole word and started the slowest read path. The copies carry
    // keep so that synthesis does not join them again.
    logic [WIDTH-1:0] macro_rd_data;

    // Select codes past the last tile read zero, so the netlist matches the RTL there
    for (genvar tile = DepthTiles; tile < (1 << TileSelWidth); tile++) begin : g_no_tile
      assign tile_rd_data[tile] = '0;
    end

    if (DepthTiles > 1) begin : g_tile_select
      for (genvar part = 0; part < ReadParts; part++) begin : g_part
        localparam int unsigned Low = part * ReadPartBits;
        localparam int unsigned Bits = (WIDTH - Low < ReadPartBits) ? WIDTH - Low : ReadPartBits;

        (* keep *) logic [TileSelWidth-1:0] rd_tile_q;

        always_ff @(posedge clk_i) begin
          if (rd_en_i) begin
            rd_tile_q <= rd_tile;
          end
        end

        assign macro_rd_data[Low+:Bits] = tile_rd_data[rd_tile_q][Low+:Bits];
      end
    end else begin : g_one_tile
      assign macro_rd_data = tile_rd_data[0][WIDTH-1:0];
    end

    if (PaddedWidth > WIDTH) begin : g_pad
      logic [DepthTiles-1:0] unused_pad_bits;
      for (genvar tile = 0; tile < DepthTiles; tile++) begin : g_tile
        assign unused_pad_bits[tile] = ^tile_rd_data[tile][PaddedWidth-1:WIDTH];
      end
    end

    // Merge the buffer over the macro word
    // The hit is kept per field with the buffer's mask already applied, so that each
    // register drives one field of the merge and no mask gate sits behind it.
    logic [NumFields-1:0] pending_hit_q;
    logic [    WIDTH-1:0] pending_bit_mask;

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        pending_hit_q <= pending_mask_d
                       & {NumFields{pending_valid_d && (pending_addr_d == rd_addr_i)}};
      end
    end

    always_comb begin
      for (int field = 0; field < NumFields; field++) begin
        pending_bit_mask[field*FIELD_WIDTH+:FIELD_WIDTH] = {FIELD_WIDTH{pending_hit_q[field]}};
      end
    end

    assign array_rd_data = (pending_data_q & pending_bit_mask)
                         | (macro_rd_data & ~pending_bit_mask);

    // The macro never sees a read and a write of one word in the same cycle
    `RDG_ASSERT(a_macro_no_collision, !(rd_en_i && macro_wr_en && rd_addr_i == macro_wr_addr),
                clk_i, rst_ni)
    `RDG_COVER(c_buffer_hold, rd_hits_pending && wr_hits_pending, clk_i, rst_ni)
    `RDG_COVER(c_buffer_bypass, rd_hits_pending && wr_en_i && !wr_hits_pending, clk_i, rst_ni)

  end else begin : g_flops

    logic [WIDTH-1:0] memory_q  [DEPTH];
    logic [WIDTH-1:0] rd_data_d;
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      for (int word = 0; word < DEPTH; word++) begin
        if (wr_en_i && wr_addr_i == AddrWidth'(word)) begin
          memory_q[word] <= (wr_data_i & wr_bit_mask) | (memory_q[word] & ~wr_bit_mask);
        end
      end
    end

    always_comb begin
      // AND-OR read mux, which reads zero past the last word
      rd_data_d = '0;
      for (int word = 0; word < DEPTH; word++) begin
        rd_data_d = rd_data_d | (memory_q[word] & {WIDTH{rd_addr_i == AddrWidth'(word)}});
      end
      if (wr_en_i && wr_addr_i == rd_addr_i) begin
        rd_data_d = (wr_data_i & wr_bit_mask) | (rd_data_d & ~wr_bit_mask);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= rd_data_d;
      end
    end

    assign array_rd_data = rd_data_q;

    // The flop array holds only data, so nothing here is reset
    logic unused_reset;
    assign unused_reset = rst_ni;

  end

`ifndef SYNTHESIS
  // Read data is X in simulation after a cycle with no read
  logic rd_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_en_i;
    end
  end

  assign rd_data_o = rd_en_q ? array_rd_data : 'x;
`else
  assign rd_data_o = array_rd_data;
`endif

  // Parameter checks
  `RDG_ASSERT_INIT(a_field_divides_width, NumFields * FIELD_WIDTH == WIDTH)
  `RDG_ASSERT_INIT(a_depth_positive, DEPTH > 0)

  // Port checks
  `RDG_ASSERT_KNOWN(a_rd_en_known, rd_en_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_wr_en_known, wr_en_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_rd_addr_known, rd_addr_i, rd_en_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_wr_addr_known, wr_addr_i, wr_en_i, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN_IF(a_wr_mask_known, wr_mask_i, wr_en_i, clk_i, rst_ni)
  `RDG_ASSERT(a_rd_addr_range, rd_en_i |-> 32'(rd_addr_i) < DEPTH, clk_i, rst_ni)
  `RDG_ASSERT(a_wr_addr_range, wr_en_i |-> 32'(wr_addr_i) < DEPTH, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Write-through: enabled fields of a same-cycle write reach the read data
  logic             same_word;
  logic [WIDTH-1:0] through_data_q;
  logic [WIDTH-1:0] through_bits_q;

  assign same_word = rd_en_i && wr_en_i && rd_addr_i == wr_addr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      through_data_q <= '0;
      through_bits_q <= '0;
    end else begin
      through_data_q <= wr_data_i;
      through_bits_q <= same_word ? wr_bit_mask : '0;
    end
  end

  `RDG_ASSERT(a_write_through, ((rd_data_o ^ through_data_q) & through_bits_q) == '0, clk_i, rst_ni)
  `RDG_COVER(c_write_through, same_word, clk_i, rst_ni)

  // Shadow of the fields written since reset, for the check that nothing reads a word
  // before every one of its fields has been written
  logic [NumFields-1:0] written_q  [DEPTH];
  logic [NumFields-1:0] rd_written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int word = 0; word < DEPTH; word++) begin
        written_q[word] <= '0;
      end
    end else if (wr_en_i && 32'(wr_addr_i) < DEPTH) begin
      written_q[wr_addr_i] <= written_q[wr_addr_i] | wr_mask_i;
    end
  end

  always_comb begin
    rd_written = '0;
    if (32'(rd_addr_i) < DEPTH) begin
      rd_written = written_q[rd_addr_i];
    end
    if (wr_en_i && wr_addr_i == rd_addr_i) begin
      rd_written = rd_written | wr_mask_i;
    end
  end

  `RDG_ASSERT(a_read_written, rd_en_i |-> &rd_written, clk_i, rst_ni)
`endif

endmodule
