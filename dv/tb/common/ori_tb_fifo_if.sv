// ori_tb_fifo_if: testbench interface of one ori_fifo instance. The checker drives the inputs
// after the falling clock edge and samples the outputs before the rising edge.
// The bench class drives and samples these signals through a virtual interface, which
// the linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_fifo_if #(
    parameter int unsigned Depth = 4,
    parameter int unsigned DataW = 16
) (
    input logic clk
);
  localparam int unsigned LevelW = $clog2(Depth + 1);

  logic              rst_n;
  logic              clr;
  logic              wr_valid;
  logic              wr_ready;
  logic [ DataW-1:0] wr_data;
  logic              rd_valid;
  logic              rd_ready;
  logic [ DataW-1:0] rd_data;
  logic [LevelW-1:0] level;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
