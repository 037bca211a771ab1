// RAM wrapper tests, one top per mapping

// One fakeregfile_128x64
module tb_ram_128x48;
  rdg_ram_1r1w_test #(
      .DEPTH             (128),
      .WIDTH             (48),
      .FIELD_WIDTH       (12),
      .MACRO             (1'b1),
      .EXPECT_KIND       (0),
      .EXPECT_DEPTH_TILES(1),
      .EXPECT_WIDTH_TILES(1)
  ) u_test ();
endmodule

// Two fakeregfile_64x64 side by side
module tb_ram_40x80;
  rdg_ram_1r1w_test #(
      .DEPTH             (40),
      .WIDTH             (80),
      .FIELD_WIDTH       (20),
      .MACRO             (1'b1),
      .EXPECT_KIND       (1),
      .EXPECT_DEPTH_TILES(1),
      .EXPECT_WIDTH_TILES(2)
  ) u_test ();
endmodule

// One fakeregfile_32x46
module tb_ram_32x40;
  rdg_ram_1r1w_test #(
      .DEPTH             (32),
      .WIDTH             (40),
      .FIELD_WIDTH       (10),
      .MACRO             (1'b1),
      .EXPECT_KIND       (2),
      .EXPECT_DEPTH_TILES(1),
      .EXPECT_WIDTH_TILES(1)
  ) u_test ();
endmodule

// One fakeregfile_64x64
module tb_ram_40x60;
  rdg_ram_1r1w_test #(
      .DEPTH             (40),
      .WIDTH             (60),
      .FIELD_WIDTH       (15),
      .MACRO             (1'b1),
      .EXPECT_KIND       (1),
      .EXPECT_DEPTH_TILES(1),
      .EXPECT_WIDTH_TILES(1)
  ) u_test ();
endmodule

// Tiled in depth and width (three 128x64 deep, two wide), mapped by size alone
module tb_ram_300x100;
  rdg_ram_1r1w_test #(
      .DEPTH             (300),
      .WIDTH             (100),
      .FIELD_WIDTH       (25),
      .MACRO             (1'b0),
      .EXPECT_KIND       (0),
      .EXPECT_DEPTH_TILES(3),
      .EXPECT_WIDTH_TILES(2)
  ) u_test ();
endmodule

// Flops
module tb_ram_flop;
  rdg_ram_1r1w_test #(
      .DEPTH             (24),
      .WIDTH             (18),
      .FIELD_WIDTH       (6),
      .MACRO             (1'b0),
      .EXPECT_KIND       (3),
      .EXPECT_DEPTH_TILES(1),
      .EXPECT_WIDTH_TILES(1)
  ) u_test ();
endmodule
