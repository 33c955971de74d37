// ori_tb_chain_if: one status-chain link (an ori_pkg::chain_t word) as the bench watches it:
// the master's output, a link between two stops or the master's input. cycle counts rising
// clock edges from time zero.
// The linter does not follow uses through virtual interfaces: word is read by test classes
// through a virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_chain_if (
    input logic clk_i
);

  ori_pkg::chain_t word;
  int unsigned     cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
