// tb (fifo_random): ori_fifo at depths 1, 2, 3 and 6 against a queue model: random writes and
// reads with backpressure, write and read together when full and when empty, clear with
// traffic, and asynchronous reset under traffic.
module tb;
  import ori_tb_fifo_pkg::*;

  localparam int unsigned NumDepths = 4;
  localparam int unsigned Depths[NumDepths] = '{1, 2, 3, 6};
  localparam int unsigned DataW = 16;
  localparam int unsigned TimeoutNs = 2_000_000;

  typedef logic [DataW-1:0] data_t;

  logic clk;

  initial clk = 1'b0;
  always #5ns clk = ~clk;

  for (genvar g = 0; g < NumDepths; g++) begin : g_depth
    localparam int unsigned Depth = Depths[g];

    ori_tb_fifo_if #(
        .Depth(Depth),
        .DataW(DataW)
    ) fifo_if (
        .clk
    );

    ori_fifo #(
        .Depth (Depth),
        .data_t(data_t)
    ) i_fifo (
        .clk_i     (clk),
        .rst_ni    (fifo_if.rst_n),
        .clr_i     (fifo_if.clr),
        .wr_valid_i(fifo_if.wr_valid),
        .wr_ready_o(fifo_if.wr_ready),
        .wr_data_i (fifo_if.wr_data),
        .rd_valid_o(fifo_if.rd_valid),
        .rd_ready_i(fifo_if.rd_ready),
        .rd_data_o (fifo_if.rd_data),
        .level_o   (fifo_if.level)
    );

    initial begin : run
      ori_tb_fifo_checker #(Depth, DataW) fifo_checker;
      fifo_checker = new(fifo_if);
      ori_tb_cell_pkg::ori_tb_cell_runs::run(fifo_checker);
    end
  end

  initial ori_tb_cell_pkg::ori_tb_cell_runs::finish(NumDepths, "the FIFO checks", TimeoutNs);
endmodule
