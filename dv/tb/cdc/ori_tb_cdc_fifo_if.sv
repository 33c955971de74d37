// ori_tb_cdc_fifo_if: testbench interface of one ori_cdc_fifo instance and its two clocks.
// The checker drives each side's inputs and samples its outputs a fixed skew after that
// side's rising clock edge. clk_stretch_ps asks the bench's read-clock generator to lengthen
// one low phase by that many picoseconds, which moves the phase between the two clocks.
// The bench class drives and samples these signals through a virtual interface, which
// the linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_cdc_fifo_if #(
    parameter int unsigned DataW = 32
) (
    input logic wr_clk,
    input logic rd_clk
);
  // Write side
  logic                    wr_rst_n;
  logic                    wr_valid;
  logic                    wr_ready;
  logic        [DataW-1:0] wr_data;
  // Read side
  logic                    rd_rst_n;
  logic                    rd_valid;
  logic                    rd_ready;
  logic        [DataW-1:0] rd_data;
  // Read-clock phase shift request, cleared by the clock generator when applied
  int unsigned             clk_stretch_ps;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
