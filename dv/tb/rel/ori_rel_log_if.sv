// ori_rel_log_if: every port of one ori_err_log under test (reliability specification,
// "Error log node", "Summary chain and interrupts", "Error injection"), for the log bench
// classes: event inputs, summary chain, injection outputs and fire inputs, the node register
// port from the chain stop and the one toward the MI. cycle counts rising clock edges as in
// ori_link_if.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_rel_log_if (
    input logic clk_i
);
  localparam int unsigned NumP = ori_pkg::NumPorts;

  logic rst_n;
  ori_pkg::err_evt_t [NumP-1:0] rtr_hdr_err;
  ori_pkg::err_evt_t [NumP-1:0] rtr_pl_err;
  ori_pkg::err_evt_t ni_hdr_err;
  ori_pkg::err_evt_t ni_pl_err;
  ori_pkg::ni_evt_t ni_evt;
  // Summary chain words {group[MaxRouters-1:0], timeout, error}
  logic [ori_pkg::MaxRouters+1:0] summary_in;
  logic [ori_pkg::MaxRouters+1:0] summary_out;
  logic link_flag;  // the link log's flag (ERR_STATUS bit 4)
  ori_pkg::inj_t [NumP-1:0] rtr_inj;
  logic [NumP-1:0] rtr_inj_fire;
  ori_pkg::inj_t ni_inj;
  logic ni_inj_fire;
  ori_pkg::node_req_t node_req;
  ori_pkg::node_rsp_t node_rsp;
  ori_pkg::node_req_t mi_req;
  ori_pkg::node_rsp_t mi_rsp;
  longint unsigned cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
