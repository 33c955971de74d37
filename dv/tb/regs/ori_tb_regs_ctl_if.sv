// ori_tb_regs_ctl_if: reset and register outputs of one ori_cfg as a test class sees them: the
// class drives rst_n (the bench wires it to the design and the APB interface), the summary
// and group inputs and the quiesce acknowledges, and samples the CTRL ports, the timeout limits, the
// timeout tick, the counter control, the quiesce requests and the interrupts. cycle counts rising clock edges from time zero.
/* verilator lint_off UNDRIVEN */
// The linter does not follow uses through virtual interfaces: the register outputs are read
// by test classes through a virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_regs_ctl_if (
    input logic clk_i
);

  logic                                         rst_n;
  logic                                         clkgate_en;
  logic                                         err_report_en;
  logic                                         timeout_tick;
  logic               [  ori_pkg::TimeoutW-1:0] timeout_limit;
  logic               [  ori_pkg::TimeoutW-1:0] si_timeout_limit;
  ori_pkg::cnt_ctrl_t                           cnt_ctrl;
  // Quiesce per endpoint index: requests out, acknowledges driven by the test
  logic               [ori_pkg::MaxRouters-1:0] quiesce_req;
  logic               [ori_pkg::MaxRouters-1:0] quiesce_ack;
  // Summary inputs and interrupt outputs (register and reliability specifications)
  logic                                         sum_error;
  logic                                         sum_timeout;
  logic               [ori_pkg::MaxRouters-1:0] sum_group;
  logic                                         irq_error;
  logic                                         irq_timeout;
  int unsigned                                  cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
