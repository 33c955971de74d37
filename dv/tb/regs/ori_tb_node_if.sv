// ori_tb_node_if: one node register port (ori_pkg::node_req_t from a chain stop,
// ori_pkg::node_rsp_t back) as a node model (ori_tb_node_model) sees it. cycle counts rising
// clock edges from time zero, as ori_apb_if and ori_tb_chain_if count them.
// The model class drives rsp through a virtual interface, which the linter's driver analysis
// does not follow.
/* verilator lint_off UNDRIVEN */
// The linter does not follow uses through virtual interfaces: req is read by node models
// through a virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_node_if (
    input logic clk_i,
    input logic rst_ni
);

  ori_pkg::node_req_t req;
  ori_pkg::node_rsp_t rsp;
  int unsigned        cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
