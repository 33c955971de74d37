// ori_router_ctl_if: clock, reset, node register port and error event outputs of the router
// under test, for the router bench classes. rst_n is driven by the bench (active low).
// cycle counts rising clock edges as in ori_link_if.
// The signals are read by the bench classes through a virtual interface, which lint does not
// follow.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_router_ctl_if (
    input logic clk_i
);
  logic                                       rst_n;
  ori_pkg::node_req_t                         node_req;
  ori_pkg::node_rsp_t                         node_rsp;
  ori_pkg::err_evt_t  [ori_pkg::NumPorts-1:0] hdr_err;
  ori_pkg::err_evt_t  [ori_pkg::NumPorts-1:0] pl_err;
  longint unsigned                            cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
