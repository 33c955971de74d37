// ori_tb_credit_counter_if: testbench interface of one ori_credit_counter instance. The
// checker drives the inputs after the falling clock edge and samples the outputs before the
// rising edge.
// The bench class drives and samples these signals through a virtual interface, which
// the linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_credit_counter_if #(
    parameter int unsigned Depth = 6
) (
    input logic clk
);
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              rst_n;
  logic              consume;
  logic              ret;
  logic              avail;
  logic              full;
  logic [CountW-1:0] count;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
