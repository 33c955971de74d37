// ori_cnt_if: every port of one ori_cnt_node, for the counter-node bench. The bench drives the
// inputs with nonblocking assignments after a clock edge, so the model and the node sample the
// same values at the next edge.
interface ori_cnt_if (
    input logic clk_i
);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;

  logic                               rst_n;
  ori_pkg::cnt_ctrl_t                 cnt_ctrl;
  ori_pkg::port_perf_t [NumPorts-1:0] rtr_perf;
  logic                               rtr_gated;
  ori_pkg::ni_perf_t                  ni_perf;
  ori_pkg::mi_perf_t                  mi_perf;
  ori_pkg::ni_stat_t                  ni_stat;
  logic                               ni_fence_clear;
  ori_pkg::node_req_t                 node_req;
  ori_pkg::node_rsp_t                 node_rsp;
endinterface
