// tb: the RAM wrappers ori_tech_ram_1p and ori_tech_ram_2p in several shapes, each checked by
// ori_tb_ram_check against a reference array. Built with the macro models (test
// ram_wrappers_macro: every shape here is above 4,096 bits, so it is tiled from macros) and
// without them (ram_wrappers_flops: the same shapes in flops). The shapes cover one macro,
// depth banks, width columns, byte lanes, a depth that is not a power of two and every macro
// kind the wrappers choose from.
`timescale 1ns / 1ps

module tb;

  localparam int unsigned NumChecks = 6;

  logic                        clk;
  logic        [NumChecks-1:0] done;
  int unsigned                 errors[NumChecks];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // 2p: regfile 128x64; 1p: fakeram7 128x64 (the SI pending-write store shape)
  ori_tb_ram_check #(
      .Width(63),
      .Depth(128),
      .Lanes(1)
  ) u_chk0 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );
  // 2p: regfile 32x46, two banks, two columns; 1p: fakeram7 64x28, three columns
  ori_tb_ram_check #(
      .Width(70),
      .Depth(64),
      .Lanes(1)
  ) u_chk1 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );
  // 2p: regfile 128x64 in two banks, eight byte lanes; 1p: fakeram7 64x28, eight banks
  ori_tb_ram_check #(
      .Width(64),
      .Depth(256),
      .Lanes(8)
  ) u_chk2 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );
  // 2p: regfile 64x64 where it wins; 1p: fakeram7 256x32
  ori_tb_ram_check #(
      .Width(32),
      .Depth(256),
      .Lanes(1)
  ) u_chk3 (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );
  // Depth not a power of two
  ori_tb_ram_check #(
      .Width(50),
      .Depth(100),
      .Lanes(2)
  ) u_chk4 (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );
  // 1p: fakeram7 2048x39 in two banks
  ori_tb_ram_check #(
      .Width(39),
      .Depth(3000),
      .Lanes(1)
  ) u_chk5 (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  initial begin : finish
    int unsigned total;
    wait (&done);
    total = 0;
    for (int unsigned i = 0; i < NumChecks; i++) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", total);
    $finish;
  end

endmodule
